// ============================================================================
// tests_tap.cpp : TAP, command crossing and OpenOCD access
// ============================================================================
#include <fcntl.h>
#include <poll.h>
#include <signal.h>
#include <spawn.h>
#include <sys/wait.h>
#include <unistd.h>

#include <chrono>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "Vsmb_top.h"
#include "apb_checked.h"
#include "jtag_driver.h"
#include "log_util.h"
#include "march_util.h"
#include "remote_bitbang.h"
#include "runner.h"
#include "tb.h"

extern char** environ;

namespace {

// ============================================================================
// Helpers
// ============================================================================
constexpr uint64_t TCK_100MHZ = 10000;
constexpr uint32_t BUDGET_RESET = 0x0000FFFFu;

std::shared_ptr<JtagDriver> attach(Tb& tb, uint64_t period_ps, uint64_t phase_ps = 413) {
    auto jtag = std::make_shared<JtagDriver>(tb, period_ps, phase_ps);
    tb.add_agent(jtag);
    return jtag;
}

void check_tdo_en(TestCtx& ctx, const JtagDriver& jtag) {
    ctx.check(jtag.tdo_en_errors() == 0, "%d tdo_en errors, first at %s", jtag.tdo_en_errors(),
              jtag.first_tdo_en_error().c_str());
}

unsigned long long raw(const TapResponse& r) { return (unsigned long long)r.raw; }

bool expect_state(TestCtx& ctx, const TapResponse& r, int state, const char* what) {
    bool ok = ctx.check(r.state == state, "%s: state %s, expected %s (response 0x%013llx)", what,
                        tap::state_name(r.state), tap::state_name(state), raw(r));
    ok &= ctx.check(r.high_zero(), "%s: response bits 49:36 set (0x%013llx)", what, raw(r));
    if (ok && state != tap::ST_DONE)
        ok &= ctx.check(r.rdata == 0 && !r.error, "%s: %s response carries data (0x%013llx)", what,
                        tap::state_name(state), raw(r));
    return ok;
}

// full write through MBIST_ACCESS that must be accepted
bool tap_write_ok(TestCtx& ctx, TapAccess& access, uint16_t addr, uint32_t data, const char* what) {
    const TapResponse r = access.write(addr, data);
    bool ok = expect_state(ctx, r, tap::ST_DONE, what);
    ok &= ctx.check(!r.error, "%s: TAP write of 0x%08x to 0x%04x refused", what, data, addr);
    ok &= ctx.check(r.rdata == 0, "%s: TAP write returned RDATA 0x%08x", what, r.rdata);
    return ok;
}

uint32_t tap_read_ok(TestCtx& ctx, TapAccess& access, uint16_t addr, const char* what) {
    const TapResponse r = access.read(addr);
    expect_state(ctx, r, tap::ST_DONE, what);
    ctx.check(!r.error, "%s: TAP read of 0x%04x refused", what, addr);
    return r.rdata;
}

void tick_until(Tb& tb, uint64_t cycle) {
    while (tb.cycle() < cycle) tb.tick();
}

void tick_until_complete(Tb& tb, const JtagDriver& jtag, int handle) {
    while (!jtag.scan(handle).complete) tb.tick();
}

// counts rising edges of mbist_busy and mbist_done
class RunCounter : public PinAgent {
 public:
    void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }
    void sample(const Vsmb_top& top, uint64_t cycle) override {
        (void)cycle;
        if (top.mbist_busy && !busy_) ++busy_rises;
        if (top.mbist_done && !done_) ++done_rises;
        busy_ = top.mbist_busy;
        done_ = top.mbist_done;
    }
    int busy_rises = 0;
    int done_rises = 0;

 private:
    bool busy_ = false;
    bool done_ = false;
};

void inject_stuck_at(Tb& tb, int inst, uint32_t addr, int bit) {
    tb.mem(inst).add_fault(stuck_at_fault(tb.mem(inst), addr, false, bit, 1));
}

// main-array fail of one member as the model predicts it
bool model_fails(Tb& tb, const MarchGroup& plan, int inst) {
    MacroModel copy = tb.mem(inst);
    return run_lane(march_lane_cfg(plan, tb.shape_of(inst)), &copy).inst_fail();
}

// ============================================================================
// IDCODE, BYPASS and instruction capture
// ============================================================================
SMB_TEST(tap_idcode_after_reset, CFG_BOTH) {
    auto jtag = attach(tb, TCK_100MHZ);

    // after trst_n
    jtag->reset_trst();
    uint64_t id = jtag->dr_scan(0, tap::IDCODE_BITS);
    ctx.check(id == tap::IDCODE_VALUE, "IDCODE after trst_n 0x%08llx, expected 0x%08x", (unsigned long long)id,
              tap::IDCODE_VALUE);

    // the register is 32 bits long: TDI comes out after 32 shifts
    const uint64_t pattern = 0x9E3779B9ull;
    uint64_t both = jtag->dr_scan(pattern << 32, 64);
    ctx.check((both & 0xFFFFFFFFull) == tap::IDCODE_VALUE, "IDCODE in a 64-bit scan 0x%08llx",
              (unsigned long long)(both & 0xFFFFFFFFull));
    ctx.check((both >> 32) == 0, "a 64-bit IDCODE scan returned TDI 0x%08llx after 32 shifts, expected zeros",
              (unsigned long long)(both >> 32));

    // after a TMS reset
    uint32_t capture = jtag->ir_scan(tap::IR_BYPASS);
    ctx.check(capture == tap::IR_CAPTURE, "Capture-IR 0x%02x, expected 0x%02x", capture, tap::IR_CAPTURE);
    ctx.check(jtag->dr_scan(0, tap::IDCODE_BITS) == 0, "BYPASS selected, yet a 32-bit scan of zeros returned data");
    jtag->reset_tms();
    id = jtag->dr_scan(0, tap::IDCODE_BITS);
    ctx.check(id == tap::IDCODE_VALUE, "IDCODE after a TMS reset 0x%08llx", (unsigned long long)id);

    // trst_n again, from another instruction
    jtag->ir_scan(tap::IR_ACCESS);
    jtag->reset_trst(5000);
    id = jtag->dr_scan(0, tap::IDCODE_BITS);
    ctx.check(id == tap::IDCODE_VALUE, "IDCODE after a short trst_n 0x%08llx", (unsigned long long)id);

    ctx.check(jtag->ir_scan(tap::IR_IDCODE) == tap::IR_CAPTURE, "Capture-IR differs on the second IR scan");
    check_tdo_en(ctx, *jtag);
}

SMB_TEST(tap_bypass, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    jtag->reset_trst();

    // bit 23 set, so a register that failed to capture zero would show a one
    const uint64_t pattern = 0xB38F5Dull;
    const int bits = 24;
    const uint64_t mask = (1ull << bits) - 1;
    const uint32_t codes[] = {tap::IR_BYPASS, 0x00, 0x02, 0x03, 0x07, 0x0A, 0x0B, 0x10, 0x15, 0x1E};
    for (uint32_t code : codes) {
        uint32_t capture = jtag->ir_scan(code);
        ctx.check(capture == tap::IR_CAPTURE, "IR 0x%02x: Capture-IR 0x%02x", code, capture);
        for (int pass = 0; pass < 2; ++pass) {
            uint64_t out = jtag->dr_scan(pattern, bits);
            ctx.check(out == ((pattern << 1) & mask), "IR 0x%02x scan %d: out 0x%06llx, expected 0x%06llx", code,
                      pass, (unsigned long long)out, (unsigned long long)((pattern << 1) & mask));
        }
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// Registers through MBIST_ACCESS
// ============================================================================
struct Sample {
    uint16_t addr;
    std::string name;
};

std::vector<Sample> register_sample() {
    std::vector<Sample> list = {
        {SMB_ID, "ID"},
        {SMB_CMD, "CMD"},
        {SMB_HOLD, "HOLD"},
        {SMB_STATUS, "STATUS"},
        {SMB_BUDGET, "BUDGET"},
        {SMB_ACTIVE_WEIGHT, "ACTIVE_WEIGHT"},
        {SMB_GROUP_ENABLE, "GROUP_ENABLE"},
        {SMB_GROUP_DONE, "GROUP_DONE"},
        {SMB_GROUP_FAIL, "GROUP_FAIL"},
        {SMB_GROUP_ERROR, "GROUP_ERROR"},
        {SMB_GROUP_ABORTED, "GROUP_ABORTED"},
        {SMB_GROUP_STARTED, "GROUP_STARTED"},
        {SMB_INST_FAIL_LO, "INST_FAIL_LO"},
        {SMB_INST_FAIL_HI, "INST_FAIL_HI"},
        {SMB_SPARE_FAIL_LO, "SPARE_FAIL_LO"},
        {SMB_SPARE_FAIL_HI, "SPARE_FAIL_HI"},
        {uint16_t(SMB_GROUP_CFG(0)), "GROUP_CFG[0]"},
        {uint16_t(SMB_GROUP_CFG(15)), "GROUP_CFG[15]"},
        {uint16_t(SMB_INST_CFG(0)), "INST_CFG[0]"},
        {uint16_t(SMB_INST_CFG(NUM_INST - 1)), "INST_CFG[last]"},
        {uint16_t(SMB_INST_CFG(NUM_INST)), "INST_CFG[past the last]"},
        {uint16_t(SMB_TOPO(0)), "TOPO[A]"},
        {uint16_t(SMB_TOPO(3)), "TOPO[D]"},
        {uint16_t(SMB_UCODE(0, 0)), "UCODE[0][0]"},
        {uint16_t(SMB_UCODE(3, 63)), "UCODE[3][63]"},
        {0x800, "LOG_MODE"},
        {0x80C, "LOG_STATUS"},
        {0x820, "ENTRY0"},
        {0xA14, "RA_SEL"},
        {0xA34, "FUSE_STATUS"},
        {0xA38, "FUSE_PULSE"},
        {0xC00, "EXP_SIG_LO[0]"},
        {0xC08, "SIG_LO[0]"},
        {0x07C, "between GROUP_CFG and INST_CFG"},
        {0x410, "past TOPO"},
        {0x1400, "past UCODE"},
        {0xFFFC, "top of the map"},
    };
    for (int c = 0; c < NUM_CTRL; ++c) {
        const std::string block = "CTRL[" + std::to_string(c) + "].";
        list.push_back({uint16_t(SMB_BG_COUNT(c)), block + "BG_COUNT"});
        list.push_back({uint16_t(SMB_LFSR_SEED(c)), block + "LFSR_SEED"});
        list.push_back({uint16_t(SMB_BG_LIST(c)), block + "BG_LIST"});
        list.push_back({uint16_t(SMB_CTRL_STATUS(c)), block + "STATUS"});
    }
    return list;
}

SMB_TEST(tap_register_views, CFG_BOTH) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    // reads: data and refusal as APB sees them
    for (const Sample& s : register_sample()) {
        bool apb_err = false;
        const uint32_t apb = tb.apb_read(s.addr, &apb_err);
        const TapResponse r = access.read(s.addr);
        expect_state(ctx, r, tap::ST_DONE, s.name.c_str());
        ctx.check(r.error == apb_err, "%s (0x%04x): TAP ERROR %d, APB PSLVERR %d", s.name.c_str(), s.addr, r.error,
                  apb_err);
        ctx.check(r.rdata == apb, "%s (0x%04x): TAP reads 0x%08x, APB 0x%08x", s.name.c_str(), s.addr, r.rdata, apb);
    }

    // writes through the TAP, read back over APB and TAP
    struct Write {
        uint16_t addr;
        uint32_t value;
        const char* name;
    };
    const Write writes[] = {
        {SMB_BUDGET, 0x00001234u, "BUDGET"},
        {SMB_HOLD, 0x00000005u, "HOLD"},
        {SMB_HOLD, 0x00000000u, "HOLD"},
        {SMB_GROUP_ENABLE, 0x0000A5C3u, "GROUP_ENABLE"},
        {uint16_t(SMB_GROUP_CFG(3)), SMB_GCFG(2, SMB_PROG_ROM_READ), "GROUP_CFG[3]"},
        {uint16_t(SMB_INST_CFG(1)), SMB_ICFG(9, 0xC4), "INST_CFG[1]"},
        {uint16_t(SMB_BG_COUNT(2)), 3u, "CTRL[2].BG_COUNT"},
        {uint16_t(SMB_LFSR_SEED(1)), 0xDEADBEEFu, "CTRL[1].LFSR_SEED"},
        {uint16_t(SMB_BG_LIST(3)), SMB_BG_ENTRY(0, SMB_BG_LFSR) | SMB_BG_ENTRY(1, SMB_BG_CHECKER), "CTRL[3].BG_LIST"},
        {uint16_t(SMB_TOPO(2)), SMB_TOPO_FIELDS(3, 2, 0, 1, 0, 0), "TOPO[C]"},
        {uint16_t(SMB_UCODE(1, 5)), 0x8C3A5F01u, "UCODE[1][5]"},
    };
    for (const Write& w : writes) {
        tap_write_ok(ctx, access, w.addr, w.value, w.name);
        const uint32_t apb = apb_read_ok(tb, ctx, w.addr, w.name);
        ctx.check(apb == w.value, "%s: APB reads 0x%08x after a TAP write of 0x%08x", w.name, apb, w.value);
        const uint32_t back = tap_read_ok(ctx, access, w.addr, w.name);
        ctx.check(back == w.value, "%s: TAP reads 0x%08x after a TAP write of 0x%08x", w.name, back, w.value);
    }

    // APB write, TAP read
    apb_write_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(2)), 0x0BADF00Du, "CTRL[2].LFSR_SEED");
    ctx.check(tap_read_ok(ctx, access, uint16_t(SMB_LFSR_SEED(2)), "CTRL[2].LFSR_SEED") == 0x0BADF00Du,
              "TAP read differs from the APB write of CTRL[2].LFSR_SEED");

    // refused TAP writes leave the register as it was
    struct Refused {
        uint16_t addr;
        uint32_t value;
        const char* why;
    };
    const Refused refused[] = {
        {SMB_ID, 0u, "read-only ID"},
        {uint16_t(SMB_BG_COUNT(1)), 9u, "BG_COUNT 9"},
        {uint16_t(SMB_TOPO(0)), SMB_TOPO_FIELDS(10, 2, 0, 1, 1, 0), "TOPO[A] COL_BITS 2"},
        {0x1400, 1u, "unmapped"},
    };
    for (const Refused& w : refused) {
        bool err = false;
        const uint32_t before = tb.apb_read(w.addr, &err);
        const TapResponse r = access.write(w.addr, w.value);
        expect_state(ctx, r, tap::ST_DONE, w.why);
        ctx.check(r.error, "TAP write (%s) not refused", w.why);
        ctx.check(r.rdata == 0, "refused TAP write (%s) returned RDATA 0x%08x", w.why, r.rdata);
        const uint32_t after = tb.apb_read(w.addr, &err);
        ctx.check(after == before, "refused TAP write (%s) changed 0x%04x from 0x%08x to 0x%08x", w.why, w.addr,
                  before, after);
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// March C+ through the TAP
// ============================================================================
SMB_TEST(tap_march_status, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const int inst = tb.first_of(Shape::A);
    const MarchGroup plan = march_group(0, 0, {inst}, 5);
    inject_stuck_at(tb, inst, 5, 3);
    const bool expect_fail = model_fails(tb, plan, inst);

    tap_write_ok(ctx, access, uint16_t(SMB_TOPO(SMB_SHAPE_A)), reg::topo_value(plan.topo[0]), "TOPO[A]");
    tap_write_ok(ctx, access, uint16_t(SMB_INST_CFG(inst)), SMB_ICFG(0, 1), "INST_CFG");
    tap_write_ok(ctx, access, uint16_t(SMB_GROUP_CFG(0)), SMB_GCFG(0, SMB_PROG_MARCH_CP), "GROUP_CFG[0]");
    tap_write_ok(ctx, access, SMB_GROUP_ENABLE, 1u, "GROUP_ENABLE");
    tap_write_ok(ctx, access, SMB_CMD, SMB_CMD_INVOKE, "CMD.INVOKE");

    uint32_t status = 0;
    bool busy_seen = false;
    for (int poll = 0; poll < 200; ++poll) {
        const TapResponse r = access.status();
        if (!expect_state(ctx, r, tap::ST_DONE, "MBIST_STATUS")) break;
        status = r.rdata;
        busy_seen |= (status & SMB_ST_BUSY) != 0;
        if (status & SMB_ST_DONE) break;
    }
    ctx.check(busy_seen, "MBIST_STATUS never showed BUSY");
    ctx.check((status & SMB_ST_DONE) != 0, "MBIST_STATUS never showed DONE (last 0x%08x)", status);
    ctx.check((status & SMB_ST_BUSY) == 0, "STATUS 0x%08x: BUSY with DONE", status);
    ctx.check(((status & SMB_ST_FAIL) != 0) == expect_fail, "STATUS 0x%08x, FAIL expected %d", status, expect_fail);

    const uint32_t inst_fail = tap_read_ok(ctx, access, SMB_INST_FAIL_LO, "INST_FAIL_LO");
    ctx.check(inst_fail == (expect_fail ? 1u << inst : 0u), "INST_FAIL_LO 0x%08x through the TAP", inst_fail);
    const uint32_t apb_status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check(apb_status == status, "STATUS 0x%08x over APB, 0x%08x through MBIST_STATUS", apb_status, status);
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// Back-to-back accesses
// ============================================================================
struct Access {
    bool write;
    uint16_t addr;
    uint32_t data;
};

std::vector<Access> access_chain() {
    std::vector<Access> chain;
    uint32_t value = 0x13579BDFu;
    for (int k = 0; k < 12; ++k) {
        const uint16_t addr = uint16_t(SMB_LFSR_SEED(k % NUM_CTRL));
        value = value * 1664525u + 1013904223u;
        if (k < NUM_CTRL || k % 3 == 0)
            chain.push_back({true, addr, value});
        else
            chain.push_back({false, addr, 0});
    }
    return chain;
}

// Every scan launches the next access and captures the response of the one
// before it. Expected read data come from the writes of the chain.
SMB_TEST(tap_back_to_back_rti8, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const std::vector<Access> chain = access_chain();
    std::vector<uint32_t> shadow(NUM_CTRL, 1u);
    std::vector<uint32_t> expected;
    for (size_t k = 0; k <= chain.size(); ++k) {
        TapResponse r;
        if (k < chain.size()) {
            const Access& a = chain[k];
            r = a.write ? access.launch_write(a.addr, a.data) : access.launch_read(a.addr);
            const int ctrl = (a.addr - SMB_CTRL_BASE(0)) / 0x40;
            if (a.write) shadow[size_t(ctrl)] = a.data;
            expected.push_back(a.write ? 0u : shadow[size_t(ctrl)]);
        } else {
            r = access.poll();
        }
        const std::string what = "capture after access " + std::to_string(k);
        if (k == 0) {
            expect_state(ctx, r, tap::ST_IDLE, what.c_str());
        } else {
            expect_state(ctx, r, tap::ST_DONE, what.c_str());
            ctx.check(!r.error && r.rdata == expected[k - 1], "%s: RDATA 0x%08x, expected 0x%08x", what.c_str(),
                      r.rdata, expected[k - 1]);
        }
        jtag->idle(tap::RTI_FOR_READY);
    }
    for (int c = 0; c < NUM_CTRL; ++c)
        ctx.check(apb_read_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(c))) == shadow[size_t(c)], "LFSR_SEED[%d] over APB", c);
    check_tdo_en(ctx, *jtag);
}

SMB_TEST(tap_back_to_back_no_rti, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const std::vector<Access> chain = access_chain();
    std::vector<uint32_t> shadow(NUM_CTRL, 1u);
    for (size_t k = 0; k < chain.size(); ++k) {
        const Access& a = chain[k];
        const int ctrl = (a.addr - SMB_CTRL_BASE(0)) / 0x40;
        if (a.write) shadow[size_t(ctrl)] = a.data;
        const uint32_t expected = a.write ? 0u : shadow[size_t(ctrl)];
        const std::string what = "access " + std::to_string(k);

        const TapResponse launch = a.write ? access.launch_write(a.addr, a.data) : access.launch_read(a.addr);
        expect_state(ctx, launch, tap::ST_IDLE, (what + " launch").c_str());
        const TapResponse first = access.poll();
        expect_state(ctx, first, tap::ST_BUSY, (what + " first poll").c_str());
        const TapResponse r = access.collect(0, 40);
        expect_state(ctx, r, tap::ST_DONE, (what + " collected").c_str());
        ctx.check(!r.error && r.rdata == expected, "%s: RDATA 0x%08x, expected 0x%08x", what.c_str(), r.rdata,
                  expected);
    }
    check_tdo_en(ctx, *jtag);
}

// A second VALID request while the first is in flight is ignored and
// reported once as overrun. The first one is then collected as done.
SMB_TEST(tap_overrun, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const uint16_t seed = uint16_t(SMB_LFSR_SEED(0));
    for (int round = 0; round < 3; ++round) {
        const uint32_t first = 0x51000000u + uint32_t(round);
        const uint32_t second = 0x62000000u + uint32_t(round);
        const std::string what = "round " + std::to_string(round);

        expect_state(ctx, access.launch_write(seed, first), tap::ST_IDLE, (what + " launch").c_str());
        expect_state(ctx, access.launch_write(seed, second), tap::ST_BUSY, (what + " second launch").c_str());
        jtag->idle(tap::RTI_FOR_READY);
        expect_state(ctx, access.poll(), tap::ST_OVERRUN, (what + " after the overrun").c_str());
        const TapResponse r = access.collect(tap::RTI_FOR_READY);
        expect_state(ctx, r, tap::ST_DONE, (what + " first write").c_str());
        ctx.check(!r.error, "%s: first write refused", what.c_str());
        expect_state(ctx, access.poll(), tap::ST_IDLE, (what + " after collection").c_str());

        const uint32_t seen = apb_read_ok(tb, ctx, seed, "LFSR_SEED[0]");
        ctx.check(seen == first, "%s: LFSR_SEED 0x%08x, the first write was 0x%08x and the ignored one 0x%08x",
                  what.c_str(), seen, first, second);
        ctx.check(tap_read_ok(ctx, access, seed, "LFSR_SEED[0]") == first, "%s: read after the overrun",
                  what.c_str());
    }
    check_tdo_en(ctx, *jtag);
}

// A capture that is not shifted, or shifted short of 50 bits, leaves response
// bits in the request fields. Update-DR after such a scan must launch nothing.
SMB_TEST(tap_update_without_shift, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const uint16_t seed = uint16_t(SMB_LFSR_SEED(1));
    expect_state(ctx, access.launch_write(seed, 0x0BADF00Du), tap::ST_IDLE, "launch");
    jtag->idle(4 * tap::RTI_FOR_READY);

    jtag->queue_dr_unshifted();
    jtag->flush();
    jtag->idle(4 * tap::RTI_FOR_READY);

    // the unshifted capture returned the write as done, so nothing is left
    expect_state(ctx, access.poll(), tap::ST_IDLE, "poll after the unshifted scan");
    ctx.check(apb_read_ok(tb, ctx, seed, "LFSR_SEED[1]") == 0x0BADF00Du, "the launched write did not land");

    // A read whose RDATA ends in binary 11, then a 4-bit scan: the fields
    // would hold a write built from RDATA if a short scan could launch.
    apb_write_ok(tb, ctx, seed, 0x0BADF00Fu, "LFSR_SEED[1]");
    expect_state(ctx, access.launch_read(seed), tap::ST_IDLE, "read launch");
    jtag->idle(4 * tap::RTI_FOR_READY);
    jtag->dr_scan(0xF, 4);
    jtag->idle(4 * tap::RTI_FOR_READY);
    expect_state(ctx, access.poll(), tap::ST_IDLE, "poll after the short scan");
    ctx.check(apb_read_ok(tb, ctx, seed, "LFSR_SEED[1]") == 0x0BADF00Fu, "a short scan changed LFSR_SEED[1]");
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// MBIST_STATUS coherence
// ============================================================================
// The only fail of the run is its last read, so FAIL rises a few cycles
// before DONE. A calibration run gives the cycle in which DONE rises after
// the invoke, and every later run places the Update-DR of one MBIST_STATUS
// request at an offset from it. No capture may show DONE without FAIL.
SMB_TEST(tap_status_coherent, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    const int inst = tb.first_of(Shape::A);
    MarchGroup plan = march_group(0, 0, {inst}, 1);
    plan.prog = reg::PROG_USER;
    plan.ucode = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0"), true),
                  encode_element(AddrOrder::ColumnFast, false, parse_ops("r0")), encode_end()};

    const LaneResult clean = run_lane(march_lane_cfg(plan, Shape::A), nullptr);
    const ModelOp& last = clean.ops.back();
    if (!ctx.check(!last.we && !last.spare, "the program does not end on a main-array read")) return;

    // the stored value of the cell depends on the scramble, so the stuck
    // value is the one the model sees fail
    LaneResult model;
    for (int value = 1; value >= 0; --value) {
        MacroModel copy = tb.mem(inst);
        copy.add_fault(stuck_at_fault(copy, last.addr, false, 0, value));
        model = run_lane(march_lane_cfg(plan, Shape::A), &copy);
        if (model.inst_fail()) {
            tb.mem(inst).add_fault(stuck_at_fault(tb.mem(inst), last.addr, false, 0, value));
            break;
        }
    }
    ctx.check(model.fails.size() == 1 && model.fails[0].offset == last.offset,
              "the model places %zu fails, expected the last read alone", model.fails.size());
    march_program(tb, ctx, plan);

    // calibration
    uint64_t invoke = tb.cycle();
    tb.apb_start(true, SMB_CMD, SMB_CMD_INVOKE);
    if (!ctx.check(tb.run_until_done(20000), "calibration run did not finish")) return;
    ctx.check(tb.fail(), "calibration run did not fail");
    const uint64_t latency = tb.done_rise_cycle() - invoke;

    const uint64_t periods[] = {TCK_100MHZ, 10300, 7300, 23000};
    int busy = 0, done = 0, fail_only = 0;
    for (uint64_t period : periods) {
        jtag->set_period(period);
        access.select(tap::IR_STATUS);
        for (int offset = -24; offset <= 0; offset += 2) {
            const uint64_t lead = jtag->dr_update_delay_ps(tap::ACCESS_BITS) / tap::CLK_PERIOD_PS + 40;
            invoke = tb.cycle() + lead;
            const uint64_t update = uint64_t(int64_t(invoke + latency) + offset);
            jtag->queue_until(update * tap::CLK_PERIOD_PS + 900 - jtag->dr_update_delay_ps(tap::ACCESS_BITS));
            const int handle = access.queue(tap::IR_STATUS, tap_request(true, false, 0, 0));
            tick_until(tb, invoke);
            tb.apb_start(true, SMB_CMD, SMB_CMD_INVOKE);
            while (tb.apb_busy() || !jtag->scan(handle).complete) tb.tick();

            const TapResponse r = access.collect();
            char what[64];
            std::snprintf(what, sizeof what, "TCK %llu ps, DONE %+d", (unsigned long long)period, offset);
            if (!expect_state(ctx, r, tap::ST_DONE, what)) continue;
            const uint32_t st = r.rdata;
            busy += (st & SMB_ST_BUSY) != 0;
            done += (st & SMB_ST_DONE) != 0;
            fail_only += (st & SMB_ST_FAIL) && !(st & SMB_ST_DONE);
            ctx.check(!(st & SMB_ST_DONE) || (st & SMB_ST_FAIL), "%s: STATUS 0x%08x shows DONE without FAIL", what,
                      st);
            ctx.check(!((st & SMB_ST_DONE) && (st & SMB_ST_BUSY)), "%s: STATUS 0x%08x shows DONE and BUSY", what, st);
            ctx.check(tb.run_until_done(20000), "%s: run did not finish", what);
        }
    }
    ctx.check(busy > 0 && done > 0, "%d captures with BUSY, %d with DONE", busy, done);
    ctx.note("latency %llu cycles, %d captures with BUSY, %d with DONE, %d with FAIL before DONE",
             (unsigned long long)latency, busy, done, fail_only);
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// TCK ratios
// ============================================================================
// 7,300 ps is faster than the 100 MHz of the specification. Every access is
// collected by polling, so only the handshake is under test there.
SMB_TEST(tap_tck_ratios, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);

    const uint64_t periods[] = {7300, TCK_100MHZ, 13100, 23000, 51700};
    uint32_t value = 0x2468ACE0u;
    for (uint64_t period : periods) {
        jtag->set_period(period);
        jtag->reset_trst();
        const uint64_t id = jtag->dr_scan(0, tap::IDCODE_BITS);
        ctx.check(id == tap::IDCODE_VALUE, "TCK %llu ps: IDCODE 0x%08llx", (unsigned long long)period,
                  (unsigned long long)id);

        value += 0x01010101u;
        const uint16_t addr = uint16_t(SMB_LFSR_SEED(3));
        tap_write_ok(ctx, access, addr, value, "LFSR_SEED[3]");
        ctx.check(tap_read_ok(ctx, access, addr, "LFSR_SEED[3]") == value, "TCK %llu ps: read back differs",
                  (unsigned long long)period);
        ctx.check(apb_read_ok(tb, ctx, addr) == value, "TCK %llu ps: APB read back differs",
                  (unsigned long long)period);

        const TapResponse s = access.status();
        expect_state(ctx, s, tap::ST_DONE, "MBIST_STATUS");
        ctx.check(s.rdata == apb_read_ok(tb, ctx, SMB_STATUS), "TCK %llu ps: MBIST_STATUS 0x%08x differs from APB",
                  (unsigned long long)period, s.rdata);
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// Launch with TCK stopped
// ============================================================================
// A host may stop TCK in Run-Test/Idle right after the Update-DR that
// launches a write. The write must still reach the register.
SMB_TEST(tap_launch_tck_stopped, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();

    for (int round = 0; round < 3; ++round) {
        const uint32_t value = 0x0F00u + uint32_t(round);
        expect_state(ctx, access.launch_write(SMB_BUDGET, value), tap::ST_IDLE, "launch");
        tb.tick(200);
        const uint32_t seen = apb_read_ok(tb, ctx, SMB_BUDGET);
        ctx.check(seen == value, "round %d: BUDGET 0x%08x 200 cycles after Update-DR with TCK stopped, written 0x%08x",
                  round, seen, value);
        const TapResponse r = access.collect();
        expect_state(ctx, r, tap::ST_DONE, "collection");
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// rst_n alone
// ============================================================================
// A write to BUDGET is launched, TCK runs `run` more Run-Test/Idle cycles and
// stops, and rst_n pulses d cycles after the Update-DR. When TCK runs again
// the access must end as refused, BUDGET must hold its reset value and the
// next access must work. LFSR_SEED[3] shows that the reset took place.
void rst_n_with_tck_stopped(Tb& tb, TestCtx& ctx, JtagDriver& jtag, TapAccess& access, int run, int width,
                            int delay, uint32_t value) {
    char what[80];
    std::snprintf(what, sizeof what, "%d RTI cycles, rst_n %d cycles at update + %d", run, width, delay);
    apb_write_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(3)), 0xA5A5A5A5u);

    const int handle = access.queue(tap::IR_ACCESS, tap_request(true, true, SMB_BUDGET, value));
    if (run > 0) jtag.queue_idle(run);
    while (jtag.scan(handle).update_cycle < 0) tb.tick();
    tick_until(tb, uint64_t(jtag.scan(handle).update_cycle) + uint64_t(delay));
    tb.set_rst_n(false);
    tb.tick(width);
    tb.set_rst_n(true);
    jtag.flush();
    tb.tick(80);

    const TapResponse r = access.collect();
    expect_state(ctx, r, tap::ST_REFUSED, what);
    ctx.check(apb_read_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(3))) == 1u, "%s: LFSR_SEED[3] not reset", what);
    const uint32_t budget = apb_read_ok(tb, ctx, SMB_BUDGET);
    ctx.check(budget == BUDGET_RESET, "%s: BUDGET 0x%08x after the reset, the refused write was 0x%08x", what, budget,
              value);

    tap_write_ok(ctx, access, SMB_BUDGET, value + 0x1000, what);
    ctx.check(apb_read_ok(tb, ctx, SMB_BUDGET) == value + 0x1000, "%s: the next TAP write did not land", what);
}

SMB_TEST(tap_rst_n_tck_stopped, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);

    // Without a further cycle the request may still wait at the TCK side. With
    // one, TCK stops before the acknowledge can have come back, and from
    // update + 20 the clk side has served the write.
    const int widths[] = {1, 5};
    const int delays[] = {0, 3, 12, 60};
    uint32_t value = 0x1100;
    for (int width : widths) {
        for (int delay : delays) rst_n_with_tck_stopped(tb, ctx, *jtag, access, 0, width, delay, ++value);
        for (int delay : {20, 60}) rst_n_with_tck_stopped(tb, ctx, *jtag, access, 1, width, delay, ++value);
    }
    check_tdo_en(ctx, *jtag);
}

// TCK runs slowly and freely in Run-Test/Idle while rst_n pulses for one clk
// cycle, far shorter than a TCK period. A write to BUDGET and a read of
// LFSR_SEED[3] are each cut this way.
SMB_TEST(tap_rst_n_slow_tck, CFG_REDUCED) {
    const uint64_t period = 97300;
    auto jtag = attach(tb, period);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);

    const int delays[] = {0, 5, 60, 150};
    uint32_t value = 0x2200;
    for (int delay : delays) {
        for (bool write : {true, false}) {
            ++value;
            char what[64];
            std::snprintf(what, sizeof what, "one-cycle rst_n at update + %d, %s", delay, write ? "write" : "read");
            apb_write_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(3)), 0xA5A5A5A5u);

            const uint64_t request = write ? tap_request(true, true, SMB_BUDGET, value)
                                           : tap_request(true, false, uint16_t(SMB_LFSR_SEED(3)), 0);
            const int handle = access.queue(tap::IR_ACCESS, request);
            while (jtag->scan(handle).update_cycle < 0) tb.tick();
            jtag->set_free_run(true);
            tick_until(tb, uint64_t(jtag->scan(handle).update_cycle) + uint64_t(delay));
            tb.set_rst_n(false);
            tb.tick();
            tb.set_rst_n(true);
            tb.tick(int(8 * period / tap::CLK_PERIOD_PS));
            jtag->set_free_run(false);

            const TapResponse r = access.collect();
            expect_state(ctx, r, tap::ST_REFUSED, what);
            ctx.check(apb_read_ok(tb, ctx, uint16_t(SMB_LFSR_SEED(3))) == 1u, "%s: LFSR_SEED[3] not reset", what);
            const uint32_t budget = apb_read_ok(tb, ctx, SMB_BUDGET);
            ctx.check(budget == BUDGET_RESET, "%s: BUDGET 0x%08x after the reset, the refused write was 0x%08x",
                      what, budget, value);

            tap_write_ok(ctx, access, SMB_BUDGET, value + 0x1000, what);
            ctx.check(apb_read_ok(tb, ctx, SMB_BUDGET) == value + 0x1000, "%s: the next TAP write did not land",
                      what);
        }
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// trst_n alone
// ============================================================================
// CMD.INVOKE of an enabled group with no member is done within a few cycles,
// so an invoke that ran twice shows as a second rise of mbist_busy. TCK runs
// on in Run-Test/Idle after the Update-DR of the invoke, and trst_n falls d
// cycles after it. The invoke may act at most once, and exactly once when the
// request had the 8 Run-Test/Idle cycles of a complete access (d of 50 or
// more). The TAP must then come back idle and serve the next access.
SMB_TEST(tap_trst_mid_access, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    auto runs = std::make_shared<RunCounter>();
    tb.add_agent(runs);
    TapAccess access(*jtag);
    jtag->reset_trst();

    apb_write_ok(tb, ctx, uint16_t(SMB_GROUP_CFG(0)), SMB_GCFG(0, SMB_PROG_MARCH_CP));
    apb_write_ok(tb, ctx, SMB_GROUP_ENABLE, 1u);

    const int delays[] = {1, 3, 6, 10, 15, 20, 30, 50, 80};
    for (int delay : delays) {
        char what[64];
        std::snprintf(what, sizeof what, "trst_n at update + %d", delay);
        const int before = runs->busy_rises;

        const int handle = access.queue(tap::IR_ACCESS, tap_request(true, true, SMB_CMD, SMB_CMD_INVOKE));
        while (jtag->scan(handle).update_cycle < 0) tb.tick();
        jtag->set_free_run(true);
        tick_until(tb, uint64_t(jtag->scan(handle).update_cycle) + uint64_t(delay));
        jtag->set_free_run(false);
        jtag->trst_now(20000);
        jtag->flush();
        tb.tick(400);

        access.select(tap::IR_ACCESS);
        expect_state(ctx, access.poll(), tap::ST_IDLE, what);
        jtag->idle(tap::RTI_FOR_READY);
        expect_state(ctx, access.poll(), tap::ST_IDLE, what);
        ctx.check(tap_read_ok(ctx, access, SMB_ID, what) == SMB_ID_VALUE, "%s: ID read after trst_n", what);
        tb.tick(400);

        const int invokes = runs->busy_rises - before;
        if (delay >= 50)
            ctx.check(invokes == 1, "%s: the invoke acted %d times", what, invokes);
        else
            ctx.check(invokes <= 1, "%s: the invoke acted %d times", what, invokes);
        ctx.note("%s: invoke acted %d times", what, invokes);
        ctx.check(!tb.busy(), "%s: run still busy", what);
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// Access in the first cycles after a reset
// ============================================================================
// rst_n is low while the write to BUDGET is shifted, and its Update-DR falls
// o cycles from the first cycle after the reset. From o = 0 on the write
// must be done and land. Before that the access may be refused, but only
// with no effect.
SMB_TEST(tap_access_at_reset_exit, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);

    const int offsets[] = {-6, -3, -1, 0, 1, 2, 4, 8, 16, 32};
    uint32_t value = 0x3300;
    for (int offset : offsets) {
        ++value;
        char what[64];
        std::snprintf(what, sizeof what, "update at reset exit %+d", offset);

        const uint64_t low_cycles = jtag->dr_update_delay_ps(tap::ACCESS_BITS) / tap::CLK_PERIOD_PS + 40;
        tb.set_rst_n(false);
        const uint64_t high_cycle = tb.cycle() + low_cycles;
        const uint64_t exit_cycle = high_cycle + 3;
        const uint64_t target = uint64_t(int64_t(exit_cycle) + offset);
        jtag->queue_until(target * tap::CLK_PERIOD_PS + 700 - jtag->dr_update_delay_ps(tap::ACCESS_BITS));
        const int handle = jtag->queue_dr(tap_request(true, true, SMB_BUDGET, value), tap::ACCESS_BITS);
        while (!jtag->scan(handle).complete) {
            if (tb.cycle() == high_cycle) tb.set_rst_n(true);
            tb.tick();
        }
        ctx.check(tb.reset_exit_cycle() == exit_cycle, "%s: reset exit in cycle %llu, planned %llu", what,
                  (unsigned long long)tb.reset_exit_cycle(), (unsigned long long)exit_cycle);
        ctx.check(jtag->scan(handle).update_cycle == int64_t(target), "%s: Update-DR in cycle %lld, planned %llu",
                  what, (long long)jtag->scan(handle).update_cycle, (unsigned long long)target);

        const TapResponse r = access.collect();
        const uint32_t budget = apb_read_ok(tb, ctx, SMB_BUDGET);
        if (offset >= 0) {
            expect_state(ctx, r, tap::ST_DONE, what);
            ctx.check(budget == value, "%s: BUDGET 0x%08x, the write was 0x%08x", what, budget, value);
        } else {
            const bool done = r.state == tap::ST_DONE && !r.error && budget == value;
            const bool refused = r.state == tap::ST_REFUSED && budget == BUDGET_RESET;
            ctx.check(done || refused, "%s: state %s with BUDGET 0x%08x", what, tap::state_name(r.state), budget);
        }
        ctx.note("%s: %s", what, tap::state_name(r.state));
    }

    // trst_n: the access right after release
    for (int k = 0; k < 3; ++k) {
        ++value;
        jtag->reset_trst(3000 + 4000 * uint64_t(k));
        tap_write_ok(ctx, access, SMB_BUDGET, value, "write right after trst_n");
        ctx.check(apb_read_ok(tb, ctx, SMB_BUDGET) == value, "write right after trst_n did not land");
    }
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// APB and TAP together
// ============================================================================
// The APB write starts k cycles after the Update-DR of a TAP write, so for
// some k both reach the command port in the same cycle. Both must complete
// and land. Every other round both write the same register, which must end
// with one of the two values.
SMB_TEST(tap_apb_same_cycles, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);

    int three_waits = 0;
    for (int k = -2; k <= 10; ++k) {
        const bool same = (k & 1) != 0;
        const uint16_t tap_addr = uint16_t(SMB_LFSR_SEED(1));
        const uint16_t apb_addr = uint16_t(same ? SMB_LFSR_SEED(1) : SMB_LFSR_SEED(2));
        const uint32_t tap_value = 0x7A000000u + uint32_t(k + 2);
        const uint32_t apb_value = 0x4B000000u + uint32_t(k + 2);
        char what[64];
        std::snprintf(what, sizeof what, "APB at update %+d", k);

        const int handle = access.queue(tap::IR_ACCESS, tap_request(true, true, tap_addr, tap_value));
        const uint64_t update = jtag->scan(handle).update_ps / tap::CLK_PERIOD_PS;
        tick_until(tb, uint64_t(int64_t(update) + k));
        tb.apb_start(true, apb_addr, apb_value);
        while (tb.apb_busy() || !jtag->scan(handle).complete) tb.tick();
        ctx.check(!tb.apb_last_err(), "%s: APB write refused", what);
        three_waits += tb.apb_last_waits() == 3;

        const TapResponse r = access.collect();
        expect_state(ctx, r, tap::ST_DONE, what);
        ctx.check(!r.error, "%s: TAP write refused", what);

        const uint32_t tap_seen = apb_read_ok(tb, ctx, tap_addr);
        if (same) {
            ctx.check(tap_seen == tap_value || tap_seen == apb_value, "%s: register 0x%08x is neither write", what,
                      tap_seen);
        } else {
            ctx.check(tap_seen == tap_value, "%s: TAP write did not land (0x%08x)", what, tap_seen);
            const uint32_t apb_seen = apb_read_ok(tb, ctx, apb_addr);
            ctx.check(apb_seen == apb_value, "%s: APB write did not land (0x%08x)", what, apb_seen);
        }
    }
    ctx.note("%d APB writes waited three cycles", three_waits);
    check_tdo_en(ctx, *jtag);
}

// A TAP microcode write and an APB write of byte 0 of the same microcode
// word, the APB transfer started `offset` cycles after the Update-DR. The
// word shows the grant order: the TAP's upper bytes under the APB byte when
// the TAP went first, the TAP word alone when the APB did. With tap_last, a
// TAP read of ID is the last access before the race.
enum class Grant { ApbFirst, TapFirst, Lost };

struct UcodeRace {
    int offset;
    Grant grant;
    int waits;
};

UcodeRace ucode_race(Tb& tb, TestCtx& ctx, JtagDriver& jtag, TapAccess& access, int word, int offset,
                     bool tap_last = false) {
    const uint16_t addr = uint16_t(SMB_UCODE(1, word));
    const uint32_t tap_value = 0xC3A50000u | uint32_t(word) << 8 | 0x3Cu;
    const uint32_t apb_value = 0x80u | uint32_t(word);
    const uint32_t merged = (tap_value & ~0xFFu) | apb_value;
    char what[64];
    std::snprintf(what, sizeof what, "APB at update %+d", offset);

    if (tap_last) ctx.check(tap_read_ok(ctx, access, SMB_ID, "ID") == reg::ID_VALUE, "%s: TAP read of ID", what);
    const int handle = access.queue(tap::IR_ACCESS, tap_request(true, true, addr, tap_value));
    const uint64_t update = jtag.scan(handle).update_ps / tap::CLK_PERIOD_PS;
    tick_until(tb, uint64_t(int64_t(update) + offset));
    tb.apb_start(true, addr, apb_value, 0x1);
    while (tb.apb_busy() || !jtag.scan(handle).complete) tb.tick();
    ctx.check(!tb.apb_last_err(), "%s: APB write refused", what);
    const int waits = tb.apb_last_waits();

    const TapResponse r = access.collect();
    expect_state(ctx, r, tap::ST_DONE, what);
    ctx.check(!r.error, "%s: TAP write refused", what);

    const uint32_t seen = apb_read_ok(tb, ctx, addr, "UCODE");
    const Grant grant = seen == merged ? Grant::TapFirst : seen == tap_value ? Grant::ApbFirst : Grant::Lost;
    ctx.check(grant != Grant::Lost, "%s: microcode word 0x%08x, expected 0x%08x (TAP first) or 0x%08x (APB first)", what,
              seen, merged, tap_value);
    return UcodeRace{offset, grant, waits};
}

// A TAP microcode write granted in the cycle the APB access is presented
// costs it four wait states, and one granted a cycle earlier three, because
// the command port takes nothing in the cycle after a microcode write. The
// sweep finds the offset at which both meet from that one-cycle step, and
// further rounds at that offset repeat the race.
SMB_TEST(apb_waits_behind_tap_ucode_write, CFG_REDUCED) {
    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);
    tb.set_apb_expect_waits(-1);

    // sweep across the TAP grant
    std::vector<UcodeRace> sweep;
    int word = 0;
    for (int offset = -4; offset <= 8; ++offset) sweep.push_back(ucode_race(tb, ctx, *jtag, access, word++, offset));
    size_t first_tap = sweep.size();
    for (size_t k = 0; k < sweep.size() && first_tap == sweep.size(); ++k)
        if (sweep[k].grant == Grant::TapFirst) first_tap = k;
    std::string text;
    for (const UcodeRace& r : sweep)
        text += std::to_string(r.offset) + (r.grant == Grant::TapFirst ? ":T" : r.grant == Grant::ApbFirst ? ":A" : ":?") +
                std::to_string(r.waits) + " ";
    ctx.note("offset:first source and APB wait states %s", text.c_str());
    if (!ctx.check(first_tap > 0 && first_tap < sweep.size(), "the sweep did not cross the TAP grant (%s)",
                   text.c_str()))
        return;

    // APB first with two wait states, then TAP first with 4, 3, 2, ... or,
    // when the APB won the cycle both met, with 3, 2, ...
    for (size_t k = 0; k < first_tap; ++k)
        ctx.check(sweep[k].grant == Grant::ApbFirst && sweep[k].waits == 2,
                  "APB at update %+d ahead of the TAP write: %d wait states, expected 2", sweep[k].offset,
                  sweep[k].waits);
    const bool met = sweep[first_tap].waits == 4;
    for (size_t k = first_tap; k < sweep.size(); ++k) {
        const int behind = int(k - first_tap) + (met ? 0 : 1);
        const int want = behind == 0 ? 4 : behind == 1 ? 3 : 2;
        ctx.check(sweep[k].grant == Grant::TapFirst && sweep[k].waits == want,
                  "APB at update %+d, TAP write granted %d cycles before it: %s first, %d wait states, expected TAP "
                  "first and %d",
                  sweep[k].offset, behind, sweep[k].grant == Grant::ApbFirst ? "APB" : "TAP", sweep[k].waits, want);
    }

    // Both meet in one cycle again, after an APB access and after a TAP
    // access. The grant alternates, so each source must win some of these.
    const int meet = sweep[first_tap].offset - (met ? 0 : 1);
    int tap_first = met ? 1 : 0;
    int apb_first = met ? 0 : 1;
    for (int round = 0; round < 4; ++round) {
        const UcodeRace r = ucode_race(tb, ctx, *jtag, access, word++, meet, (round & 1) != 0);
        if (r.grant == Grant::TapFirst) {
            ++tap_first;
            ctx.check(r.waits == 4, "round %d at update %+d, TAP first: %d wait states, expected 4", round, meet,
                      r.waits);
        } else if (r.grant == Grant::ApbFirst) {
            ++apb_first;
            ctx.check(r.waits == 2, "round %d at update %+d, APB first: %d wait states, expected 2", round, meet,
                      r.waits);
        }
    }
    ctx.check(tap_first > 0, "the TAP write never won the cycle in which both met (%d rounds at update %+d)",
              apb_first, meet);
    ctx.check(apb_first > 0, "the APB write never won the cycle in which both met (%d rounds at update %+d)",
              tap_first, meet);
    ctx.note("both met at update %+d: TAP first %d times, APB first %d times", meet, tap_first, apb_first);

    tb.set_apb_expect_waits(0);
    check_tdo_en(ctx, *jtag);
}

// A TAP LOG_CMD.POP and an APB read of LOG_ENTRY[0], the APB transfer
// started `offset` cycles after the Update-DR. The pop acts one edge after its
// write and the command port takes nothing in between, so the APB read sees
// the record the grant order gives it: the old head when it went first, the
// next record when the TAP did, also when it was presented in the TAP's
// grant cycle.
SMB_TEST(apb_log_read_behind_tap_pop, CFG_REDUCED) {
    const int b0 = tb.first_of(Shape::B);
    MarchGroup group = march_group(0, 2, {1, 3, b0}, 2);
    group.prog = SMB_PROG_USER;
    group.ucode = log_read_program(4);
    for (int inst : group.members) log_stick_io(tb, inst, group, 11 + 3 * inst);

    LogRun run;
    run.plan.groups = {group};
    run.plan.mode = LogMode::Count;
    log_program(tb, ctx, run.plan);
    log_invoke(tb, ctx, run);
    if (!ctx.check(tb.run_until_done(20000), "no mbist_done")) return;
    tb.tick(20);

    const LogExpect expect = log_expect(tb, ctx, run);
    const std::vector<LogRecord>& logged = expect.outcome.logged;
    if (!ctx.check(logged.size() == size_t(kLogDepth), "model logs %zu records", logged.size())) return;
    const uint32_t first = log_status(tb, ctx);
    if (!ctx.check(SMB_LST_COUNT(first) == kLogDepth, "LOG_STATUS 0x%08x before the pops", first)) return;

    auto jtag = attach(tb, TCK_100MHZ);
    TapAccess access(*jtag);
    jtag->reset_trst();
    access.select(tap::IR_ACCESS);
    tb.set_apb_expect_waits(-1);

    size_t head = 0;
    int tap_first = 0;
    int first_new_waits = -1;
    std::string text;
    for (int offset = -4; offset <= 8 && head + 1 < logged.size(); ++offset) {
        char what[64];
        std::snprintf(what, sizeof what, "APB at update %+d", offset);
        const uint32_t old_word = beats_to_words(record_beats(logged[head]))[0];
        const uint32_t new_word = beats_to_words(record_beats(logged[head + 1]))[0];

        const int handle = access.queue(tap::IR_ACCESS, tap_request(true, true, SMB_LOG_CMD, SMB_LOG_CMD_POP));
        const uint64_t update = jtag->scan(handle).update_ps / tap::CLK_PERIOD_PS;
        tick_until(tb, uint64_t(int64_t(update) + offset));
        tb.apb_start(false, uint16_t(SMB_LOG_ENTRY(0)), 0);
        while (tb.apb_busy() || !jtag->scan(handle).complete) tb.tick();
        ctx.check(!tb.apb_last_err(), "%s: APB read refused", what);
        const uint32_t seen = tb.apb_last_rdata();
        const int waits = tb.apb_last_waits();

        const TapResponse r = access.collect();
        expect_state(ctx, r, tap::ST_DONE, what);
        ctx.check(!r.error, "%s: TAP POP refused", what);
        ++head;

        const bool is_new = seen == new_word;
        text += std::to_string(offset) + (is_new ? ":new" : seen == old_word ? ":old" : ":other") +
                std::to_string(waits) + " ";
        ctx.check(is_new || seen == old_word, "%s: LOG_ENTRY[0] 0x%08x, expected 0x%08x before the pop or 0x%08x after",
                  what, seen, old_word, new_word);

        // The pop lands before every later APB start, and the first read that
        // sees it waited behind the TAP write and its idle cycle.
        if (is_new && first_new_waits < 0) first_new_waits = waits;
        ctx.check(is_new || first_new_waits < 0, "%s: old head after an earlier start saw the pop", what);
        if (waits > 2) {
            ++tap_first;
            ctx.check(is_new, "%s, TAP first with %d wait states: LOG_ENTRY[0] 0x%08x, expected 0x%08x", what,
                      waits, seen, new_word);
        }
    }
    ctx.note("offset:head seen and APB wait states %s", text.c_str());
    ctx.check(tap_first > 0, "the sweep never put the APB read behind the TAP POP (%s)", text.c_str());
    ctx.check(first_new_waits > 2, "the first read that saw the pop waited %d cycles, expected 3 or 4 (%s)",
              first_new_waits, text.c_str());

    tb.set_apb_expect_waits(0);
    const uint32_t last = log_status(tb, ctx);
    ctx.check(SMB_LST_COUNT(last) == uint32_t(kLogDepth) - uint32_t(head),
              "LOG_STATUS count %u after %zu pops, expected %zu", SMB_LST_COUNT(last), head, kLogDepth - head);
    const RecordBeats now = log_read_entry(tb, ctx);
    ctx.check(now == record_beats(logged[head]), "head after the pops %s, expected %s", beats_text(now).c_str(),
              beats_text(record_beats(logged[head])).c_str());
    check_tdo_en(ctx, *jtag);
}

// ============================================================================
// OpenOCD over remote_bitbang
// ============================================================================
std::string find_on_path(const std::string& program) {
    const char* path = std::getenv("PATH");
    std::string dirs = path ? path : "";
    size_t start = 0;
    while (start <= dirs.size()) {
        size_t end = dirs.find(':', start);
        if (end == std::string::npos) end = dirs.size();
        std::string dir = dirs.substr(start, end - start);
        if (dir.empty()) dir = ".";
        const std::string candidate = dir + "/" + program;
        if (::access(candidate.c_str(), X_OK) == 0) return candidate;
        start = end + 1;
    }
    return "";
}

// ccache hands the compiler relative source paths, so __FILE__ may not name
// the folder. The binary then looks for dv/tests/cases above its own path.
std::string cases_dir() {
    const std::string file = __FILE__;
    if (!file.empty() && file[0] == '/') return file.substr(0, file.rfind('/')) + "/cases";

    char exe[4096];
    const ssize_t length = ::readlink("/proc/self/exe", exe, sizeof exe - 1);
    std::string folder = length > 0 ? std::string(exe, size_t(length)) : std::string();
    for (size_t slash = folder.rfind('/'); slash != std::string::npos && slash > 0; slash = folder.rfind('/')) {
        folder.resize(slash);
        const std::string candidate = folder + "/dv/tests/cases";
        if (::access(candidate.c_str(), R_OK) == 0) return candidate;
    }
    return "dv/tests/cases";
}

// child process with stdout and stderr on one pipe
class Child {
 public:
    ~Child() { kill(); }

    bool start(const std::vector<std::string>& argv, std::string& why) {
        int fds[2];
        if (::pipe2(fds, O_CLOEXEC) != 0) {
            why = std::string("pipe: ") + std::strerror(errno);
            return false;
        }
        posix_spawn_file_actions_t actions;
        posix_spawn_file_actions_init(&actions);
        posix_spawn_file_actions_addopen(&actions, 0, "/dev/null", O_RDONLY, 0);
        posix_spawn_file_actions_adddup2(&actions, fds[1], 1);
        posix_spawn_file_actions_adddup2(&actions, fds[1], 2);

        std::vector<char*> args;
        for (const std::string& a : argv) args.push_back(const_cast<char*>(a.c_str()));
        args.push_back(nullptr);
        const int rc = posix_spawn(&pid_, argv[0].c_str(), &actions, nullptr, args.data(), environ);
        posix_spawn_file_actions_destroy(&actions);
        ::close(fds[1]);
        if (rc != 0) {
            ::close(fds[0]);
            pid_ = -1;
            why = std::string("spawn of ") + argv[0] + ": " + std::strerror(rc);
            return false;
        }
        out_fd_ = fds[0];
        ::fcntl(out_fd_, F_SETFL, O_NONBLOCK);
        return true;
    }

    void drain() {
        if (out_fd_ < 0) return;
        char buffer[4096];
        for (;;) {
            ssize_t n = ::read(out_fd_, buffer, sizeof buffer);
            if (n > 0) {
                output_.append(buffer, size_t(n));
                continue;
            }
            if (n == 0) {
                ::close(out_fd_);
                out_fd_ = -1;
            }
            return;
        }
    }

    bool exited() {
        if (pid_ < 0) return true;
        int status = 0;
        if (::waitpid(pid_, &status, WNOHANG) == pid_) {
            status_ = status;
            pid_ = -1;
            return true;
        }
        return false;
    }

    bool wait(std::chrono::steady_clock::time_point deadline) {
        for (;;) {
            drain();
            if (exited()) {
                drain();
                return true;
            }
            if (std::chrono::steady_clock::now() > deadline) return false;
            pollfd p{out_fd_, POLLIN, 0};
            ::poll(&p, out_fd_ >= 0 ? 1 : 0, 20);
        }
    }

    void kill() {
        if (pid_ > 0) {
            ::kill(pid_, SIGKILL);
            ::waitpid(pid_, nullptr, 0);
            pid_ = -1;
        }
        if (out_fd_ >= 0) ::close(out_fd_);
        out_fd_ = -1;
    }

    int exit_code() const { return WIFEXITED(status_) ? WEXITSTATUS(status_) : 128 + WTERMSIG(status_); }
    const std::string& output() const { return output_; }

 private:
    pid_t pid_ = -1;
    int out_fd_ = -1;
    int status_ = 0;
    std::string output_;
};

void print_output(TestCtx& ctx, const std::string& output) {
    size_t start = 0;
    int lines = 0;
    while (start < output.size() && lines < 60) {
        size_t end = output.find('\n', start);
        if (end == std::string::npos) end = output.size();
        ctx.note("openocd: %s", output.substr(start, end - start).c_str());
        start = end + 1;
        ++lines;
    }
}

// OpenOCD runs the script of dv/tests/cases against the design. The script
// checks IDCODE, programs a March C+ on one A instance through MBIST_ACCESS,
// polls MBIST_STATUS and compares FAIL with the model's verdict.
SMB_TEST(tap_openocd_march, CFG_REDUCED) {
    const std::string script = cases_dir() + "/tap_openocd_march.tcl";
    if (!ctx.check(::access(script.c_str(), R_OK) == 0, "script %s not readable", script.c_str())) return;
    const std::string openocd = find_on_path("openocd");
    if (!ctx.check(!openocd.empty(), "openocd not found on PATH")) return;

    const int inst = tb.first_of(Shape::A);
    const MarchGroup plan = march_group(0, 0, {inst}, 1);
    inject_stuck_at(tb, inst, 9, 40);
    const bool expect_fail = model_fails(tb, plan, inst);

    // 5,300 ps per pin write puts TCK at 10,600 ps, drifting against clk
    auto jtag = attach(tb, TCK_100MHZ);
    RemoteBitbang server(tb, *jtag, 5300);
    const int port = server.listen(0);
    if (!ctx.check(port > 0, "remote_bitbang server: %s", server.error().c_str())) return;

    char idcode[16], topo[16];
    std::snprintf(idcode, sizeof idcode, "0x%08x", tap::IDCODE_VALUE);
    std::snprintf(topo, sizeof topo, "0x%08x", reg::topo_value(plan.topo[0]));
    const std::vector<std::string> argv = {openocd,
                                           "-c", "set smb_port " + std::to_string(port),
                                           "-c", std::string("set smb_idcode ") + idcode,
                                           "-c", "set smb_inst " + std::to_string(inst),
                                           "-c", std::string("set smb_topo_a ") + topo,
                                           "-c", std::string("set smb_expect_fail ") + (expect_fail ? "1" : "0"),
                                           "-f", script};
    Child child;
    std::string why;
    if (!ctx.check(child.start(argv, why), "%s", why.c_str())) return;

    const auto start = std::chrono::steady_clock::now();
    const auto deadline = start + std::chrono::seconds(300);
    const bool served = server.serve(deadline, [&]() {
        child.drain();
        return !child.exited();
    });
    const bool ended = child.wait(std::chrono::steady_clock::now() + std::chrono::seconds(20));
    if (!ended) child.kill();
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();

    const RemoteBitbang::Counts& counts = server.counts();
    ctx.check(served, "remote_bitbang server: %s", server.error().c_str());
    ctx.check(server.quit_seen(), "OpenOCD closed the connection without 'Q'");
    ctx.check(ended, "openocd did not exit within 20 s of the last request");
    ctx.check(ended && child.exit_code() == 0, "openocd exit status %d", ended ? child.exit_code() : -1);
    ctx.check(child.output().find("SMB PASS") != std::string::npos, "the script did not report SMB PASS");
    ctx.note("%.1f s, %llu TCK cycles, %llu reads, %llu resets, %llu clk cycles", seconds,
             (unsigned long long)counts.tck_rises, (unsigned long long)counts.reads,
             (unsigned long long)counts.resets, (unsigned long long)tb.cycle());
    if (ctx.failures() > 0) print_output(ctx, child.output());

    // the run as APB sees it
    tb.set_rst_n(true);
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & (SMB_ST_DONE | SMB_ST_BUSY)) == SMB_ST_DONE, "STATUS 0x%08x after the script", status);
    ctx.check(((status & SMB_ST_FAIL) != 0) == expect_fail, "STATUS 0x%08x, FAIL expected %d", status, expect_fail);
    const uint32_t inst_fail = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
    ctx.check(inst_fail == (expect_fail ? 1u << inst : 0u), "INST_FAIL_LO 0x%08x", inst_fail);
    ctx.check(apb_read_ok(tb, ctx, uint16_t(SMB_INST_CFG(inst))) == SMB_ICFG(0, 1), "INST_CFG not as written");
    ctx.check(apb_read_ok(tb, ctx, uint16_t(SMB_TOPO(SMB_SHAPE_A))) == reg::topo_value(plan.topo[0]),
              "TOPO[A] not as written");
}

}  // namespace
