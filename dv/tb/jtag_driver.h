// ============================================================================
// jtag_driver.h : bit-level JTAG host with TCK asynchronous to clk
// ============================================================================
#ifndef SMB_JTAG_DRIVER_H
#define SMB_JTAG_DRIVER_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "pin_agent.h"

class Tb;

// ----------------------------------------------------------------------------
// TAP constants
// ----------------------------------------------------------------------------
namespace tap {
constexpr int      IR_BITS       = 5;
constexpr uint32_t IR_CAPTURE    = 0x01;
constexpr uint32_t IR_IDCODE     = 0x01;
constexpr uint32_t IR_ACCESS     = 0x08;
constexpr uint32_t IR_STATUS     = 0x09;
constexpr uint32_t IR_BYPASS     = 0x1F;
constexpr uint32_t IDCODE_VALUE  = 0x1534D0A3u;
constexpr int      IDCODE_BITS   = 32;
constexpr int      ACCESS_BITS   = 50;
constexpr int      RTI_FOR_READY = 8;

constexpr int ST_IDLE    = 0;
constexpr int ST_DONE    = 1;
constexpr int ST_BUSY    = 2;
constexpr int ST_REFUSED = 3;
constexpr int ST_OVERRUN = 4;

constexpr uint64_t CLK_PERIOD_PS = 1876;

const char* state_name(int state);
}  // namespace tap

// ----------------------------------------------------------------------------
// Driver
// ----------------------------------------------------------------------------
// Every TCK cycle starts low: TMS and TDI change right after the falling
// edge, TDO is read just before the rising edge. An edge at time t (ps) is
// applied in the between_edges hook of clk cycle t / CLK_PERIOD_PS.
class JtagDriver : public PinAgent {
 public:
    enum class TapState { Reset, Idle, Unknown };

    struct Scan {
        std::vector<bool> tdo;
        int64_t capture_cycle = -1;    // clk cycle of the rising edge that leaves Capture
        int64_t update_cycle = -1;     // clk cycle of the falling edge in Update
        uint64_t capture_ps = 0;       // planned times of the same edges
        uint64_t update_ps = 0;
        bool complete = false;
        uint64_t value() const;
    };

    JtagDriver(Tb& tb, uint64_t period_ps, uint64_t phase_ps = 0);

    void set_period(uint64_t period_ps);
    uint64_t period() const { return period_ps_; }

    // queued operations, all from Test-Logic-Reset or Run-Test/Idle
    void queue_reset_tms();
    void queue_trst(uint64_t low_ps);
    void queue_trst_level(bool level);
    // drops whatever is still queued and pulls trst_n low in the next clk cycle
    void trst_now(uint64_t low_ps);
    int queue_ir(uint32_t code);
    int queue_dr(const std::vector<bool>& bits);
    int queue_dr(uint64_t value, int bits);
    // Capture-DR, Exit1-DR and Update-DR with no Shift-DR
    int queue_dr_unshifted();
    void queue_idle(int cycles);
    void queue_stop(uint64_t ps);
    void queue_until(uint64_t time_ps);
    // one pin change delay_ps after the previous one, with no TAP bookkeeping
    void queue_pins(bool tck, bool tms, bool tdi, uint64_t delay_ps);

    // ticks the harness until everything queued so far is applied
    void flush(uint64_t max_cycles = 2000000);
    bool pending() const { return !events_.empty(); }
    // time from the start of a DR scan queued now to its Update-DR edge
    uint64_t dr_update_delay_ps(int bits) const;
    const Scan& scan(int handle) const { return scans_.at(size_t(handle)); }

    // blocking forms
    void reset_tms();
    void reset_trst(uint64_t low_ps = 25000);
    uint32_t ir_scan(uint32_t code);
    uint64_t dr_scan(uint64_t value, int bits);
    std::vector<bool> dr_scan(const std::vector<bool>& bits);
    void idle(int cycles);
    void stop(uint64_t ps);

    // idle TCK cycles in the current stable state while nothing is queued
    void set_free_run(bool on) { free_run_ = on; }

    // instruction loaded by the last IR scan, IDCODE after a reset
    uint32_t ir() const { return ir_; }
    TapState state() const { return state_; }
    bool tdo() const { return tdo_; }
    uint64_t tck_cycles() const { return tck_cycles_; }

    // tdo_en seen low in Shift or high outside it, at a rising edge
    int tdo_en_errors() const { return tdo_en_errors_; }
    const std::string& first_tdo_en_error() const { return first_tdo_en_error_; }

    // PinAgent
    void drive(Vsmb_top& top, uint64_t cycle) override;
    void between_edges(Vsmb_top& top, uint64_t cycle) override;

 private:
    struct Pins {
        bool tck = false, tms = true, tdi = false, trst_n = true;
    };

    enum class Mark { None, Capture, Update };

    struct Event {
        uint64_t time;
        uint64_t seq;
        Pins pins;
        int sample_scan = -1;          // read tdo into this scan before applying
        int expect_en = -1;            // tdo_en expected before a rising edge
        Mark mark = Mark::None;
        int mark_scan = -1;
        int complete_scan = -1;
    };

    struct Cycle {
        bool tms = false, tdi = false;
        int sample_scan = -1;
        int expect_en = 0;             // tdo_en before the rising edge, -1 unknown
        Mark rise_mark = Mark::None;   // on the rising edge
        Mark fall_mark = Mark::None;   // on the falling edge that ends the cycle
        int scan = -1;
        int complete_scan = -1;
    };

    uint64_t now_ps() const;
    void start_cursor();
    void push(const Pins& pins, uint64_t time, const Event& shape);
    void push_cycle(const Cycle& c);
    void to_idle_from_reset();
    int queue_shift(bool ir, const std::vector<bool>& bits);
    void apply(Vsmb_top& top, const Event& e, uint64_t cycle);

    Tb& tb_;
    uint64_t period_ps_;
    uint64_t phase_ps_;
    uint64_t cursor_ = 0;              // time of the next free slot, TCK low there
    uint64_t seq_ = 0;
    uint64_t applied_seq_ = 0;
    Pins queued_;                      // pins after the last queued event
    Pins pins_;                        // pins applied to the design
    std::deque<Event> events_;
    std::vector<Scan> scans_;
    TapState state_ = TapState::Unknown;
    uint32_t ir_ = tap::IR_IDCODE;
    bool free_run_ = false;
    bool tdo_ = false;
    uint64_t tck_cycles_ = 0;
    int tdo_en_errors_ = 0;
    std::string first_tdo_en_error_;
};

// ----------------------------------------------------------------------------
// Access register
// ----------------------------------------------------------------------------
struct TapResponse {
    int state = 0;
    bool error = false;
    uint32_t rdata = 0;
    uint64_t raw = 0;
    bool high_zero() const { return (raw >> 36) == 0; }
};

uint64_t tap_request(bool valid, bool write, uint16_t addr, uint32_t wdata);
TapResponse tap_decode(uint64_t raw);

// Register accesses through MBIST_ACCESS and MBIST_STATUS. Every scan returns
// what its Capture-DR loaded.
class TapAccess {
 public:
    explicit TapAccess(JtagDriver& jtag) : jtag_(jtag) {}

    void select(uint32_t ir);

    // queues the DR scan of a request under `ir` and returns its scan handle
    int queue(uint32_t ir, uint64_t request);
    TapResponse response(int handle) const { return tap_decode(jtag_.scan(handle).value()); }
    int last_scan() const { return last_scan_; }

    TapResponse launch_read(uint16_t addr);
    TapResponse launch_write(uint16_t addr, uint32_t data);
    TapResponse launch_status();
    TapResponse poll();

    // polls with `idle` Run-Test/Idle cycles before each scan until the state
    // is no longer busy or overrun
    TapResponse collect(int idle = tap::RTI_FOR_READY, int max_polls = 64);

    // launch, idle cycles, collect
    TapResponse read(uint16_t addr, int idle = tap::RTI_FOR_READY);
    TapResponse write(uint16_t addr, uint32_t data, int idle = tap::RTI_FOR_READY);
    TapResponse status(int idle = tap::RTI_FOR_READY);

    JtagDriver& jtag() { return jtag_; }

 private:
    TapResponse scan(uint32_t ir, uint64_t request);

    JtagDriver& jtag_;
    int last_scan_ = -1;
};

#endif
