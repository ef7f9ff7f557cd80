// ============================================================================
// jtag_driver.cpp : bit-level JTAG host with TCK asynchronous to clk
// ============================================================================
#include "jtag_driver.h"

#include <stdexcept>

#include "Vsmb_top.h"
#include "tb.h"

const char* tap::state_name(int state) {
    switch (state) {
        case ST_IDLE: return "idle";
        case ST_DONE: return "done";
        case ST_BUSY: return "busy";
        case ST_REFUSED: return "refused";
        case ST_OVERRUN: return "overrun";
        default: return "reserved";
    }
}

uint64_t JtagDriver::Scan::value() const {
    uint64_t v = 0;
    for (size_t i = 0; i < tdo.size() && i < 64; ++i)
        if (tdo[i]) v |= 1ull << i;
    return v;
}

// ============================================================================
// Set-up
// ============================================================================
JtagDriver::JtagDriver(Tb& tb, uint64_t period_ps, uint64_t phase_ps)
    : tb_(tb), period_ps_(period_ps), phase_ps_(phase_ps % tap::CLK_PERIOD_PS) {
    if (period_ps < 2) throw std::invalid_argument("TCK period below 2 ps");
}

void JtagDriver::set_period(uint64_t period_ps) {
    if (period_ps < 2) throw std::invalid_argument("TCK period below 2 ps");
    period_ps_ = period_ps;
}

uint64_t JtagDriver::now_ps() const { return tb_.cycle() * tap::CLK_PERIOD_PS; }

// A host that was idle starts its next edge at a point of the clk period that
// moves on by an odd step every time, so successive operations meet clk at
// different phases.
void JtagDriver::start_cursor() {
    if (cursor_ >= now_ps()) return;
    cursor_ = now_ps() + phase_ps_;
    phase_ps_ = (phase_ps_ + 617) % tap::CLK_PERIOD_PS;
}

// ============================================================================
// Event queue
// ============================================================================
void JtagDriver::push(const Pins& pins, uint64_t time, const Event& shape) {
    Event e = shape;
    e.time = time;
    e.seq = ++seq_;
    e.pins = pins;
    events_.push_back(e);
    queued_ = pins;
}

void JtagDriver::push_cycle(const Cycle& c) {
    const uint64_t low = period_ps_ / 2;

    Pins setup = queued_;
    setup.tck = false;
    setup.tms = c.tms;
    setup.tdi = c.tdi;
    push(setup, cursor_, Event{});

    Pins rise = setup;
    rise.tck = true;
    Event at_rise;
    at_rise.sample_scan = c.sample_scan;
    at_rise.expect_en = c.expect_en;
    at_rise.mark = c.rise_mark;
    at_rise.mark_scan = c.scan;
    push(rise, cursor_ + low, at_rise);
    if (c.rise_mark == Mark::Capture) scans_[size_t(c.scan)].capture_ps = cursor_ + low;

    Pins fall = rise;
    fall.tck = false;
    Event at_fall;
    at_fall.mark = c.fall_mark;
    at_fall.mark_scan = c.scan;
    at_fall.complete_scan = c.complete_scan;
    push(fall, cursor_ + period_ps_, at_fall);
    if (c.fall_mark == Mark::Update) scans_[size_t(c.scan)].update_ps = cursor_ + period_ps_;

    cursor_ += period_ps_;
}

void JtagDriver::to_idle_from_reset() {
    if (state_ == TapState::Unknown) {
        Cycle leave{true};
        leave.expect_en = -1;
        for (int k = 0; k < 5; ++k) push_cycle(leave);
    }
    if (state_ != TapState::Idle) push_cycle(Cycle{false});
    state_ = TapState::Idle;
}

// ============================================================================
// Operations
// ============================================================================
void JtagDriver::queue_reset_tms() {
    start_cursor();
    Cycle leave{true};
    if (state_ == TapState::Unknown) leave.expect_en = -1;
    for (int k = 0; k < 5; ++k) push_cycle(leave);
    state_ = TapState::Reset;
    ir_ = tap::IR_IDCODE;
}

void JtagDriver::queue_trst_level(bool level) {
    start_cursor();
    Pins p = queued_;
    p.trst_n = level;
    push(p, cursor_, Event{});
    if (!level) {
        state_ = TapState::Reset;
        ir_ = tap::IR_IDCODE;
    }
}

void JtagDriver::queue_trst(uint64_t low_ps) {
    queue_trst_level(false);
    cursor_ += low_ps;
    queue_trst_level(true);
    // recovery before the next rising edge of TCK
    cursor_ += period_ps_ / 2;
}

void JtagDriver::trst_now(uint64_t low_ps) {
    events_.clear();
    applied_seq_ = seq_;
    queued_ = pins_;
    cursor_ = 0;
    queue_trst(low_ps);
}

int JtagDriver::queue_shift(bool ir, const std::vector<bool>& bits) {
    if (bits.empty()) throw std::invalid_argument("scan of zero bits");
    start_cursor();
    to_idle_from_reset();

    const int handle = int(scans_.size());
    scans_.emplace_back();

    Cycle select_dr{true};
    push_cycle(select_dr);
    if (ir) push_cycle(select_dr);

    push_cycle(Cycle{false});
    Cycle capture{false};
    capture.rise_mark = Mark::Capture;
    capture.scan = handle;
    push_cycle(capture);

    for (size_t i = 0; i < bits.size(); ++i) {
        Cycle shift;
        shift.tms = i + 1 == bits.size();
        shift.tdi = bits[i];
        shift.sample_scan = handle;
        shift.expect_en = 1;
        push_cycle(shift);
    }

    Cycle update{true};
    update.fall_mark = Mark::Update;
    update.scan = handle;
    push_cycle(update);

    Cycle to_idle{false};
    to_idle.complete_scan = handle;
    push_cycle(to_idle);

    state_ = TapState::Idle;
    return handle;
}

int JtagDriver::queue_dr_unshifted() {
    start_cursor();
    to_idle_from_reset();

    const int handle = int(scans_.size());
    scans_.emplace_back();

    push_cycle(Cycle{true});
    push_cycle(Cycle{false});

    // Capture-DR straight to Exit1-DR
    Cycle capture{true};
    capture.rise_mark = Mark::Capture;
    capture.scan = handle;
    push_cycle(capture);

    Cycle update{true};
    update.fall_mark = Mark::Update;
    update.scan = handle;
    push_cycle(update);

    Cycle to_idle{false};
    to_idle.complete_scan = handle;
    push_cycle(to_idle);

    state_ = TapState::Idle;
    return handle;
}

int JtagDriver::queue_ir(uint32_t code) {
    std::vector<bool> bits;
    for (int i = 0; i < tap::IR_BITS; ++i) bits.push_back((code >> i) & 1u);
    const int handle = queue_shift(true, bits);
    ir_ = code & ((1u << tap::IR_BITS) - 1);
    return handle;
}

int JtagDriver::queue_dr(const std::vector<bool>& bits) { return queue_shift(false, bits); }

int JtagDriver::queue_dr(uint64_t value, int bits) {
    std::vector<bool> v;
    for (int i = 0; i < bits; ++i) v.push_back(i < 64 && ((value >> i) & 1u));
    return queue_shift(false, v);
}

void JtagDriver::queue_idle(int cycles) {
    start_cursor();
    to_idle_from_reset();
    for (int k = 0; k < cycles; ++k) push_cycle(Cycle{false});
}

void JtagDriver::queue_stop(uint64_t ps) {
    start_cursor();
    cursor_ += ps;
}

void JtagDriver::queue_until(uint64_t time_ps) {
    start_cursor();
    if (cursor_ < time_ps) cursor_ = time_ps;
}

uint64_t JtagDriver::dr_update_delay_ps(int bits) const {
    const uint64_t lead = state_ == TapState::Idle ? 0 : state_ == TapState::Reset ? 1 : 6;
    return (lead + 4 + uint64_t(bits)) * period_ps_;
}

void JtagDriver::queue_pins(bool tck, bool tms, bool tdi, uint64_t delay_ps) {
    start_cursor();
    cursor_ += delay_ps;
    Pins p = queued_;
    p.tck = tck;
    p.tms = tms;
    p.tdi = tdi;
    Event e;
    e.expect_en = -1;
    push(p, cursor_, e);
    state_ = TapState::Unknown;
}

void JtagDriver::flush(uint64_t max_cycles) {
    const uint64_t target = seq_;
    const uint64_t start = tb_.cycle();
    while (applied_seq_ < target) {
        if (tb_.cycle() - start > max_cycles)
            throw std::runtime_error("JTAG driver: queue not drained within " + std::to_string(max_cycles) +
                                     " cycles");
        tb_.tick();
    }
}

// ============================================================================
// Blocking forms
// ============================================================================
void JtagDriver::reset_tms() {
    queue_reset_tms();
    flush();
}

void JtagDriver::reset_trst(uint64_t low_ps) {
    queue_trst(low_ps);
    flush();
}

uint32_t JtagDriver::ir_scan(uint32_t code) {
    const int handle = queue_ir(code);
    flush();
    return uint32_t(scans_[size_t(handle)].value());
}

uint64_t JtagDriver::dr_scan(uint64_t value, int bits) {
    const int handle = queue_dr(value, bits);
    flush();
    return scans_[size_t(handle)].value();
}

std::vector<bool> JtagDriver::dr_scan(const std::vector<bool>& bits) {
    const int handle = queue_dr(bits);
    flush();
    return scans_[size_t(handle)].tdo;
}

void JtagDriver::idle(int cycles) {
    queue_idle(cycles);
    flush();
}

void JtagDriver::stop(uint64_t ps) {
    queue_stop(ps);
    flush();
    while (now_ps() < cursor_) tb_.tick();
}

// ============================================================================
// Pin agent
// ============================================================================
void JtagDriver::drive(Vsmb_top& top, uint64_t cycle) {
    (void)cycle;
    top.tck = pins_.tck;
    top.tms = pins_.tms;
    top.tdi = pins_.tdi;
    top.trst_n = pins_.trst_n;
}

void JtagDriver::between_edges(Vsmb_top& top, uint64_t cycle) {
    const uint64_t window_end = (cycle + 1) * tap::CLK_PERIOD_PS;

    if (free_run_ && events_.empty() && state_ != TapState::Unknown) {
        start_cursor();
        while (cursor_ < window_end) push_cycle(Cycle{state_ == TapState::Reset});
    }

    while (!events_.empty() && events_.front().time < window_end) {
        Event e = events_.front();
        events_.pop_front();
        apply(top, e, cycle);
    }
}

void JtagDriver::apply(Vsmb_top& top, const Event& e, uint64_t cycle) {
    if (e.sample_scan >= 0) scans_[size_t(e.sample_scan)].tdo.push_back(top.tdo);

    const bool rising = !pins_.tck && e.pins.tck;
    if (rising && e.expect_en >= 0 && bool(top.tdo_en) != bool(e.expect_en)) {
        if (tdo_en_errors_ == 0)
            first_tdo_en_error_ = "cycle " + std::to_string(cycle) + ": tdo_en " +
                                  std::to_string(int(top.tdo_en)) + " at a rising edge " +
                                  (e.expect_en ? "in Shift" : "outside Shift");
        ++tdo_en_errors_;
    }
    if (rising) ++tck_cycles_;

    pins_ = e.pins;
    top.tck = pins_.tck;
    top.tms = pins_.tms;
    top.tdi = pins_.tdi;
    top.trst_n = pins_.trst_n;
    top.eval();
    tdo_ = top.tdo;

    if (e.mark_scan >= 0) {
        Scan& s = scans_[size_t(e.mark_scan)];
        if (e.mark == Mark::Capture) s.capture_cycle = int64_t(cycle);
        if (e.mark == Mark::Update) s.update_cycle = int64_t(cycle);
    }
    if (e.complete_scan >= 0) scans_[size_t(e.complete_scan)].complete = true;
    applied_seq_ = e.seq;
}

// ============================================================================
// Access register
// ============================================================================
uint64_t tap_request(bool valid, bool write, uint16_t addr, uint32_t wdata) {
    return uint64_t(valid) | (uint64_t(write) << 1) | (uint64_t(addr) << 2) | (uint64_t(wdata) << 18);
}

TapResponse tap_decode(uint64_t raw) {
    TapResponse r;
    r.raw = raw;
    r.state = int(raw & 7u);
    r.error = (raw >> 3) & 1u;
    r.rdata = uint32_t(raw >> 4);
    return r;
}

void TapAccess::select(uint32_t ir) {
    if (jtag_.ir() != ir || jtag_.state() == JtagDriver::TapState::Unknown) jtag_.ir_scan(ir);
}

int TapAccess::queue(uint32_t ir, uint64_t request) {
    select(ir);
    last_scan_ = jtag_.queue_dr(request, tap::ACCESS_BITS);
    return last_scan_;
}

TapResponse TapAccess::scan(uint32_t ir, uint64_t request) {
    const int handle = queue(ir, request);
    jtag_.flush();
    return response(handle);
}

TapResponse TapAccess::launch_read(uint16_t addr) { return scan(tap::IR_ACCESS, tap_request(true, false, addr, 0)); }

TapResponse TapAccess::launch_write(uint16_t addr, uint32_t data) {
    return scan(tap::IR_ACCESS, tap_request(true, true, addr, data));
}

TapResponse TapAccess::launch_status() { return scan(tap::IR_STATUS, tap_request(true, false, 0, 0)); }

TapResponse TapAccess::poll() {
    const uint32_t ir = jtag_.ir() == tap::IR_STATUS ? tap::IR_STATUS : tap::IR_ACCESS;
    return scan(ir, tap_request(false, false, 0, 0));
}

TapResponse TapAccess::collect(int idle, int max_polls) {
    TapResponse r;
    for (int k = 0; k < max_polls; ++k) {
        if (idle > 0) jtag_.idle(idle);
        r = poll();
        if (r.state != tap::ST_BUSY && r.state != tap::ST_OVERRUN) break;
    }
    return r;
}

TapResponse TapAccess::read(uint16_t addr, int idle) {
    launch_read(addr);
    return collect(idle);
}

TapResponse TapAccess::write(uint16_t addr, uint32_t data, int idle) {
    launch_write(addr, data);
    return collect(idle);
}

TapResponse TapAccess::status(int idle) {
    launch_status();
    return collect(idle);
}
