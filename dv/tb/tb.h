// ============================================================================
// tb.h : cycle harness around the Verilated smb_top
// ============================================================================
#ifndef SMB_TB_H
#define SMB_TB_H

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "bitmap_sink.h"
#include "bits.h"
#include "ecc_model.h"
#include "fuse_model.h"
#include "mem_model.h"
#include "pin_agent.h"

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
#if defined(SMB_CFG_FULL)
constexpr int NUM_A = 24;
constexpr int NUM_B = 16;
constexpr int NUM_C = 6;
constexpr int NUM_D = 2;
#elif defined(SMB_CFG_REDUCED)
constexpr int NUM_A = 4;
constexpr int NUM_B = 2;
constexpr int NUM_C = 2;
constexpr int NUM_D = 2;
#else
#error "define SMB_CFG_REDUCED or SMB_CFG_FULL"
#endif
constexpr int NUM_INST = NUM_A + NUM_B + NUM_C + NUM_D;
constexpr int NUM_CTRL = 4;

// ----------------------------------------------------------------------------
// Register map
// ----------------------------------------------------------------------------
namespace reg {
constexpr uint16_t ID            = 0x000;
constexpr uint16_t CMD           = 0x004;
constexpr uint16_t HOLD          = 0x008;
constexpr uint16_t STATUS        = 0x00C;
constexpr uint16_t BUDGET        = 0x010;
constexpr uint16_t ACTIVE_WEIGHT = 0x014;
constexpr uint16_t GROUP_ENABLE  = 0x018;
constexpr uint16_t GROUP_DONE    = 0x01C;
constexpr uint16_t GROUP_FAIL    = 0x020;
constexpr uint16_t GROUP_ERROR   = 0x024;
constexpr uint16_t GROUP_ABORTED = 0x028;
constexpr uint16_t GROUP_STARTED = 0x02C;
constexpr uint16_t INST_FAIL_LO  = 0x030;
constexpr uint16_t INST_FAIL_HI  = 0x034;
constexpr uint16_t SPARE_FAIL_LO = 0x038;
constexpr uint16_t SPARE_FAIL_HI = 0x03C;
constexpr uint16_t LOG_BASE      = 0x800;
constexpr uint16_t REPAIR_BASE   = 0xA00;
constexpr uint16_t ROM_BASE      = 0xC00;
constexpr uint16_t ECC_BASE      = 0x500;
constexpr uint16_t MARGIN_GAP    = 0x420;
constexpr uint16_t RA_CMD        = REPAIR_BASE + 0x00;

constexpr uint16_t group_cfg(int g) { return uint16_t(0x040 + 4 * g); }
constexpr uint16_t inst_cfg(int i) { return uint16_t(0x080 + 4 * i); }
constexpr uint16_t ctrl_base(int c) { return uint16_t(0x200 + 0x40 * c); }
constexpr uint16_t bg_count(int c) { return uint16_t(ctrl_base(c) + 0x0); }
constexpr uint16_t lfsr_seed(int c) { return uint16_t(ctrl_base(c) + 0x4); }
constexpr uint16_t bg_list(int c) { return uint16_t(ctrl_base(c) + 0x8); }
constexpr uint16_t ctrl_status(int c) { return uint16_t(ctrl_base(c) + 0xC); }
constexpr uint16_t topo(int s) { return uint16_t(0x400 + 4 * s); }
constexpr uint16_t ucode(int c, int k) { return uint16_t(0x1000 + 0x100 * c + 4 * k); }
constexpr uint16_t margin(int s) { return uint16_t(0x410 + 4 * s); }
constexpr uint16_t margin_fail(int w) { return uint16_t(0x300 + 4 * w); }

// ECC block, four registers per instance of shape A or B
constexpr uint16_t ecc_count(int i) { return uint16_t(ECC_BASE + 16 * i + 0x0); }
constexpr uint16_t ecc_capture(int i) { return uint16_t(ECC_BASE + 16 * i + 0x4); }
constexpr uint16_t ecc_syndrome(int i) { return uint16_t(ECC_BASE + 16 * i + 0x8); }
constexpr uint16_t ecc_tolerated(int i) { return uint16_t(ECC_BASE + 16 * i + 0xC); }

constexpr uint32_t ID_VALUE = 0x534D4201u;

// CMD
constexpr uint32_t CMD_INVOKE = 1u << 0;
constexpr uint32_t CMD_ABORT  = 1u << 1;
constexpr uint32_t cmd_release(int c) { return 1u << (8 + c); }
constexpr uint32_t cmd_resume(int c) { return 1u << (12 + c); }

// STATUS
constexpr uint32_t ST_BUSY           = 1u << 0;
constexpr uint32_t ST_DONE           = 1u << 1;
constexpr uint32_t ST_FAIL           = 1u << 2;
constexpr uint32_t ST_ABORTED        = 1u << 3;
constexpr uint32_t ST_ERROR          = 1u << 4;
constexpr uint32_t ST_INVOKE_PENDING = 1u << 5;
constexpr uint32_t ST_REPAIR_READY   = 1u << 6;
constexpr uint32_t ST_REPAIR_ERROR   = 1u << 7;
constexpr uint32_t ST_SPARE_FAIL     = 1u << 8;

// GROUP_CFG
constexpr uint32_t GCFG_TRANSPARENT = 1u << 8;
constexpr uint32_t GCFG_ECC         = 1u << 9;
constexpr uint32_t GCFG_ECC_CORRECT = 1u << 10;
constexpr int      GCFG_MARGIN_LO   = 12;
constexpr uint32_t gcfg_margin(uint32_t mask) { return (mask & 15u) << GCFG_MARGIN_LO; }

// RA_CMD
constexpr uint32_t RA_CMD_CLEAR = 1u << 0;
constexpr uint32_t RA_CMD_APPLY = 1u << 1;

// ECC_COUNT, ECC_CAPTURE, ECC_SYNDROME and ECC_TOLERATED fields
constexpr uint32_t ecc_correctable(uint32_t count) { return count & 0xFFFFu; }
constexpr uint32_t ecc_uncorrectable(uint32_t count) { return count >> 16; }
constexpr uint32_t ecc_capture_addr(uint32_t capture) { return capture & 0x1FFFu; }
constexpr uint32_t ecc_capture_pass(uint32_t capture) { return (capture >> 13) & 1u; }
constexpr uint32_t ecc_capture_class(uint32_t capture, int w) { return (capture >> (16 + 2 * w)) & 3u; }
constexpr bool     ecc_capture_valid(uint32_t capture) { return (capture >> 31) & 1u; }
constexpr uint32_t ecc_syndrome_of(uint32_t syndrome, int w) { return (syndrome >> (8 * w)) & 0xFFu; }
constexpr uint32_t ecc_tolerated_count(uint32_t tolerated) { return tolerated & 7u; }

// field builders
constexpr uint32_t group_cfg_value(int ctrl, int prog) { return uint32_t(ctrl & 3) | (uint32_t(prog & 3) << 4); }
constexpr uint32_t inst_cfg_value(bool en, int group, int weight) {
    return uint32_t(en) | (uint32_t(group & 15) << 4) | (uint32_t(weight & 255) << 8);
}
constexpr uint32_t topo_value(const Topo& t) {
    return uint32_t(t.row_bits & 15) | (uint32_t(t.col_bits & 15) << 4) | (uint32_t(t.twist) << 8) |
           (uint32_t(t.mirror) << 9) | (uint32_t(t.scr_row) << 10) | (uint32_t(t.scr_col) << 11);
}

constexpr int PROG_MARCH_CP = 0;
constexpr int PROG_ROM_READ = 1;
constexpr int PROG_USER     = 2;
constexpr int PROG_TWO_PORT = 3;
}  // namespace reg

// ----------------------------------------------------------------------------
// Harness types
// ----------------------------------------------------------------------------
struct TbOptions {
    uint64_t seed = 1;
    bool trace = false;
    std::string trace_file;
    int apb_idle_max = 2;                     // random idle cycles before a blocking access
    bool initial_reset = true;                // construction ends with reset()
    uint64_t watchdog_cycles = 50000000;      // total cycles before the harness gives up
};

// One operation at the macro pins. For the register file, a read (we = 0) is
// on the read port and a write (we = 1) on the write port, and a cycle with
// both holds the read first. For a read of shapes A and B, wdata is the word
// the collar drives on wdata (the expected word).
//
// func is set when the operation equals the functional request of the
// previous cycle: same port and address, spare low, and for a write the same
// data bits of wmask and wdata. A test read that meets a functional read of
// the same word in the previous cycle is marked functional as well, so tests
// that count test operations keep functional traffic off those instances.
// margin is the value of the margin pins in the cycle of the operation.
struct PinOp {
    uint64_t cycle;
    bool we;
    bool spare;
    uint32_t addr;
    bool func;
    Bits wdata;
    Bits wmask;
    int margin = 0;
};

// a new value of the margin pins, first seen in `cycle`
struct MarginChange {
    uint64_t cycle;
    int value;
};

class Vsmb_top;
class VerilatedContext;
class VerilatedFstC;

class Tb {
 public:
    explicit Tb(const TbOptions& options);
    ~Tb();
    Tb(const Tb&) = delete;
    Tb& operator=(const Tb&) = delete;

    // configuration
    int num_inst() const { return NUM_INST; }
    int num_of(Shape s) const;
    int first_of(Shape s) const;
    Shape shape_of(int inst) const;
    uint64_t seed() const { return options_.seed; }

    // time
    uint64_t cycle() const { return cycle_; }
    void tick(int n = 1);
    // one clk cycle of this harness alone
    void edge();
    // With an owner, tick() hands each cycle to it, and the owner calls
    // edge() once while it advances the other tiles of a ring.
    void set_clock_owner(std::function<void()> advance) { clock_owner_ = std::move(advance); }
    void reset(int cycles = 4);
    void set_rst_n(bool v);
    bool rst_n() const { return rst_n_pin_; }
    // clk domain reset as the specification defines it, from the rst_n history
    bool in_reset(uint64_t cyc) const;          // a reset edge ends cycle cyc
    uint64_t reset_exit_cycle() const { return reset_exit_; }  // first cycle after the last reset

    // APB. A blocking access with err == nullptr must not be refused: a
    // PSLVERR is then recorded as a harness error.
    uint32_t apb_read(uint16_t addr, bool* err = nullptr);
    void apb_write(uint16_t addr, uint32_t data, bool* err = nullptr, uint8_t strb = 0xF);
    void apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strb = 0xF);
    bool apb_busy() const { return apb_.phase != ApbPhase::Idle; }
    uint32_t apb_last_rdata() const { return apb_.last_rdata; }
    bool apb_last_err() const { return apb_.last_err; }
    int apb_last_waits() const { return apb_.last_waits; }
    uint64_t apb_last_ready_cycle() const { return apb_.last_ready_cycle; }
    // 0: PREADY must come with 2 or 3 wait states; -1: wait count not checked
    void set_apb_expect_waits(int waits) { apb_.expect_waits = waits; }

    // pins
    // Setters act from the current cycle, cycle(). Getters return the output
    // as sampled in the last completed cycle, cycle() - 1.
    void set_hold(int ctrl, bool v);
    void set_scan(bool mode, int iso_mode);
    void set_jtag(bool tck, bool tms, bool tdi, bool trst_n);
    bool tdo() const;
    bool done() const { return out_.done; }
    bool fail() const { return out_.fail; }
    bool busy() const { return out_.busy; }
    unsigned paused() const { return out_.paused; }
    bool repair_ready() const { return out_.repair_ready; }
    bool dyn_fail(int inst) const { return out_.dyn_fail[inst]; }
    bool test_active(int inst) const { return inst_[inst].test_active; }
    bool restored(int inst) const { return inst_[inst].restored; }
    Vsmb_top& dut() { return *top_; }

    // macro models. Their repair inputs follow the m_mem_*_rep_* pins every
    // cycle, so a repair set directly on a model is overwritten.
    MacroModel& mem(int inst) { return *inst_[inst].model; }

    // fuse array behind the m_fuse_* pins, installed as the first agent
    FuseModel& fuse() { return *fuse_; }

    // monitors
    const std::vector<PinOp>& pin_ops(int inst) const { return inst_[inst].ops; }
    const std::vector<uint64_t>& dyn_fail_cycles(int inst) const { return inst_[inst].dyn_fail_cycles; }
    // mbist_test_active changes as (cycle, new level), and the cycles of mbist_restored
    const std::vector<std::pair<uint64_t, bool>>& test_active_edges(int inst) const {
        return inst_[inst].active_edges;
    }
    const std::vector<uint64_t>& restored_cycles(int inst) const { return inst_[inst].restored_cycles; }
    uint64_t done_rise_cycle() const { return done_rise_; }
    void clear_monitors();

    // Margin pins. The functional margin input of each instance is 0 unless
    // set, and the instances of func_margin_random() get a new random value
    // every cycle (a mask of 0 stops it). Every model takes the margin pins
    // of the cycle of its operations. margin_changes() lists the changes of
    // the pins since clear_monitors(), not the value of the first cycle.
    void set_func_margin(int inst, int setting);
    void func_margin_random(uint64_t inst_mask);
    int func_margin(int inst) const { return inst_[inst].margin_driven; }
    int margin(int inst) const { return inst_[inst].pins.margin; }
    const std::vector<MarginChange>& margin_changes(int inst) const { return inst_[inst].margin_changes; }
    // called every checked cycle for every instance with the margin pins and
    // whether an operation of either port is at the pins
    using MarginMonitor = std::function<void(int inst, uint64_t cycle, bool op, int margin)>;
    void set_margin_monitor(MarginMonitor monitor) { margin_monitor_ = std::move(monitor); }
    // the instance is in an enabled group with MARGIN nonzero, as written over APB
    bool margin_member(int inst) const;

    // functional traffic and the functional path check
    void func_traffic(uint64_t inst_mask, double p);
    uint64_t func_mismatches() const { return func_mismatches_; }
    // one functional request in the current cycle, in place of the traffic
    struct FuncReq {
        bool wr = false, rd = false;
        uint32_t waddr = 0, raddr = 0;
        Bits wmask, wdata;
    };
    void func_request(int inst, const FuncReq& req);
    // instances that the configuration puts in an enabled group, as written over APB
    uint64_t test_candidates() const;
    // the collar drops the functional request of the current cycle: the
    // second and later cycles of mbist_test_active (section 22.8)
    bool in_test_window(int inst) const;

    // instances whose RA slice has held a fail cell since the last reset; a
    // slice with one may hold done past the fixed delay (section 20.3)
    bool ra_dirty(int inst) const { return (ra_dirty_ >> inst) & 1u; }
    void mark_ra_dirty(int inst) { ra_dirty_ |= 1ull << inst; }

    // tolerated-cell table of each collar as the model keeps it. The harness
    // empties it during reset and on an accepted APB write of RA_CMD.CLEAR;
    // a test that clears through the TAP must clear it itself.
    EccTable& ecc_table(int inst) { return inst_[inst].ecc_table; }
    const EccTable& ecc_table(int inst) const { return inst_[inst].ecc_table; }

    // pin agents, called in the order they were added
    void add_agent(std::shared_ptr<PinAgent> agent) { agents_.push_back(std::move(agent)); }
    BitmapSink& bitmap() { return *bitmap_; }
    const BitmapSink& bitmap() const { return *bitmap_; }

    // helpers
    bool run_until_done(uint64_t max_cycles);

    // failures found by the harness itself (protocol, functional path, watchdog)
    const std::vector<std::string>& errors() const { return errors_; }
    void error(const std::string& message);

 private:
    enum class ApbPhase { Idle, Setup, Access };

    struct Apb {
        ApbPhase phase = ApbPhase::Idle;
        bool write = false;
        uint16_t addr = 0;
        uint32_t wdata = 0;
        uint8_t strb = 0xF;
        int waits = 0;
        bool saw_reset = false;
        bool expect_error_free = false;
        int expect_waits = 0;
        uint32_t last_rdata = 0;
        bool last_err = false;
        int last_waits = 0;
        uint64_t last_ready_cycle = 0;
    };

    struct Outputs {
        bool done = false, fail = false, busy = false, repair_ready = false;
        unsigned paused = 0;
        bool pready = false, pslverr = false;
        uint32_t prdata = 0;
        std::vector<bool> dyn_fail;
    };

    struct PinSample {
        bool wr = false, rd = false, spare = false;
        uint32_t waddr = 0, raddr = 0;
        Bits wmask, wdata;
        int margin = 0;
    };

    struct Inst {
        Shape shape;
        int local;
        std::unique_ptr<MacroModel> model;
        std::vector<PinOp> ops;
        std::vector<uint64_t> dyn_fail_cycles;
        bool test_active = false, prev_active = false, restored = false;
        std::vector<std::pair<uint64_t, bool>> active_edges;
        std::vector<uint64_t> restored_cycles;
        FuncReq req, prev_req;
        bool traffic = false;
        bool prev_checked = false;
        bool prev_repair_ready = false;
        Bits rdata;
        PinSample pins;
        EccTable ecc_table;
        int margin_setting = 0;
        bool margin_random = false;
        int margin_driven = 0, prev_margin_driven = 0;
        bool margin_seen = false;
        int margin_changes_base = 0;
        std::vector<MarginChange> margin_changes;
    };

    void drive_inputs();
    void drive_func(Inst& inst, int index);
    void sample_outputs();
    void sample_pins(Inst& inst, int index);
    void sample_test_active(Inst& inst, int index);
    void check_func_path(Inst& inst, int index);
    void check_margin_path(Inst& inst, int index);
    void apply_macro_ops();
    void apb_drive();
    void apb_sample();
    void snoop_write(uint16_t addr, uint32_t data, uint8_t strb);
    FuncReq random_request(const Inst& inst);
    bool internal_reset_low(uint64_t cyc) const;
    void dump(uint64_t time);

    TbOptions options_;
    std::unique_ptr<VerilatedContext> context_;
    std::unique_ptr<Vsmb_top> top_;
#if VM_TRACE
    std::unique_ptr<VerilatedFstC> trace_;
#endif
    std::mt19937_64 rng_;
    // own stream, so random margins leave the rest of the stimulus as it was
    std::mt19937_64 margin_rng_;
    std::function<void()> clock_owner_;

    uint64_t cycle_ = 0;
    bool rst_n_pin_ = false;
    std::vector<bool> rst_history_;        // rst_n pin per cycle
    uint64_t reset_exit_ = 0;
    bool checks_armed_ = false;
    bool levels_armed_ = false;            // the previous sample was taken armed
    unsigned hold_ = 0;
    bool scan_mode_ = false;
    int scan_iso_ = 0;
    bool tck_ = false, tms_ = true, tdi_ = false, trst_n_ = false;

    Apb apb_;
    Outputs out_;
    bool prev_done_ = false;
    uint64_t done_rise_ = 0;

    std::vector<Inst> inst_;
    double traffic_p_ = 0.0;
    uint64_t func_mismatches_ = 0;

    // configuration shadow from completed APB writes
    uint32_t shadow_group_enable_ = 0;
    std::vector<uint32_t> shadow_group_cfg_;
    std::vector<uint32_t> shadow_inst_cfg_;
    uint64_t invoke_start_cycle_ = 0;
    bool invoke_seen_ = false;
    bool invoke_in_flight_ = false;
    uint64_t pending_request_mask_ = 0;

    MarginMonitor margin_monitor_;

    std::vector<std::shared_ptr<PinAgent>> agents_;
    std::shared_ptr<BitmapSink> bitmap_;
    uint64_t ra_dirty_ = 0;
    std::shared_ptr<FuseModel> fuse_;

    std::vector<std::string> errors_;
};

#endif
