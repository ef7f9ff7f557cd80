// ============================================================================
// tests_tap_fast_tck.cpp : TAP accesses with TCK faster than clk
// ============================================================================
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "apb_checked.h"
#include "jtag_driver.h"
#include "runner.h"
#include "tb.h"

namespace {

// clk/2, clk/4, clk/10, clk/25 and clk/50
const uint64_t FAST_PERIODS[] = {938, 469, 188, 75, 37};

// ============================================================================
// Register shadow
// ============================================================================
struct Target {
    uint16_t addr;
    const char* name;
    uint32_t mask;
    uint32_t reset;
    bool writable;
};

std::vector<Target> target_list() {
    return {
        {uint16_t(SMB_LFSR_SEED(0)), "LFSR_SEED[0]", 0xFFFFFFFFu, 1u, true},
        {uint16_t(SMB_LFSR_SEED(1)), "LFSR_SEED[1]", 0xFFFFFFFFu, 1u, true},
        {uint16_t(SMB_LFSR_SEED(2)), "LFSR_SEED[2]", 0xFFFFFFFFu, 1u, true},
        {uint16_t(SMB_LFSR_SEED(3)), "LFSR_SEED[3]", 0xFFFFFFFFu, 1u, true},
        {uint16_t(SMB_EXP_SIG_LO(0)), "EXP_SIG_LO[0]", 0xFFFFFFFFu, 0u, true},
        {uint16_t(SMB_EXP_SIG_HI(1)), "EXP_SIG_HI[1]", 0xFFFFFFFFu, 0u, true},
        {uint16_t(SMB_UCODE(1, 5)), "UCODE[1][5]", 0xFFFFFFFFu, 0u, true},
        {uint16_t(SMB_UCODE(3, 63)), "UCODE[3][63]", 0xFFFFFFFFu, 0u, true},
        {SMB_BUDGET, "BUDGET", 0x0000FFFFu, 0x0000FFFFu, true},
        {SMB_STOP_COUNT, "STOP_COUNT", 0x0000FFFFu, 0u, true},
        {SMB_ID, "ID", 0xFFFFFFFFu, reg::ID_VALUE, false},
    };
}

struct Request {
    bool write;
    int target;
    uint32_t data;
};

struct Expected {
    bool error = false;
    uint32_t rdata = 0;
};

class Shadow {
 public:
    Shadow() : targets_(target_list()) {
        for (const Target& t : targets_) value_.push_back(t.reset);
    }

    // the response of a request executed now, with its write applied
    Expected execute(const Request& r) {
        const Target& t = targets_[size_t(r.target)];
        Expected e;
        if (!r.write)
            e.rdata = value_[size_t(r.target)];
        else if (t.writable)
            value_[size_t(r.target)] = r.data & t.mask;
        else
            e.error = true;
        return e;
    }

    const std::vector<Target>& targets() const { return targets_; }
    uint32_t value(int target) const { return value_[size_t(target)]; }

    uint64_t request_bits(const Request& r) const {
        return tap_request(true, r.write, targets_[size_t(r.target)].addr, r.write ? r.data : 0u);
    }

    std::string describe(const Request& r) const {
        char text[80];
        if (r.write)
            std::snprintf(text, sizeof text, "write of 0x%08x to %s", r.data, targets_[size_t(r.target)].name);
        else
            std::snprintf(text, sizeof text, "read of %s", targets_[size_t(r.target)].name);
        return text;
    }

 private:
    std::vector<Target> targets_;
    std::vector<uint32_t> value_;
};

// Every writable register is written and read back at once, with reads of
// other registers and refused writes of ID mixed in.
std::vector<Request> request_list(const Shadow& shadow, std::mt19937_64& random, int rounds) {
    const int count = int(shadow.targets().size());
    std::vector<Request> list;
    for (int k = 0; k < rounds; ++k) {
        const int t = int(random() % uint64_t(count));
        const uint32_t data = uint32_t(random());
        if (shadow.targets()[size_t(t)].writable) {
            list.push_back({true, t, data});
            list.push_back({false, t, 0});
        } else {
            list.push_back({true, t, data});
        }
        if (random() % 3 == 0) list.push_back({false, int(random() % uint64_t(count)), 0});
    }
    return list;
}

// ============================================================================
// Crossing model
// ============================================================================
// TCK side of the crossing. The specification leaves open only when an
// outstanding request completes, so a capture of an outstanding request may
// be busy or done and every other capture has exactly one allowed state.
class Crossing {
 public:
    bool capture(int state, int& allowed_a, int& allowed_b) {
        if (overrun_) {
            allowed_a = allowed_b = tap::ST_OVERRUN;
            overrun_ = false;
        } else if (outstanding_) {
            allowed_a = tap::ST_BUSY;
            allowed_b = tap::ST_DONE;
            if (state == tap::ST_DONE) outstanding_ = false;
        } else {
            allowed_a = allowed_b = tap::ST_IDLE;
        }
        return state == allowed_a || state == allowed_b;
    }

    // Update-DR after a full 50-bit scan, true when the request launches
    bool update(bool valid) {
        if (!valid) return false;
        if (outstanding_) {
            overrun_ = true;
            return false;
        }
        outstanding_ = true;
        return true;
    }

    bool quiet() const { return !outstanding_ && !overrun_; }

 private:
    bool outstanding_ = false;
    bool overrun_ = false;
};

struct Tally {
    int scans = 0;
    int idle = 0;
    int busy = 0;
    int done = 0;
    int overrun = 0;
    int launched = 0;
    int ignored = 0;
    int launched_on_done = 0;
    int repeated = 0;
};

// ============================================================================
// Checked access stream
// ============================================================================
// Scans are queued one ahead, so TCK never stops between them and each
// Update-DR is followed by one Run-Test/Idle cycle only. The request of a
// scan is chosen before the capture of the scan ahead of it is known, so a
// request may launch twice, and the shadow then executes it twice as well.
class Stream {
 public:
    Stream(Tb& tb, TestCtx& ctx, JtagDriver& jtag, TapAccess& access, Shadow& shadow)
        : tb_(tb), ctx_(ctx), jtag_(jtag), access_(access), shadow_(shadow) {}

    int last_handle() const { return last_handle_; }

    // p_valid is the chance that a scan carries a request
    Tally run(const std::vector<Request>& list, double p_valid, std::mt19937_64& random, const char* label) {
        Tally tally;
        list_ = &list;
        next_ = 0;
        label_ = label;
        std::bernoulli_distribution coin(p_valid);
        const int max_scans = 40 * int(list.size()) + 64;

        access_.select(tap::IR_ACCESS);
        while (true) {
            const bool settled = next_ == list.size() && crossing_.quiet();
            if (settled && queued_.empty()) break;
            if (tally.scans >= max_scans) {
                ctx_.fail("%s: %zu of %zu requests launched after %d scans", label_, next_, list.size(),
                          tally.scans);
                break;
            }

            while (!settled && queued_.size() < 2) {
                Queued q;
                q.index = next_ < list.size() && coin(random) ? int(next_) : -1;
                const uint64_t bits = q.index >= 0 ? shadow_.request_bits(list[size_t(q.index)]) : 0;
                q.handle = access_.queue(tap::IR_ACCESS, bits);
                queued_.push_back(q);
            }
            retire_front(tally);
        }

        while (!queued_.empty()) retire_front(tally);
        return tally;
    }

 private:
    struct Queued {
        int handle = -1;
        int index = -1;
    };

    void retire_front(Tally& tally) {
        const Queued q = queued_.front();
        queued_.pop_front();
        while (!jtag_.scan(q.handle).complete) tb_.tick();
        last_handle_ = q.handle;

        const TapResponse r = access_.response(q.handle);
        const int scan = tally.scans++;
        int allowed_a = 0, allowed_b = 0;
        const bool state_ok = crossing_.capture(r.state, allowed_a, allowed_b);
        ctx_.check(state_ok, "%s: scan %d captured %s, allowed %s or %s (response 0x%013llx)", label_, scan,
                   tap::state_name(r.state), tap::state_name(allowed_a), tap::state_name(allowed_b),
                   (unsigned long long)r.raw);
        ctx_.check(r.high_zero(), "%s: scan %d response bits 49:36 set (0x%013llx)", label_, scan,
                   (unsigned long long)r.raw);

        switch (r.state) {
            case tap::ST_IDLE: ++tally.idle; break;
            case tap::ST_BUSY: ++tally.busy; break;
            case tap::ST_OVERRUN: ++tally.overrun; break;
            case tap::ST_DONE: ++tally.done; break;
            default: break;
        }

        if (state_ok && r.state == tap::ST_DONE) {
            const std::string what = shadow_.describe(in_flight_);
            ctx_.check(r.error == expect_.error, "%s: scan %d, %s: ERROR %d, expected %d", label_, scan,
                       what.c_str(), r.error, expect_.error);
            ctx_.check(r.rdata == expect_.rdata, "%s: scan %d, %s: RDATA 0x%08x, expected 0x%08x", label_, scan,
                       what.c_str(), r.rdata, expect_.rdata);
        }

        if (crossing_.update(q.index >= 0)) {
            in_flight_ = (*list_)[size_t(q.index)];
            expect_ = shadow_.execute(in_flight_);
            ++tally.launched;
            if (r.state == tap::ST_DONE) ++tally.launched_on_done;
            if (size_t(q.index) < next_)
                ++tally.repeated;
            else
                next_ = size_t(q.index) + 1;
        } else if (q.index >= 0) {
            ++tally.ignored;
        }
    }

    Tb& tb_;
    TestCtx& ctx_;
    JtagDriver& jtag_;
    TapAccess& access_;
    Shadow& shadow_;
    Crossing crossing_;
    std::deque<Queued> queued_;
    const std::vector<Request>* list_ = nullptr;
    size_t next_ = 0;
    const char* label_ = "";
    int last_handle_ = -1;
    Request in_flight_{};
    Expected expect_;
};

// ============================================================================
// Helpers
// ============================================================================
std::shared_ptr<JtagDriver> attach_fast(Tb& tb, uint64_t period_ps) {
    auto jtag = std::make_shared<JtagDriver>(tb, period_ps, 311);
    tb.add_agent(jtag);
    return jtag;
}

void check_apb_shadow(Tb& tb, TestCtx& ctx, const Shadow& shadow, const char* label) {
    for (size_t t = 0; t < shadow.targets().size(); ++t) {
        const Target& target = shadow.targets()[t];
        const uint32_t seen = apb_read_ok(tb, ctx, target.addr, target.name);
        ctx.check(seen == shadow.value(int(t)), "%s: %s reads 0x%08x over APB, expected 0x%08x", label, target.name,
                  seen, shadow.value(int(t)));
    }
}

// Capture-DR to Update-DR is 51.5 TCK cycles, so with TCK faster than clk
// the driver must cover it in fewer clk cycles than TCK cycles.
void check_scan_span(TestCtx& ctx, const char* label, const JtagDriver& jtag, int handle, uint64_t period) {
    const JtagDriver::Scan& scan = jtag.scan(handle);
    const int64_t span = scan.update_cycle - scan.capture_cycle;
    const int64_t limit = int64_t((52 * period) / tap::CLK_PERIOD_PS) + 2;
    ctx.check(scan.capture_cycle >= 0 && span >= 0 && span <= limit,
              "%s: Capture-DR to Update-DR spans %lld clk cycles, expected at most %lld", label, (long long)span,
              (long long)limit);
}

}  // namespace

// ============================================================================
// Polled write and read back
// ============================================================================
// Each access is launched, then polled with VALID clear and no added
// Run-Test/Idle cycles until it is done.
SMB_TEST(tap_fast_tck_write_read, CFG_BOTH) {
    auto jtag = attach_fast(tb, FAST_PERIODS[0]);
    TapAccess access(*jtag);
    jtag->reset_trst();
    Shadow shadow;
    std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 7);

    for (uint64_t period : FAST_PERIODS) {
        char label[48];
        std::snprintf(label, sizeof label, "TCK %llu ps", (unsigned long long)period);
        jtag->set_period(period);
        const std::vector<Request> list = request_list(shadow, random, 8);
        int busy = 0;
        for (const Request& request : list) {
            const std::string what = std::string(label) + ", " + shadow.describe(request);
            const Expected expected = shadow.execute(request);

            const TapResponse launch = request.write
                                           ? access.launch_write(shadow.targets()[size_t(request.target)].addr,
                                                                 request.data)
                                           : access.launch_read(shadow.targets()[size_t(request.target)].addr);
            ctx.check(launch.state == tap::ST_IDLE, "%s: launch captured %s, expected idle", what.c_str(),
                      tap::state_name(launch.state));

            TapResponse r;
            int polls = 0;
            for (; polls < 64; ++polls) {
                r = access.poll();
                if (r.state != tap::ST_BUSY) break;
                ++busy;
            }
            ctx.check(r.state == tap::ST_DONE, "%s: poll %d captured %s, expected busy or done", what.c_str(), polls,
                      tap::state_name(r.state));
            ctx.check(r.high_zero(), "%s: response bits 49:36 set (0x%013llx)", what.c_str(),
                      (unsigned long long)r.raw);
            ctx.check(r.error == expected.error, "%s: ERROR %d, expected %d", what.c_str(), r.error, expected.error);
            ctx.check(r.rdata == expected.rdata, "%s: RDATA 0x%08x, expected 0x%08x", what.c_str(), r.rdata,
                      expected.rdata);

            const TapResponse after = access.poll();
            ctx.check(after.state == tap::ST_IDLE, "%s: poll after done captured %s, expected idle", what.c_str(),
                      tap::state_name(after.state));
        }

        check_scan_span(ctx, label, *jtag, access.last_scan(), period);
        check_apb_shadow(tb, ctx, shadow, label);
        ctx.note("%s: %zu accesses, %d busy polls", label, list.size(), busy);
    }
    ctx.check(jtag->tdo_en_errors() == 0, "%d tdo_en errors, first at %s", jtag->tdo_en_errors(),
              jtag->first_tdo_en_error().c_str());
}

// ============================================================================
// Unpaced stream
// ============================================================================
// Half the scans carry the next request whatever the crossing holds, so
// requests arrive while the previous one is in flight (overrun) and in the
// scan that returns the previous response, while its handshake is still
// returning to zero.
SMB_TEST(tap_fast_tck_stream, CFG_BOTH) {
    auto jtag = attach_fast(tb, FAST_PERIODS[0]);
    TapAccess access(*jtag);
    jtag->reset_trst();
    Shadow shadow;
    Stream stream(tb, ctx, *jtag, access, shadow);
    std::mt19937_64 random(ctx.seed * 0xD1B54A32D192ED03ull + 3);

    for (uint64_t period : FAST_PERIODS) {
        char label[48];
        std::snprintf(label, sizeof label, "TCK %llu ps", (unsigned long long)period);
        jtag->set_period(period);
        const std::vector<Request> list = request_list(shadow, random, 16);
        const Tally tally = stream.run(list, 0.5, random, label);

        check_scan_span(ctx, label, *jtag, stream.last_handle(), period);
        check_apb_shadow(tb, ctx, shadow, label);
        ctx.check(tally.overrun > 0 && tally.launched_on_done > 0,
                  "%s: %d overruns and %d launches on a done capture, the stream needs both", label, tally.overrun,
                  tally.launched_on_done);
        ctx.note("%s: %zu requests, %d scans: %d idle, %d busy, %d done, %d overrun; %d launched (%d on done, %d "
                 "repeated), %d ignored",
                 label, list.size(), tally.scans, tally.idle, tally.busy, tally.done, tally.overrun, tally.launched,
                 tally.launched_on_done, tally.repeated, tally.ignored);
    }
    ctx.check(jtag->tdo_en_errors() == 0, "%d tdo_en errors, first at %s", jtag->tdo_en_errors(),
              jtag->first_tdo_en_error().c_str());
}
