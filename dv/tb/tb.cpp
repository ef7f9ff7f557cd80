// ============================================================================
// tb.cpp : cycle harness around the Verilated smb_top
// ============================================================================
#include "tb.h"

#include <cstdio>
#include <stdexcept>
#include <type_traits>

#include "Vsmb_top.h"
#include "coverage_dump.h"
#include "verilated.h"
#if VM_TRACE_FST
#include "verilated_fst_c.h"
#endif

namespace {

// ============================================================================
// Port access
// ============================================================================
// Verilator maps a port to CData, SData, IData or QData up to 64 bits and to
// VlWide<N> above, and the mapping changes with the configuration, so every
// access goes through these helpers.
template <class T>
struct IsWide : std::false_type {};
template <std::size_t N>
struct IsWide<VlWide<N>> : std::true_type {};

uint64_t low_mask(int width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

template <class T>
uint64_t port_field(const T& sig, int lo, int width) {
    if constexpr (IsWide<T>::value) {
        uint64_t r = 0;
        int done = 0;
        while (done < width) {
            int bit = lo + done;
            int off = bit & 31;
            int take = std::min(32 - off, width - done);
            uint64_t chunk = (uint64_t(sig[bit >> 5]) >> off) & low_mask(take);
            r |= chunk << done;
            done += take;
        }
        return r;
    } else {
        return (uint64_t(sig) >> lo) & low_mask(width);
    }
}

template <class T>
void port_set_field(T& sig, int lo, int width, uint64_t v) {
    if constexpr (IsWide<T>::value) {
        int done = 0;
        while (done < width) {
            int bit = lo + done;
            int off = bit & 31;
            int take = std::min(32 - off, width - done);
            uint32_t m = uint32_t(low_mask(take) << off);
            uint32_t chunk = uint32_t(((v >> done) & low_mask(take)) << off);
            sig[bit >> 5] = (sig[bit >> 5] & ~m) | chunk;
            done += take;
        }
    } else {
        uint64_t m = low_mask(width) << lo;
        uint64_t cur = uint64_t(sig);
        cur = (cur & ~m) | ((v << lo) & m);
        sig = static_cast<T>(cur);
    }
}

template <class T>
bool port_bit(const T& sig, int b) {
    return port_field(sig, b, 1) != 0;
}

template <class T>
void port_set_bit(T& sig, int b, bool v) {
    port_set_field(sig, b, 1, v ? 1 : 0);
}

template <class T>
Bits port_bits(const T& sig, int lo, int width) {
    Bits r;
    for (int i = 0; i < Bits::kWords && i * 64 < width; ++i)
        r.w[i] = port_field(sig, lo + i * 64, std::min(64, width - i * 64));
    return r;
}

template <class T>
void port_set_bits(T& sig, int lo, int width, const Bits& v) {
    for (int i = 0; i < Bits::kWords && i * 64 < width; ++i)
        port_set_field(sig, lo + i * 64, std::min(64, width - i * 64), v.w[i]);
}

uint64_t mix_seed(uint64_t seed, uint64_t salt) {
    uint64_t z = seed + 0x9E3779B97F4A7C15ull * (salt + 1);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

std::string hex(uint64_t v) {
    char text[32];
    std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)v);
    return text;
}

}  // namespace

// ============================================================================
// Construction
// ============================================================================
Tb::Tb(const TbOptions& options)
    : options_(options), rng_(mix_seed(options.seed, 0xA5)), margin_rng_(mix_seed(options.seed, 0x3C)) {
    // random initial state of every variable, as --x-initial unique expects
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(options_.seed % 0x7FFFFFFEull) + 1);
    context_->fatalOnError(true);
    // Assertions start at the first reset edge. Before it the synchronized
    // reset holds a random value and the checkers would judge random state.
    context_->assertOn(false);
#if VM_TRACE_FST
    if (options_.trace) context_->traceEverOn(true);
#endif
    top_ = std::make_unique<Vsmb_top>(context_.get(), "TOP");

    if (options_.trace) {
#if VM_TRACE_FST
        trace_ = std::make_unique<VerilatedFstC>();
        top_->trace(trace_.get(), 99);
        trace_->open(options_.trace_file.empty() ? "smb_tb.fst" : options_.trace_file.c_str());
#else
        throw std::runtime_error("trace requested, but the harness was built without --trace-fst");
#endif
    }

    // instances and macro models
    int index = 0;
    for (Shape s : {Shape::A, Shape::B, Shape::C, Shape::D}) {
        for (int local = 0; local < num_of(s); ++local, ++index) {
            Inst inst;
            inst.shape = s;
            inst.local = local;
            inst.model = std::make_unique<MacroModel>(s, default_topo(s), mix_seed(options_.seed, 100 + index));
            int width = shape_geom(s).macro_w;
            for (int w = 0; w < Bits::kWords; ++w) inst.rdata.w[w] = rng_();
            inst.rdata = inst.rdata.masked(width);
            inst_.push_back(std::move(inst));
        }
    }
    out_.dyn_fail.assign(NUM_INST, false);
    shadow_group_cfg_.assign(16, 0);
    shadow_inst_cfg_.assign(NUM_INST, 0);

    bitmap_ = std::make_shared<BitmapSink>([this](const std::string& message) { error(message); });
    add_agent(bitmap_);
    fuse_ = std::make_shared<FuseModel>(*this);
    add_agent(fuse_);

    // every test runs a standalone tile, so the link inputs are idle
    top_->fuse_role = 0;
    top_->tile_id = 0;
    top_->s_link_req = 0;
    top_->s_link_data = 0;
    top_->m_link_ack = 0;

    rst_n_pin_ = false;
    top_->clk = 0;
    drive_inputs();
    top_->eval();

    if (options_.initial_reset) reset();
    trst_n_ = true;
}

Tb::~Tb() {
#if VM_TRACE_FST
    if (trace_) trace_->close();
#endif
    if (top_) top_->final();
    smb_write_coverage(context_.get());
}

// ============================================================================
// Configuration
// ============================================================================
int Tb::num_of(Shape s) const {
    switch (s) {
        case Shape::A: return NUM_A;
        case Shape::B: return NUM_B;
        case Shape::C: return NUM_C;
        default: return NUM_D;
    }
}

int Tb::first_of(Shape s) const {
    switch (s) {
        case Shape::A: return 0;
        case Shape::B: return NUM_A;
        case Shape::C: return NUM_A + NUM_B;
        default: return NUM_A + NUM_B + NUM_C;
    }
}

Shape Tb::shape_of(int inst) const { return inst_.at(inst).shape; }

void Tb::error(const std::string& message) {
    if (errors_.size() < 20)
        errors_.push_back("cycle " + std::to_string(cycle_) + ": " + message);
}

// ============================================================================
// Reset
// ============================================================================
void Tb::set_rst_n(bool v) {
    if (v != rst_n_pin_)
        for (auto& agent : agents_) agent->on_reset_pin(!v);
    rst_n_pin_ = v;
}

// The two-flop synchronizer puts the rst_n pin of cycle n-2 on the internal
// reset in cycle n, and a low internal reset resets the registers at edge n+1.
bool Tb::internal_reset_low(uint64_t cyc) const {
    if (cyc < 2) return false;
    uint64_t pin_cycle = cyc - 2;
    if (pin_cycle >= rst_history_.size()) return !rst_n_pin_;
    return !rst_history_[pin_cycle];
}

bool Tb::in_reset(uint64_t cyc) const { return internal_reset_low(cyc); }

void Tb::reset(int cycles) {
    set_rst_n(false);
    tick(cycles < 1 ? 1 : cycles);
    set_rst_n(true);
    // wait until the domain has left reset: pin high in cycle f, internal
    // reset high from f+2, first ordinary edge f+3
    uint64_t high_from = cycle_;
    while (cycle_ < high_from + 3) tick();
}

// ============================================================================
// Pins
// ============================================================================
void Tb::set_hold(int ctrl, bool v) {
    if (v)
        hold_ |= 1u << ctrl;
    else
        hold_ &= ~(1u << ctrl);
}

void Tb::set_scan(bool mode, int iso_mode) {
    scan_mode_ = mode;
    scan_iso_ = iso_mode;
}

void Tb::set_jtag(bool tck, bool tms, bool tdi, bool trst_n) {
    tck_ = tck;
    tms_ = tms;
    tdi_ = tdi;
    trst_n_ = trst_n;
}

bool Tb::tdo() const { return top_->tdo; }

void Tb::clear_monitors() {
    for (Inst& inst : inst_) {
        inst.ops.clear();
        inst.dyn_fail_cycles.clear();
        inst.active_edges.clear();
        inst.restored_cycles.clear();
        inst.margin_changes.clear();
    }
    done_rise_ = 0;
}

// ============================================================================
// Functional traffic
// ============================================================================
void Tb::func_traffic(uint64_t inst_mask, double p) {
    for (int i = 0; i < NUM_INST; ++i) inst_[i].traffic = (inst_mask >> i) & 1u;
    traffic_p_ = p;
}

void Tb::func_request(int inst, const FuncReq& req) {
    Inst& target = inst_.at(inst);
    target.req = req;
    pending_request_mask_ |= 1ull << inst;
}

Tb::FuncReq Tb::random_request(const Inst& inst) {
    const ShapeGeom& g = shape_geom(inst.shape);
    std::uniform_real_distribution<double> coin(0.0, 1.0);
    FuncReq r;
    auto pick_addr = [&]() -> uint32_t {
        // half of the addresses come from a small pool to get back-to-back
        // accesses of one word
        if (coin(rng_) < 0.5) return uint32_t(rng_() % 8) * 37u & uint32_t(low_mask(g.addr_w));
        return uint32_t(rng_() & low_mask(g.addr_w));
    };
    r.waddr = pick_addr();
    r.raddr = pick_addr();
    for (int w = 0; w < Bits::kWords; ++w) {
        r.wdata.w[w] = rng_();
        r.wmask.w[w] = rng_();
    }
    if (coin(rng_) < 0.3) r.wmask = Bits::ones(g.data_w);
    r.wdata = r.wdata.masked(g.data_w);
    r.wmask = r.wmask.masked(g.data_w);

    switch (inst.shape) {
        case Shape::A:
        case Shape::B:
            if (coin(rng_) < traffic_p_) {
                if (coin(rng_) < 0.5)
                    r.wr = true;
                else
                    r.rd = true;
            }
            if (r.rd) r.raddr = r.waddr;
            break;
        case Shape::C:
            r.wr = coin(rng_) < traffic_p_;
            r.rd = coin(rng_) < traffic_p_;
            break;
        default:
            r.rd = coin(rng_) < traffic_p_;
            break;
    }
    return r;
}

void Tb::drive_func(Inst& inst, int index) {
    bool pending = (pending_request_mask_ >> index) & 1u;
    if (!pending) inst.req = inst.traffic ? random_request(inst) : FuncReq();

    const ShapeGeom& g = shape_geom(inst.shape);
    const FuncReq& r = inst.req;
    int n = inst.local;
    inst.prev_margin_driven = inst.margin_driven;
    inst.margin_driven = inst.margin_random ? int(margin_rng_() & 15u) : inst.margin_setting;
    auto sram = [&](auto& ce, auto& we, auto& wmask, auto& addr, auto& wdata) {
        port_set_bit(ce, n, r.wr || r.rd);
        port_set_bit(we, n, r.wr);
        port_set_field(addr, n * g.addr_w, g.addr_w, r.wr ? r.waddr : r.raddr);
        port_set_bits(wmask, n * g.data_w, g.data_w, r.wmask);
        port_set_bits(wdata, n * g.data_w, g.data_w, r.wdata);
    };
    switch (inst.shape) {
        case Shape::A:
            sram(top_->s_func_a_ce, top_->s_func_a_we, top_->s_func_a_wmask, top_->s_func_a_addr,
                 top_->s_func_a_wdata);
            port_set_bits(top_->m_mem_a_rdata, n * g.macro_w, g.macro_w, inst.rdata);
            port_set_field(top_->s_func_a_margin, n * 4, 4, uint64_t(inst.margin_driven));
            break;
        case Shape::B:
            sram(top_->s_func_b_ce, top_->s_func_b_we, top_->s_func_b_wmask, top_->s_func_b_addr,
                 top_->s_func_b_wdata);
            port_set_bits(top_->m_mem_b_rdata, n * g.macro_w, g.macro_w, inst.rdata);
            port_set_field(top_->s_func_b_margin, n * 4, 4, uint64_t(inst.margin_driven));
            break;
        case Shape::C:
            port_set_bit(top_->s_func_c_wen, n, r.wr);
            port_set_field(top_->s_func_c_waddr, n * g.addr_w, g.addr_w, r.waddr);
            port_set_bits(top_->s_func_c_wmask, n * g.data_w, g.data_w, r.wmask);
            port_set_bits(top_->s_func_c_wdata, n * g.data_w, g.data_w, r.wdata);
            port_set_bit(top_->s_func_c_ren, n, r.rd);
            port_set_field(top_->s_func_c_raddr, n * g.addr_w, g.addr_w, r.raddr);
            port_set_bits(top_->m_mem_c_rdata, n * g.macro_w, g.macro_w, inst.rdata);
            port_set_field(top_->s_func_c_margin, n * 4, 4, uint64_t(inst.margin_driven));
            break;
        default:
            port_set_bit(top_->s_func_d_ce, n, r.rd);
            port_set_field(top_->s_func_d_addr, n * g.addr_w, g.addr_w, r.raddr);
            port_set_bits(top_->m_mem_d_rdata, n * g.macro_w, g.macro_w, inst.rdata);
            port_set_field(top_->s_func_d_margin, n * 4, 4, uint64_t(inst.margin_driven));
            break;
    }
}

// ============================================================================
// Margin pins
// ============================================================================
void Tb::set_func_margin(int inst, int setting) {
    if (setting < 0 || setting > 15)
        throw std::out_of_range("set_func_margin: setting " + std::to_string(setting) + " is not 4 bits");
    inst_.at(inst).margin_setting = setting;
}

void Tb::func_margin_random(uint64_t inst_mask) {
    for (int i = 0; i < NUM_INST; ++i) inst_[i].margin_random = (inst_mask >> i) & 1u;
}

bool Tb::margin_member(int inst) const {
    if (!((test_candidates() >> inst) & 1u)) return false;
    int group = (shadow_inst_cfg_[inst] >> 4) & 15;
    return ((shadow_group_cfg_[group] >> reg::GCFG_MARGIN_LO) & 15u) != 0;
}

// ============================================================================
// Test window
// ============================================================================
uint64_t Tb::test_candidates() const {
    uint64_t mask = 0;
    for (int i = 0; i < NUM_INST; ++i) {
        uint32_t cfg = shadow_inst_cfg_[i];
        int group = (cfg >> 4) & 15;
        if ((cfg & 1u) && ((shadow_group_enable_ >> group) & 1u)) mask |= 1ull << i;
    }
    return mask;
}

bool Tb::in_test_window(int inst) const {
    const Inst& target = inst_.at(inst);
    return target.test_active && target.prev_active;
}

// ============================================================================
// APB
// ============================================================================
void Tb::apb_start(bool write, uint16_t addr, uint32_t data, uint8_t strb) {
    if (apb_busy()) throw std::logic_error("apb_start while a transfer is in progress");
    apb_.phase = ApbPhase::Setup;
    apb_.write = write;
    apb_.addr = addr;
    apb_.wdata = data;
    apb_.strb = strb;
    apb_.waits = 0;
    apb_.saw_reset = false;
    apb_.expect_error_free = false;
    if (write && (addr & 0xFFFC) == reg::CMD && (data & reg::CMD_INVOKE) && (strb & 1u)) {
        invoke_in_flight_ = true;
        invoke_start_cycle_ = cycle_;
    }
}

uint32_t Tb::apb_read(uint16_t addr, bool* err) {
    if (options_.apb_idle_max > 0) tick(int(rng_() % uint64_t(options_.apb_idle_max + 1)));
    apb_start(false, addr, 0, 0);
    apb_.expect_error_free = err == nullptr;
    while (apb_busy()) tick();
    if (err) *err = apb_.last_err;
    return apb_.last_rdata;
}

void Tb::apb_write(uint16_t addr, uint32_t data, bool* err, uint8_t strb) {
    if (options_.apb_idle_max > 0) tick(int(rng_() % uint64_t(options_.apb_idle_max + 1)));
    apb_start(true, addr, data, strb);
    apb_.expect_error_free = err == nullptr;
    while (apb_busy()) tick();
    if (err) *err = apb_.last_err;
}

void Tb::apb_drive() {
    switch (apb_.phase) {
        case ApbPhase::Idle:
            top_->s_apb_psel = 0;
            top_->s_apb_penable = 0;
            break;
        case ApbPhase::Setup:
        case ApbPhase::Access:
            top_->s_apb_psel = 1;
            top_->s_apb_penable = apb_.phase == ApbPhase::Access;
            top_->s_apb_pwrite = apb_.write;
            top_->s_apb_paddr = apb_.addr;
            top_->s_apb_pwdata = apb_.write ? apb_.wdata : uint32_t(rng_());
            top_->s_apb_pstrb = apb_.write ? apb_.strb : 0;
            if (apb_.phase == ApbPhase::Setup) top_->s_apb_pprot = uint8_t(rng_() & 7u);
            break;
    }
}

void Tb::apb_sample() {
    bool pready = top_->s_apb_pready;
    bool pslverr = top_->s_apb_pslverr;
    uint32_t prdata = top_->s_apb_prdata;
    out_.pready = pready;
    out_.pslverr = pslverr;
    out_.prdata = prdata;

    // PREADY stays low while the domain is in reset
    if (checks_armed_ && cycle_ >= 1 && internal_reset_low(cycle_ - 1) && pready)
        error("PREADY high while the clk domain is in reset");

    if (apb_.phase == ApbPhase::Idle) return;
    if (apb_.phase == ApbPhase::Setup) {
        apb_.phase = ApbPhase::Access;
        return;
    }

    // the wait count is only defined when no reset edge falls in the access phase
    if (!rst_n_pin_ || internal_reset_low(cycle_)) apb_.saw_reset = true;

    if (pslverr && !pready) error("PSLVERR without PREADY at " + hex(apb_.addr));
    if (!pready) {
        if (++apb_.waits > 100000) {
            error("no PREADY for the access at " + hex(apb_.addr));
            apb_.phase = ApbPhase::Idle;
            apb_.last_err = true;
            apb_.last_rdata = 0;
        }
        return;
    }

    // completion
    apb_.phase = ApbPhase::Idle;
    apb_.last_rdata = prdata;
    apb_.last_err = pslverr;
    apb_.last_waits = apb_.waits;
    apb_.last_ready_cycle = cycle_;
    std::string what = std::string(apb_.write ? "write " : "read ") + hex(apb_.addr);
    if (apb_.expect_waits == 0 && !apb_.saw_reset && (apb_.waits < 2 || apb_.waits > 3))
        error(what + " completed with " + std::to_string(apb_.waits) + " wait states");
    if (pslverr && prdata != 0) error(what + " refused with PRDATA " + hex(prdata));
    if (apb_.write && prdata != 0) error(what + " returned PRDATA " + hex(prdata));
    if (pslverr && apb_.expect_error_free) error("unexpected PSLVERR on " + what);

    if (apb_.write && !pslverr) snoop_write(apb_.addr, apb_.wdata, apb_.strb);
    if (apb_.write && (apb_.addr & 0xFFFC) == reg::CMD && invoke_in_flight_) {
        if (!pslverr && (apb_.wdata & reg::CMD_INVOKE)) invoke_seen_ = true;
        invoke_in_flight_ = false;
    }
}

void Tb::snoop_write(uint16_t addr, uint32_t data, uint8_t strb) {
    uint32_t lanes = 0;
    for (int b = 0; b < 4; ++b)
        if ((strb >> b) & 1u) lanes |= 0xFFu << (8 * b);
    auto merge = [&](uint32_t& value) { value = (value & ~lanes) | (data & lanes); };
    uint16_t word = addr & 0xFFFC;
    if (word == reg::GROUP_ENABLE) merge(shadow_group_enable_);
    for (int g = 0; g < int(shadow_group_cfg_.size()); ++g)
        if (word == reg::group_cfg(g)) merge(shadow_group_cfg_[g]);
    if (word == reg::RA_CMD && (strb & 1u) && (data & reg::RA_CMD_CLEAR))
        for (Inst& inst : inst_) inst.ecc_table.clear();
    for (int i = 0; i < NUM_INST; ++i)
        if (word == reg::inst_cfg(i)) merge(shadow_inst_cfg_[i]);
}

// ============================================================================
// Cycle
// ============================================================================
void Tb::drive_inputs() {
    if (rst_history_.size() <= cycle_) rst_history_.resize(cycle_ + 1);
    rst_history_[cycle_] = rst_n_pin_;
    if (internal_reset_low(cycle_))
        for (Inst& inst : inst_) inst.ecc_table.clear();

    top_->rst_n = rst_n_pin_;
    top_->mbist_hold = hold_ & 0xFu;
    top_->scan_mode = scan_mode_;
    top_->scan_iso_mode = scan_iso_ & 3;
    top_->tck = tck_;
    top_->tms = tms_;
    top_->tdi = tdi_;
    top_->trst_n = trst_n_;
    top_->m_fuse_rdata = 0;
    top_->m_fuse_rvalid = 0;

    apb_drive();
    for (int i = 0; i < NUM_INST; ++i) drive_func(inst_[i], i);
    pending_request_mask_ = 0;
}

void Tb::tick(int n) {
    for (int k = 0; k < n; ++k) {
        if (clock_owner_)
            clock_owner_();
        else
            edge();
    }
}

void Tb::edge() {
    if (cycle_ >= options_.watchdog_cycles)
        throw std::runtime_error("harness watchdog: " + std::to_string(cycle_) + " cycles");

    drive_inputs();
    for (auto& agent : agents_) agent->drive(*top_, cycle_);
    top_->clk = 0;
    top_->eval();
    dump(cycle_ * 10 + 5);

    sample_outputs();
    for (auto& agent : agents_) agent->sample(*top_, cycle_);
    for (auto& agent : agents_) agent->between_edges(*top_, cycle_);

    context_->timeInc(5);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(5);
    ++cycle_;
    apply_macro_ops();
    dump(cycle_ * 10);

    if (context_->gotFinish()) throw std::runtime_error("simulation stopped ($stop or $finish)");
}

void Tb::dump(uint64_t time) {
#if VM_TRACE_FST
    if (trace_) trace_->dump(time);
#else
    (void)time;
#endif
}

void Tb::sample_outputs() {
    // the first reset edge makes the pins meaningful
    if (!checks_armed_ && cycle_ >= 1 && internal_reset_low(cycle_ - 1)) {
        checks_armed_ = true;
        context_->assertOn(true);
    }

    // domain leaves reset at the edge after the first cycle with the internal reset high
    if (cycle_ >= 1 && internal_reset_low(cycle_ - 1) && !internal_reset_low(cycle_)) reset_exit_ = cycle_ + 1;

    out_.done = top_->mbist_done;
    out_.fail = top_->mbist_fail;
    out_.busy = top_->mbist_busy;
    out_.repair_ready = top_->repair_ready;
    out_.paused = top_->mbist_paused & 0xFu;
    for (int i = 0; i < NUM_INST; ++i) out_.dyn_fail[i] = port_bit(top_->mbist_dyn_fail, i);

    if (checks_armed_) {
        if (out_.done && !prev_done_) done_rise_ = cycle_;
        for (int i = 0; i < NUM_INST; ++i)
            if (out_.dyn_fail[i]) inst_[i].dyn_fail_cycles.push_back(cycle_);
    }
    prev_done_ = out_.done;

    apb_sample();

    for (int i = 0; i < NUM_INST; ++i) {
        sample_test_active(inst_[i], i);
        sample_pins(inst_[i], i);
        check_func_path(inst_[i], i);
        check_margin_path(inst_[i], i);
    }
    levels_armed_ = checks_armed_;

    // a reset edge returns every register, and so the configuration, to zero
    if (internal_reset_low(cycle_)) {
        shadow_group_enable_ = 0;
        for (uint32_t& cfg : shadow_group_cfg_) cfg = 0;
        for (uint32_t& cfg : shadow_inst_cfg_) cfg = 0;
        invoke_in_flight_ = false;
        ra_dirty_ = 0;
    }
}

// Edges are kept once the previous sample was armed too, so the random
// levels before the first reset never show as an edge.
void Tb::sample_test_active(Inst& inst, int index) {
    const bool active = port_bit(top_->mbist_test_active, index);
    const bool restored = port_bit(top_->mbist_restored, index);
    if (levels_armed_) {
        if (active != inst.test_active) inst.active_edges.push_back({cycle_, active});
        if (restored) {
            inst.restored_cycles.push_back(cycle_);
            if (active || !inst.test_active)
                error("instance " + std::to_string(index) +
                      " mbist_restored high outside the first cycle after mbist_test_active fell");
        }
    }
    inst.prev_active = inst.test_active;
    inst.test_active = active;
    inst.restored = restored;
}

void Tb::sample_pins(Inst& inst, int index) {
    (void)index;
    const ShapeGeom& g = shape_geom(inst.shape);
    int n = inst.local;
    PinSample p;
    auto sram = [&](auto& ce, auto& we, auto& wmask, auto& addr, auto& wdata, auto& spare) {
        bool enable = port_bit(ce, n);
        bool write = port_bit(we, n);
        p.wr = enable && write;
        p.rd = enable && !write;
        p.waddr = p.raddr = uint32_t(port_field(addr, n * g.addr_w, g.addr_w));
        p.spare = port_bit(spare, n);
        p.wmask = port_bits(wmask, n * g.macro_w, g.macro_w);
        p.wdata = port_bits(wdata, n * g.macro_w, g.macro_w);
    };
    switch (inst.shape) {
        case Shape::A:
            sram(top_->m_mem_a_ce, top_->m_mem_a_we, top_->m_mem_a_wmask, top_->m_mem_a_addr,
                 top_->m_mem_a_wdata, top_->m_mem_a_spare);
            for (int k = 0; k < g.spare_rows; ++k)
                inst.model->set_repair(k, port_bit(top_->m_mem_a_rep_row_en, n * g.spare_rows + k),
                                       int(port_field(top_->m_mem_a_rep_row,
                                                      (n * g.spare_rows + k) * g.row_bits, g.row_bits)));
            for (int k = 0; k < g.spare_io; ++k)
                inst.model->set_repair_col(k, port_bit(top_->m_mem_a_rep_col_en, n * g.spare_io + k),
                                           int(port_field(top_->m_mem_a_rep_col,
                                                          (n * g.spare_io + k) * g.io_idx_w, g.io_idx_w)));
            break;
        case Shape::B:
            sram(top_->m_mem_b_ce, top_->m_mem_b_we, top_->m_mem_b_wmask, top_->m_mem_b_addr,
                 top_->m_mem_b_wdata, top_->m_mem_b_spare);
            for (int k = 0; k < g.spare_rows; ++k)
                inst.model->set_repair(k, port_bit(top_->m_mem_b_rep_row_en, n * g.spare_rows + k),
                                       int(port_field(top_->m_mem_b_rep_row,
                                                      (n * g.spare_rows + k) * g.row_bits, g.row_bits)));
            for (int k = 0; k < g.spare_io; ++k)
                inst.model->set_repair_col(k, port_bit(top_->m_mem_b_rep_col_en, n * g.spare_io + k),
                                           int(port_field(top_->m_mem_b_rep_col,
                                                          (n * g.spare_io + k) * g.io_idx_w, g.io_idx_w)));
            break;
        case Shape::C:
            p.wr = port_bit(top_->m_mem_c_wen, n);
            p.rd = port_bit(top_->m_mem_c_ren, n);
            p.waddr = uint32_t(port_field(top_->m_mem_c_waddr, n * g.addr_w, g.addr_w));
            p.raddr = uint32_t(port_field(top_->m_mem_c_raddr, n * g.addr_w, g.addr_w));
            p.wmask = port_bits(top_->m_mem_c_wmask, n * g.macro_w, g.macro_w);
            p.wdata = port_bits(top_->m_mem_c_wdata, n * g.macro_w, g.macro_w);
            break;
        default:
            p.rd = port_bit(top_->m_mem_d_ce, n);
            p.raddr = uint32_t(port_field(top_->m_mem_d_addr, n * g.addr_w, g.addr_w));
            break;
    }
    switch (inst.shape) {
        case Shape::A: p.margin = int(port_field(top_->m_mem_a_margin, n * 4, 4)); break;
        case Shape::B: p.margin = int(port_field(top_->m_mem_b_margin, n * 4, 4)); break;
        case Shape::C: p.margin = int(port_field(top_->m_mem_c_margin, n * 4, 4)); break;
        default: p.margin = int(port_field(top_->m_mem_d_margin, n * 4, 4)); break;
    }
    inst.pins = p;
}

// The functional path is checked against a plain one-register pipeline: the
// pins of cycle n against the functional request of cycle n-1, and the
// functional read data against the macro read data of the same cycle.
void Tb::check_func_path(Inst& inst, int index) {
    const ShapeGeom& g = shape_geom(inst.shape);
    const PinSample& p = inst.pins;
    const FuncReq& q = inst.prev_req;
    bool single_port = inst.shape == Shape::A || inst.shape == Shape::B;
    Bits data_bits = Bits::ones(g.data_w);

    auto write_matches = [&]() {
        return q.wr && p.waddr == q.waddr && !p.spare && (p.wmask & data_bits) == q.wmask &&
               (p.wdata & data_bits) == q.wdata;
    };
    auto read_matches = [&]() { return q.rd && p.raddr == q.raddr && !p.spare; };

    // record the operations at the pins
    if (checks_armed_) {
        if (p.rd) {
            PinOp op{cycle_, false, p.spare, p.raddr, read_matches(), Bits(), Bits(), p.margin};
            if (single_port) {
                op.wdata = p.wdata;
                op.wmask = p.wmask;
            }
            inst.ops.push_back(op);
        }
        if (p.wr)
            inst.ops.push_back(
                PinOp{cycle_, true, p.spare, p.waddr, write_matches(), p.wdata, p.wmask, p.margin});
    }

    bool idle = !p.wr && !p.rd;
    auto mismatch = [&](const std::string& what) {
        ++func_mismatches_;
        if (func_mismatches_ <= 5)
            error("instance " + std::to_string(index) + " functional path: " + what);
    };

    // pins of this cycle against the request of the previous cycle. Scan mode
    // holds the macro pins idle, so the pipeline rule is skipped while it is on.
    if (checks_armed_ && cycle_ >= 1 && !scan_mode_) {
        uint64_t prev = cycle_ - 1;
        if (internal_reset_low(prev)) {
            if (!idle) mismatch("macro operation after a reset edge");
        } else if (inst.prev_checked) {
            if (!inst.prev_repair_ready) {
                if (!idle) mismatch("macro operation before repair_ready");
            } else {
                bool want_wr = q.wr, want_rd = q.rd;
                if (p.wr != want_wr || p.rd != want_rd) {
                    mismatch(std::string("expected ") + (want_wr ? "write " : "") + (want_rd ? "read " : "") +
                             (want_wr || want_rd ? "" : "no operation ") + "but pins show " +
                             (p.wr ? "write " : "") + (p.rd ? "read " : "") + (idle ? "no operation" : ""));
                } else {
                    if (p.wr && !write_matches())
                        mismatch("write differs from the request at " + hex(q.waddr));
                    if (p.rd && !read_matches()) mismatch("read differs from the request at " + hex(q.raddr));
                    if (single_port && !idle && (p.wmask.any() || p.wdata.any()) &&
                        ((p.wmask | p.wdata) & ~data_bits).any())
                        mismatch("spare I/O bits driven in functional mode");
                }
            }
        }
    }

    // The collar takes the request of this cycle unless mbist_test_active was
    // high in this cycle and the one before. Functional read data follows the
    // macro read data while mbist_test_active is low.
    bool checked_now = checks_armed_ && !internal_reset_low(cycle_) && !in_test_window(index) && !scan_mode_;
    if (checked_now && !inst.test_active && out_.repair_ready) {
        Bits seen;
        int n = inst.local;
        switch (inst.shape) {
            case Shape::A: seen = port_bits(top_->s_func_a_rdata, n * g.data_w, g.data_w); break;
            case Shape::B: seen = port_bits(top_->s_func_b_rdata, n * g.data_w, g.data_w); break;
            case Shape::C: seen = port_bits(top_->s_func_c_rdata, n * g.data_w, g.data_w); break;
            default: seen = port_bits(top_->s_func_d_rdata, n * g.data_w, g.data_w); break;
        }
        if (seen != (inst.rdata & data_bits))
            mismatch("read data " + seen.to_hex(g.data_w) + " differs from the macro's " +
                     inst.rdata.masked(g.data_w).to_hex(g.data_w));
    }

    inst.prev_req = inst.req;
    inst.prev_checked = checked_now;
    inst.prev_repair_ready = out_.repair_ready;
}

// A collar that does not own its margin pins passes the functional margin
// input through its macro input register, in reset, before repair_ready and
// in scan mode too. Only a member of a sweep group can own them, and never
// before the second cycle of mbist_test_active or after the collar takes
// functional requests again, so its pins are checked only in a cycle that
// follows one with mbist_test_active low.
void Tb::check_margin_path(Inst& inst, int index) {
    const PinSample& p = inst.pins;
    if (!checks_armed_) return;

    if (!inst.margin_seen || p.margin != inst.margin_changes_base) {
        if (inst.margin_seen) inst.margin_changes.push_back({cycle_, p.margin});
        inst.margin_changes_base = p.margin;
        inst.margin_seen = true;
    }
    if (margin_monitor_) margin_monitor_(index, cycle_, p.wr || p.rd, p.margin);

    if (cycle_ < 1 || !levels_armed_) return;
    bool owned_possible = margin_member(index) && inst.prev_active && !internal_reset_low(cycle_ - 1);
    if (owned_possible || p.margin == inst.prev_margin_driven) return;
    ++func_mismatches_;
    if (func_mismatches_ <= 5)
        error("instance " + std::to_string(index) + " functional path: margin pins " + hex(uint64_t(p.margin)) +
              ", functional margin of the previous cycle " + hex(uint64_t(inst.prev_margin_driven)));
}

// The macro acts at the edge that ends the cycle of its pin values. A
// register file read and write in one cycle go through read_concurrent, read
// first, so a port-interaction fault sees the write of the same cycle.
void Tb::apply_macro_ops() {
    uint64_t pin_cycle = cycle_ - 1;
    if (!checks_armed_) return;
    for (Inst& inst : inst_) {
        const PinSample& p = inst.pins;
        int width = inst.model->macro_w();
        inst.model->set_margin(p.margin);
        if (p.rd && p.wr && inst.shape == Shape::C)
            inst.rdata =
                inst.model->read_concurrent(pin_cycle, p.raddr, p.waddr, p.wdata, p.wmask.masked(width))
                    .masked(width);
        else if (p.rd)
            inst.rdata = inst.model->read(pin_cycle, p.raddr, p.spare).masked(width);
        if (p.wr) inst.model->write(pin_cycle, p.waddr, p.spare, p.wdata, p.wmask.masked(width));
    }
}

bool Tb::run_until_done(uint64_t max_cycles) {
    uint64_t start = cycle_;
    for (;;) {
        bool risen = invoke_seen_ ? done_rise_ > 0 && done_rise_ >= invoke_start_cycle_ : out_.done;
        if (risen && out_.done) return true;
        if (cycle_ - start >= max_cycles) {
            error("watchdog: no mbist_done within " + std::to_string(max_cycles) + " cycles");
            return false;
        }
        tick();
    }
}
