// ============================================================================
// tests_ring_reset.cpp : resets of one tile in mid-traffic on the ring
// ============================================================================
#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "../model/ring_model.h"
#include "Vsmb_top.h"
#include "apb_checked.h"
#include "repair_util.h"
#include "ring.h"
#include "ring_util.h"
#include "runner.h"

namespace {

// The quiet time is above the longest gap of a working ring short of a
// no-progress limit: a chain walk of the slow secondary, 308 cycles, or
// the primary's boot load. The recovery wait covers that secondary's limit
// of 2^17 cycles (984 us) and one more frame.
constexpr uint64_t kUs          = 1000000;     // ps
constexpr uint64_t kBootWait    = 100 * kUs;
constexpr uint64_t kRecoverWait = 1200 * kUs;
constexpr uint64_t kProgWait    = 600 * kUs;
constexpr uint64_t kAnchorWait  = 50 * kUs;
constexpr uint64_t kQuiet       = 10 * kUs;
constexpr uint64_t kDeliverWait = 40 * kUs;
constexpr int kBootLatency      = 16;
constexpr int kProgLatency      = 4;
constexpr int kStrobeCycles     = 16;
constexpr int kRowBits          = 3;
constexpr int kLongPulse        = 40;
constexpr uint32_t kProgramFields = 0x00FFFF00u;   // FUSE_STATUS bits of the last programming

// ----------------------------------------------------------------------------
// Points
// ----------------------------------------------------------------------------
// Fixed sequence from the test seed, the same on every host.
class PointRandom {
 public:
    PointRandom(uint64_t seed, uint64_t salt) : state_(seed * 0x9E3779B97F4A7C15ull + salt) {}

    uint64_t next() {
        uint64_t z = (state_ += 0x9E3779B97F4A7C15ull);
        z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
        z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
        return z ^ (z >> 31);
    }
    int range(int low, int high) { return low + int(next() % uint64_t(high - low + 1)); }
    // offset within [first, last]
    uint64_t within(uint64_t first, uint64_t last) { return last <= first ? first : first + next() % (last - first + 1); }

 private:
    uint64_t state_;
};

// One cycle is shorter than the two-flop reset synchronizer, so the first
// point of every test uses it.
int pulse_cycles(PointRandom& random, int point) { return point == 0 ? 1 : random.range(2, kLongPulse); }

// ----------------------------------------------------------------------------
// Ring set-up
// ----------------------------------------------------------------------------
// 4:1 into and out of the slow secondary
RingOptions reset_ring(uint64_t seed) {
    RingOptions options;
    options.seed = seed;
    options.tiles = {
        {1, 0, 1876, 0},
        {2, 1, 7504, 500},
        {2, 2, 1901, 1200},
    };
    return options;
}

std::vector<ring::TileSpec> specs_of(Ring& bench) {
    std::vector<ring::TileSpec> specs;
    for (int pos = 0; pos < bench.size(); ++pos)
        specs.push_back(ring::TileSpec{bench.options(pos).role, bench.options(pos).tile_id});
    return specs;
}

int link_into(const Ring& bench, int pos) { return (pos + bench.size() - 1) % bench.size(); }

std::vector<uint32_t> three_tile_image(const FuseLayout& layout) {
    std::map<int, std::vector<RepairFields>> per_tile;
    for (int tile = 0; tile < 3; ++tile) per_tile[tile] = tile_fields(layout, tile);
    return fuse_encode_tiles(layout, per_tile);
}

// ----------------------------------------------------------------------------
// Waits
// ----------------------------------------------------------------------------
size_t transfer_count(const Ring& bench) {
    size_t count = 0;
    for (int link = 0; link < bench.size(); ++link) count += bench.transfers(link).size();
    return count;
}

bool settle(Ring& bench, uint64_t max_ps) {
    const uint64_t end = bench.now_ps() + max_ps;
    for (;;) {
        const size_t before = transfer_count(bench);
        bench.run_ps(kQuiet);
        if (transfer_count(bench) == before) return true;
        if (bench.now_ps() >= end) return false;
    }
}

// every tile not held has repair_ready and no link word moves
bool wait_ready(Ring& bench, TestCtx& ctx, uint64_t max_ps, const std::string& when) {
    const bool ready = bench.run_until([&]() { return bench.all_ready(); }, max_ps);
    if (!ready)
        for (int pos = 0; pos < bench.size(); ++pos)
            ctx.check(bench.ready(pos) || !bench.rst_n(pos), "%s: tile %d repair_ready low after %llu us", when.c_str(),
                      pos, (unsigned long long)(max_ps / kUs));
    const bool quiet = ctx.check(settle(bench, max_ps), "%s: link words still moving after %llu us", when.c_str(),
                                 (unsigned long long)(max_ps / kUs));
    return ready && quiet;
}

bool primary_sends(Ring& bench, int kind, int op) {
    const Vsmb_top& top = bench.tile(bench.primary()).dut();
    const uint64_t word = uint64_t(top.m_link_data);
    return top.m_link_req && ring::word_kind(word) == kind && (kind != ring::kCtrl || ring::ctrl_op(word) == op);
}

// runs until the primary's request is high with a word of this kind
bool wait_primary_sends(Ring& bench, TestCtx& ctx, int kind, int op, const std::string& when) {
    const bool seen = bench.run_until([&]() { return primary_sends(bench, kind, op); }, kAnchorWait);
    return ctx.check(seen, "%s: the primary sent no %s word within %llu us", when.c_str(),
                     kind == ring::kCtrl ? ring::word_text(ring::ctrl_word(op, 0)).c_str() : "START",
                     (unsigned long long)(kAnchorWait / kUs));
}

// ----------------------------------------------------------------------------
// Reset pulses
// ----------------------------------------------------------------------------
// FUSE_STATUS is read with its setup phase in the first cycle after the clk
// domain leaves reset, and FUSE_LINK right after it. Every field is at its
// reset value then, except BUSY, which shows the primary's boot load.
void read_at_reset_exit(Ring& bench, TestCtx& ctx, int pos, const std::string& when) {
    Tb& tb = bench.tile(pos);
    for (int guard = 0; !(tb.in_reset(tb.cycle() - 1) && !tb.in_reset(tb.cycle())); ++guard) {
        if (!ctx.check(guard < 8, "%s: tile %d never left reset", when.c_str(), pos)) return;
        tb.tick();
    }
    const bool primary = pos == bench.primary();
    tb.apb_start(false, SMB_FUSE_STATUS, 0);
    while (tb.apb_busy()) tb.tick();
    const uint32_t status = tb.apb_last_rdata();
    if (ctx.check(!tb.apb_last_err(), "%s: tile %d FUSE_STATUS read at reset exit refused", when.c_str(), pos)) {
        ctx.check((status & ~SMB_FST_BUSY) == 0, "%s: tile %d FUSE_STATUS 0x%08x at reset exit", when.c_str(), pos,
                  status);
        if (primary)
            ctx.check((status & SMB_FST_BUSY) != 0, "%s: primary FUSE_STATUS.BUSY clear at reset exit", when.c_str());
    }
    const uint32_t link = apb_read_ok(tb, ctx, SMB_FUSE_LINK, "FUSE_LINK");
    ctx.check(!(link & SMB_FLK_LOCKED) && SMB_FLK_ATTEMPTS(link) == 0, "%s: tile %d FUSE_LINK 0x%08x after reset",
              when.c_str(), pos, link);
    ctx.check(!tb.repair_ready(), "%s: tile %d repair_ready high right after reset", when.c_str(), pos);
}

// rst_n low for `cycles` of the tile's clock; the time it rose
uint64_t pulse(Ring& bench, TestCtx& ctx, int pos, int cycles, const std::string& when) {
    bench.pulse_reset(pos, cycles);
    const uint64_t release = bench.now_ps();
    read_at_reset_exit(bench, ctx, pos, when);
    return release;
}

// ----------------------------------------------------------------------------
// Words after a reset
// ----------------------------------------------------------------------------
// A word a tile sends after its reset crosses tiles that are not reset, and
// a stale acknowledge is never taken for it (section 24.3), so it reaches
// the primary. Checked for the REQUEST of a secondary and the first frame
// start the primary sends after its reset, each within kDeliverWait of the
// release. `sent` gives the time the word left, 0 while it has not.
bool reaches_primary(Ring& bench, TestCtx& ctx, uint64_t release, const std::string& what, const std::string& when,
                     const std::function<uint64_t()>& sent, const std::function<bool(uint64_t)>& match) {
    const std::vector<Ring::Transfer>& in = bench.transfers(link_into(bench, bench.primary()));
    const bool arrived = bench.run_until(
        [&]() {
            const uint64_t from = sent();
            if (from == 0) return false;
            for (const Ring::Transfer& t : in)
                if (t.req_ps >= from && match(t.seen)) return true;
            return false;
        },
        release + kDeliverWait > bench.now_ps() ? release + kDeliverWait - bench.now_ps() : 0);
    return ctx.check(arrived, "%s: %s did not reach the primary within %llu us of the release", when.c_str(),
                     what.c_str(), (unsigned long long)(kDeliverWait / kUs));
}

bool request_reaches_primary(Ring& bench, TestCtx& ctx, int victim, uint64_t release, const std::string& when) {
    const uint64_t request = ring::ctrl_word(ring::kRequest, bench.options(victim).tile_id);
    return reaches_primary(
        bench, ctx, release, "the REQUEST of tile " + std::to_string(victim), when, [&]() { return release; },
        [&](uint64_t word) { return word == request; });
}

bool frame_reaches_primary(Ring& bench, TestCtx& ctx, uint64_t release, const std::string& when) {
    auto departure = [&]() -> uint64_t {
        for (const Ring::Transfer& t : bench.transfers(bench.primary()))
            if (t.req_ps >= release && ring::frame_start(t.sent)) return t.req_ps;
        return 0;
    };
    return reaches_primary(bench, ctx, release, "the first frame start after the primary's reset", when, departure,
                           [](uint64_t word) { return ring::frame_start(word); });
}

// ----------------------------------------------------------------------------
// Checks against the model
// ----------------------------------------------------------------------------
template <class T>
void expect_field(TestCtx& ctx, const std::optional<T>& want, T seen, const std::string& where, const char* name) {
    if (want)
        ctx.check(seen == *want, "%s: %s %lld, model %lld", where.c_str(), name, (long long)seen, (long long)*want);
}

// Pins, repair_ready and repair_error of every tile against the model, the
// boot fields of FUSE_STATUS, and no secondary still waiting or locked.
// IMAGE and LINK_ERR of the primary are left to the test.
void check_ring(Ring& bench, TestCtx& ctx, const ring::RingModel& model, const std::string& when) {
    for (int pos = 0; pos < bench.size(); ++pos) {
        const ring::TileExpect& want = model.tile(pos);
        Tb& tb = bench.tile(pos);
        const std::string where = when + ", tile " + std::to_string(pos);
        if (!ctx.check(want.known, "%s: the model cannot tell the outcome", where.c_str())) continue;
        if (want.in_reset) {
            ctx.check(!tb.dut().repair_ready, "%s: repair_ready high in reset", where.c_str());
            continue;
        }
        ctx.check(bool(tb.dut().repair_ready) == want.ready, "%s: repair_ready %d, model %d", where.c_str(),
                  int(tb.dut().repair_ready), int(want.ready));
        ctx.check(bool(tb.dut().repair_error) == want.error, "%s: repair_error %d, model %d", where.c_str(),
                  int(tb.dut().repair_error), int(want.error));
        check_pins(tb, ctx, want.fields, where.c_str());

        const bool secondary = ring::role_of(bench.options(pos).role) == ring::Role::Secondary;
        const uint32_t fuse = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        ctx.check((fuse & SMB_FST_BUSY) == 0, "%s: FUSE_STATUS.BUSY set (0x%08x)", where.c_str(), fuse);
        expect_field(ctx, want.boot_err, (fuse & SMB_FST_BOOT_ERR) != 0, where, "FUSE_STATUS.BOOT_ERR");
        expect_field(ctx, want.records, int(SMB_FST_RECORDS(fuse)), where, "FUSE_STATUS.RECORDS");
        if (secondary) expect_field(ctx, want.image, (fuse & SMB_FST_IMAGE) != 0, where, "FUSE_STATUS.IMAGE");

        const uint32_t link = apb_read_ok(tb, ctx, SMB_FUSE_LINK, "FUSE_LINK");
        ctx.check((link & (SMB_FLK_WAITING | SMB_FLK_LOCKED)) == 0, "%s: FUSE_LINK 0x%08x waiting or locked",
                  where.c_str(), link);
        if (secondary && !want.error)
            ctx.check(SMB_FLK_ATTEMPTS(link) < 4, "%s: FUSE_LINK.ATTEMPTS %u on a loaded tile", where.c_str(),
                      SMB_FLK_ATTEMPTS(link));
    }
}

void check_errors(Ring& bench, TestCtx& ctx) {
    for (const std::string& e : bench.errors()) ctx.fail("ring harness: %s", e.c_str());
}

// the last words of every link, for the log of a failed point
void note_traffic(Ring& bench, TestCtx& ctx) {
    constexpr size_t kShown = 48;
    for (int link = 0; link < bench.size(); ++link) {
        const std::vector<Ring::Transfer>& words = bench.transfers(link);
        const size_t first = words.size() > kShown ? words.size() - kShown : 0;
        ctx.note("link %d, %zu words, from word %zu:", link, words.size(), first);
        for (size_t k = first; k < words.size(); ++k)
            ctx.note("  %llu to %llu ps %s%s%s", (unsigned long long)words[k].req_ps,
                     (unsigned long long)words[k].ack_ps, ring::word_text(words[k].sent).c_str(),
                     words[k].seen != words[k].sent ? ", seen as " : "",
                     words[k].seen != words[k].sent ? ring::word_text(words[k].seen).c_str() : "");
    }
}

// Simulated time of a point. The traffic since the point began goes to the
// log when a check has failed or a no-progress limit was waited out.
class PointLog {
 public:
    PointLog(Ring& bench, TestCtx& ctx) : bench_(bench), ctx_(ctx), start_(bench.now_ps()), failures_(ctx.failures()) {}
    ~PointLog() { ctx_.note("  point took %llu us", (unsigned long long)((bench_.now_ps() - start_) / kUs)); }

    void outcome() {
        const uint64_t took = bench_.now_ps() - start_;
        if (ctx_.failures() > failures_ || took > kLongPoint) {
            ctx_.note("  outcome after %llu us", (unsigned long long)(took / kUs));
            note_traffic(bench_, ctx_);
        }
    }

 private:
    static constexpr uint64_t kLongPoint = 200 * kUs;
    Ring& bench_;
    TestCtx& ctx_;
    uint64_t start_;
    int failures_;
};

// ============================================================================
// Broadcast
// ============================================================================
// Times from the rehearsal, relative to the anchor of each kind of point.
struct BroadcastTimes {
    uint64_t boot_frame = 0;       // START leaves the primary to the frame's last word back
    uint64_t reload_request = 0;   // tile 1 released to its REQUEST at the primary
    uint64_t reload_frame = 0;     // tile 1 released to the frame's last word back
};

// ack time of the frame's last word on the primary's input link, from the
// first START taken there at or after `from`
uint64_t frame_back_ps(const Ring& bench, uint64_t from, size_t words) {
    const std::vector<Ring::Transfer>& in = bench.transfers(link_into(bench, bench.primary()));
    for (size_t k = 0; k < in.size(); ++k)
        if (in[k].req_ps >= from && ring::word_kind(in[k].seen) == ring::kStart)
            return k + words - 1 < in.size() ? in[k + words - 1].ack_ps : 0;
    return 0;
}

uint64_t request_back_ps(const Ring& bench, uint64_t from, int tile) {
    for (const Ring::Transfer& t : bench.transfers(link_into(bench, bench.primary())))
        if (t.req_ps >= from && t.seen == ring::ctrl_word(ring::kRequest, tile)) return t.ack_ps;
    return 0;
}

struct BroadcastCase {
    explicit BroadcastCase(uint64_t seed) : bench(reset_ring(seed)), model(bench.layout(), specs_of(bench)) {
        image = three_tile_image(bench.layout());
        bench.fuse().blank();
        bench.fuse().preload(0, image);
        bench.fuse().set_latency(kBootLatency);
        model.set_array(bench.primary(), image);
    }

    Ring bench;
    ring::RingModel model;
    std::vector<uint32_t> image;
    BroadcastTimes times;
};

// The primary's last broadcast came back whole when only a secondary was reset.
void check_primary_clean(BroadcastCase& c, TestCtx& ctx, const std::string& when) {
    Tb& tb = c.bench.tile(c.bench.primary());
    const uint32_t fuse = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
    ctx.check((fuse & SMB_FST_LINK_ERR) == 0, "%s: primary FUSE_STATUS.LINK_ERR set after the last broadcast",
              when.c_str());
    ctx.check((fuse & SMB_FST_IMAGE) != 0, "%s: primary FUSE_STATUS.IMAGE clear", when.c_str());
    const uint32_t link = apb_read_ok(tb, ctx, SMB_FUSE_LINK, "FUSE_LINK");
    ctx.check((link & SMB_FLK_PENDING) == 0, "%s: primary FUSE_LINK.PENDING set", when.c_str());
}

// A chip boot and a reload of tile 1 without a reset in between, checked
// against the model, give the windows the points are drawn from.
bool rehearse_broadcast(BroadcastCase& c, TestCtx& ctx) {
    Ring& bench = c.bench;
    const size_t words = c.model.broadcast().size();

    c.model.boot();
    bench.clear_transfers();
    bench.reset_all();
    if (!wait_primary_sends(bench, ctx, ring::kStart, 0, "rehearsal boot")) return false;
    const uint64_t start = bench.now_ps();
    if (!wait_ready(bench, ctx, kBootWait, "rehearsal boot")) return false;
    check_ring(bench, ctx, c.model, "rehearsal boot");
    check_primary_clean(c, ctx, "rehearsal boot");
    const uint64_t back = frame_back_ps(bench, start, words);
    if (!ctx.check(back > start, "rehearsal boot: the frame did not come back")) return false;
    c.times.boot_frame = back - start;

    bench.clear_transfers();
    bench.pulse_reset(1, 3);
    const uint64_t release = bench.now_ps();
    c.model.reset(1);
    if (!wait_ready(bench, ctx, kBootWait, "rehearsal reload")) return false;
    check_ring(bench, ctx, c.model, "rehearsal reload");
    const uint64_t request = request_back_ps(bench, release, bench.options(1).tile_id);
    const uint64_t reload = frame_back_ps(bench, release, words);
    if (!ctx.check(request > release && reload > request, "rehearsal reload: no request or frame came back"))
        return false;
    c.times.reload_request = request - release;
    c.times.reload_frame = reload - release;
    ctx.note("frame of %zu words: %llu ps at boot; reload request %llu ps, frame %llu ps after the release", words,
             (unsigned long long)c.times.boot_frame, (unsigned long long)c.times.reload_request,
             (unsigned long long)c.times.reload_frame);
    return true;
}

enum class Broadcast { Boot, ReloadRequest, ReloadFrame };

const char* broadcast_name(Broadcast kind) {
    switch (kind) {
        case Broadcast::Boot: return "boot frame";
        case Broadcast::ReloadRequest: return "reload request";
        default: return "reload frame";
    }
}

// Chip boot or a reload of tile 1, and the victim's pulse at a random time
// in the window of that kind of point. Every tile must end with the model's
// repair fields.
void broadcast_point(BroadcastCase& c, TestCtx& ctx, PointRandom& random, int point, Broadcast kind, int victim) {
    Ring& bench = c.bench;
    const int cycles = pulse_cycles(random, point);
    uint64_t window = c.times.boot_frame;
    if (kind == Broadcast::ReloadRequest) window = c.times.reload_request;
    if (kind == Broadcast::ReloadFrame) window = c.times.reload_frame;
    const uint64_t offset = random.within(0, window);
    char text[160];
    std::snprintf(text, sizeof text, "point %d: tile %d reset for %d cycles %llu ps into the %s (window %llu ps)",
                  point, victim, cycles, (unsigned long long)offset, broadcast_name(kind),
                  (unsigned long long)window);
    const std::string when = text;
    ctx.note("%s", text);
    PointLog log(bench, ctx);

    bench.clear_transfers();
    if (kind == Broadcast::Boot) {
        c.model.boot();
        bench.reset_all();
        if (!wait_primary_sends(bench, ctx, ring::kStart, 0, when)) return;
    } else {
        bench.pulse_reset(1, 3);
        c.model.reset(1);
    }
    bench.run_ps(offset);
    const uint64_t release = pulse(bench, ctx, victim, cycles, when);
    c.model.reset(victim);
    const bool delivered = victim == bench.primary() ? frame_reaches_primary(bench, ctx, release, when)
                                                     : request_reaches_primary(bench, ctx, victim, release, when);
    if (!delivered) {
        log.outcome();
        return;
    }

    const bool ready = wait_ready(bench, ctx, kRecoverWait, when);
    if (ready) {
        check_ring(bench, ctx, c.model, when);
        if (victim != bench.primary()) check_primary_clean(c, ctx, when);
    }
    log.outcome();
}

// ============================================================================
// Programming
// ============================================================================
enum class Window { Poll, Collection };

struct ProgramTimes {
    uint64_t poll_back = 0;                 // from POLL leaving the primary
    uint64_t collect_out = 0;               // from POLL leaving the primary
    uint64_t collect_back = 0;              // from COLLECT leaving the primary
    std::map<int, uint64_t> poll_on;        // POLL leaves the tile, from POLL out
    std::map<int, uint64_t> collect_left;   // COLLECT leaves the tile, from COLLECT out
};

struct ProgramCase {
    explicit ProgramCase(uint64_t seed) : bench(reset_ring(seed)), model(bench.layout(), specs_of(bench)) {
        for (int pos = 0; pos < bench.size(); ++pos)
            if (pos != bench.primary()) tiles |= uint16_t(1u << bench.options(pos).tile_id);
    }

    Ring bench;
    ring::RingModel model;
    uint16_t tiles = 0;                                 // FUSE_TILES
    std::map<int, std::vector<RepairFields>> captured;  // RA result per ring position
    ProgramTimes times;
};

// Three records per tile: a row in instance 1, a column in instance 2 and
// one cell in the first instance of shape B.
void add_faults(Tb& tb, int pos) {
    const int b0 = tb.first_of(Shape::B);
    fault_row(tb.mem(1), 2 + pos, {4, 30});
    fault_column(tb.mem(2), 11 + pos, {1, 5, 6}, 1);
    tb.mem(b0).add_fault(stuck_main(tb.mem(b0), uint32_t(3 + pos) << 2, 40 + pos, 1));
}

// March C+ on a tile whose repair registers are empty, then RA_CMD.APPLY.
// The result must be the one captured at set-up, so that a later image
// matches the words an interrupted programming left.
bool restore_ra(ProgramCase& c, TestCtx& ctx, int pos, const std::string& when) {
    Tb& tb = c.bench.tile(pos);
    RaExpect expect(tb);
    expect.clear_all(tb);
    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    const std::string what = when + ", tile " + std::to_string(pos) + " March C+";
    if (!checked_repair_run(tb, ctx, expect, run, false, what.c_str())) return false;
    const std::vector<RepairFields> fields = expect.fields();
    if (c.captured.count(pos))
        ctx.check(fields == c.captured[pos], "%s: RA result differs from the set-up run", what.c_str());
    else
        c.captured[pos] = fields;
    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
    tb.tick(4);
    c.model.soft_repair(pos, fields);
    check_pins(tb, ctx, fields, (what + ", after APPLY").c_str());
    return true;
}

void program_registers(ProgramCase& c, TestCtx& ctx) {
    Tb& tb = c.bench.tile(c.bench.primary());
    apb_write_ok(tb, ctx, SMB_FUSE_TILES, c.tiles, "FUSE_TILES");
    apb_write_ok(tb, ctx, SMB_FUSE_PULSE, kStrobeCycles, "FUSE_PULSE");
}

// primary reset with the pulse checks, its boot load and broadcast
bool reboot_primary(ProgramCase& c, TestCtx& ctx, const std::string& when) {
    const int p = c.bench.primary();
    const uint64_t release = pulse(c.bench, ctx, p, 3, when + ", primary reboot");
    c.model.reset(p);
    if (!frame_reaches_primary(c.bench, ctx, release, when + ", primary reboot")) return false;
    if (!wait_ready(c.bench, ctx, kRecoverWait, when + ", primary reboot")) return false;
    program_registers(c, ctx);
    return true;
}

// Blank array, chip boot, faults, one March C+ and APPLY on every tile.
bool program_setup(ProgramCase& c, TestCtx& ctx) {
    Ring& bench = c.bench;
    bench.fuse().blank();
    bench.fuse().set_latency(kProgLatency);
    bench.fuse().set_min_pulse(kStrobeCycles);
    c.model.boot();
    bench.reset_all();
    if (!wait_ready(bench, ctx, kBootWait, "chip boot")) return false;
    check_ring(bench, ctx, c.model, "chip boot");
    for (int pos = 0; pos < bench.size(); ++pos) {
        add_faults(bench.tile(pos), pos);
        if (!restore_ra(c, ctx, pos, "set-up")) return false;
        if (!ctx.check(c.model.record_count(c.captured[pos]) > 0, "set-up: tile %d has no record", pos)) return false;
    }
    program_registers(c, ctx);
    return wait_ready(bench, ctx, kBootWait, "set-up");
}

ring::ProgramRequest request_of(const ProgramCase& c, uint16_t tiles) {
    ring::ProgramRequest request;
    request.fuse_tiles = tiles;
    request.captured = c.captured;
    return request;
}

// Polls FUSE_STATUS of the primary back to back until BUSY is clear.
bool wait_programmed(ProgramCase& c, TestCtx& ctx, uint32_t* status, const std::string& when) {
    Tb& tb = c.bench.tile(c.bench.primary());
    const uint64_t end = c.bench.now_ps() + kProgWait;
    while (c.bench.now_ps() < end) {
        *status = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        if (!(*status & SMB_FST_BUSY)) return true;
    }
    ctx.fail("%s: programming still busy after %llu us", when.c_str(), (unsigned long long)(kProgWait / kUs));
    return false;
}

std::vector<FuseModel::Strobe> strobes_from(Ring& bench, size_t first) {
    const std::vector<FuseModel::Strobe>& all = bench.fuse().strobes();
    return std::vector<FuseModel::Strobe>(all.begin() + long(std::min(first, all.size())), all.end());
}

void check_array(Ring& bench, TestCtx& ctx, const std::vector<uint32_t>& image, const std::string& when) {
    for (size_t w = 0; w < image.size(); ++w)
        if (!ctx.check(bench.fuse().word(int(w)) == image[w], "%s: fuse word %zu 0x%08x, image 0x%08x", when.c_str(),
                       w, bench.fuse().word(int(w)), image[w]))
            return;
}

// the header was never struck and word 0 reads blank
void check_header_unwritten(Ring& bench, TestCtx& ctx, const std::vector<FuseModel::Strobe>& strobes,
                            const std::string& when) {
    ctx.check(bench.fuse().word(0) == 0, "%s: fuse word 0 is 0x%08x after a failed programming", when.c_str(),
              bench.fuse().word(0));
    for (const FuseModel::Strobe& s : strobes)
        if (!ctx.check(s.addr != 0, "%s: the header was struck with 0x%08x", when.c_str(), s.data)) return;
}

// A programming with nothing in its way, against the model.
bool program_clean(ProgramCase& c, TestCtx& ctx, uint16_t tiles, const std::string& when) {
    Ring& bench = c.bench;
    const int p = bench.primary();
    const ring::ProgramExpect want = c.model.program(p, request_of(c, tiles));
    if (!ctx.check(want.accepted && want.prog_done, "%s: the model does not accept the programming", when.c_str()))
        return false;
    bench.clear_transfers();
    apb_write_ok(bench.tile(p), ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    uint32_t status = 0;
    if (!wait_programmed(c, ctx, &status, when)) return false;
    const uint32_t flags = SMB_FST_IMAGE | SMB_FST_LINK_ERR | SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR;
    ctx.check((status & flags) == (SMB_FST_IMAGE | SMB_FST_PROG_DONE) && SMB_FST_PROG_ERR(status) == 0,
              "%s: FUSE_STATUS 0x%08x after a programming the model completes", when.c_str(), status);
    ctx.check(int(SMB_FST_WORDS(status)) == want.words, "%s: FUSE_STATUS.WORDS %u, model %d", when.c_str(),
              SMB_FST_WORDS(status), want.words);
    check_array(bench, ctx, want.image, when);
    return wait_ready(bench, ctx, kBootWait, when);
}

// POLL out, STATUS words, poll back, COLLECT out, COLLECT through each tile
// and back, from the transfers of a clean programming.
bool program_times(ProgramCase& c, TestCtx& ctx) {
    Ring& bench = c.bench;
    const int p = bench.primary();
    const int own = bench.options(p).tile_id;
    auto sent_on = [&](int link, uint64_t word) -> const Ring::Transfer* {
        for (const Ring::Transfer& t : bench.transfers(link))
            if (t.sent == word) return &t;
        return nullptr;
    };
    auto seen_on = [&](int link, uint64_t word) -> const Ring::Transfer* {
        for (const Ring::Transfer& t : bench.transfers(link))
            if (t.seen == word) return &t;
        return nullptr;
    };
    const uint64_t poll = ring::ctrl_word(ring::kPoll, own);
    const uint64_t collect = ring::ctrl_word(ring::kCollect, own);
    const Ring::Transfer* poll_out = sent_on(p, poll);
    const Ring::Transfer* poll_back = seen_on(link_into(bench, p), poll);
    const Ring::Transfer* collect_out = sent_on(p, collect);
    const Ring::Transfer* collect_back = seen_on(link_into(bench, p), collect);
    if (!ctx.check(poll_out && poll_back && collect_out && collect_back, "rehearsal: POLL or COLLECT not seen"))
        return false;
    ProgramTimes& t = c.times;
    t.poll_back = poll_back->ack_ps - poll_out->req_ps;
    t.collect_out = collect_out->req_ps - poll_out->req_ps;
    t.collect_back = collect_back->ack_ps - collect_out->req_ps;
    for (int pos = 0; pos < bench.size(); ++pos) {
        if (pos == p) continue;
        const Ring::Transfer* on = sent_on(pos, poll);
        const Ring::Transfer* left = sent_on(pos, collect);
        if (!ctx.check(on && left, "rehearsal: tile %d forwarded no POLL or COLLECT", pos)) return false;
        t.poll_on[pos] = on->req_ps - poll_out->req_ps;
        t.collect_left[pos] = left->req_ps - collect_out->req_ps;
        ctx.note("rehearsal: tile %d forwards POLL %llu ps after it left the primary, COLLECT %llu ps after", pos,
                 (unsigned long long)t.poll_on[pos], (unsigned long long)t.collect_left[pos]);
    }
    ctx.note("rehearsal: poll back %llu ps, COLLECT out %llu ps after POLL, back %llu ps after COLLECT",
             (unsigned long long)t.poll_back, (unsigned long long)t.collect_out, (unsigned long long)t.collect_back);
    return true;
}

// The array is replaced and the primary booted from it.
bool fresh_array(ProgramCase& c, TestCtx& ctx, const std::string& when) {
    const int p = c.bench.primary();
    c.bench.fuse().blank();
    c.model.set_array(p, {});
    if (!reboot_primary(c, ctx, when)) return false;
    return restore_ra(c, ctx, p, when);
}

// A clean programming for the windows, then a fresh array.
bool program_rehearsal(ProgramCase& c, TestCtx& ctx) {
    if (!program_clean(c, ctx, c.tiles, "rehearsal")) return false;
    if (!program_times(c, ctx)) return false;
    check_ring(c.bench, ctx, c.model, "rehearsal");
    return fresh_array(c, ctx, "after the rehearsal");
}

// Where the victim stood when its reset began, from the words it had put
// on its output link by then.
enum class Standing { BeforePoll, Locked, Unlocked };

const char* standing_name(Standing s) {
    switch (s) {
        case Standing::BeforePoll: return "before forwarding POLL";
        case Standing::Locked: return "locked";
        default: return "past COLLECT";
    }
}

Standing standing_of(ProgramCase& c, int victim, uint64_t reset_ps) {
    Ring& bench = c.bench;
    const int own = bench.options(bench.primary()).tile_id;
    bool poll = false, collect = false;
    for (const Ring::Transfer& t : bench.transfers(victim)) {
        // the bypass shows the upstream word at the instant of the reset
        if (t.req_ps >= reset_ps) continue;
        poll |= t.sent == ring::ctrl_word(ring::kPoll, own);
        collect |= t.sent == ring::ctrl_word(ring::kCollect, own);
    }
    if (collect) return Standing::Unlocked;
    return poll ? Standing::Locked : Standing::BeforePoll;
}

// Codes of PROG_ERR the rules of the programming allow for a secondary's
// reset. Until the tile has forwarded POLL, the poll can pass it in bypass
// (TILES) or find it waiting after its reset (NOT_READY), or be taken twice.
// Once the poll is past, the lock is lost. Past COLLECT only the word in
// flight can be lost.
std::set<int> allowed_codes(Standing s) {
    switch (s) {
        case Standing::BeforePoll: return {1, 2, 4, 5, 6};
        case Standing::Locked: return {4, 5, 6};
        default: return {0, 6};
    }
}

// The victim's REQUEST is served right after the programming, and the
// broadcast clears LINK_ERR when it starts, maybe before FUSE_STATUS was
// read. The broadcast reads word 0 first, so 200 cycles cover its start.
bool broadcast_follows(Ring& bench, TestCtx& ctx) {
    bool follows = false;
    for (const Ring::Transfer& t : bench.transfers(bench.primary())) follows |= ring::frame_start(t.sent);
    const uint64_t window = 200 * bench.period_ps(bench.primary());
    follows = follows || bench.run_until(
        [&]() { return primary_sends(bench, ring::kStart, 0) || primary_sends(bench, ring::kCtrl, ring::kInvalid); },
        window);
    if (follows) ctx.note("  a broadcast follows the programming at once, LINK_ERR not checked");
    return follows;
}

bool subset_of_image(Ring& bench, const std::vector<uint32_t>& image) {
    for (int w = 0; w < FuseModel::kWords; ++w) {
        const uint32_t want = size_t(w) < image.size() ? image[size_t(w)] : 0u;
        if (bench.fuse().word(w) & ~want) return false;
    }
    return true;
}

// One programming with the victim's pulse at a random time in the window,
// its outcome, the locks released, and a successful programming after it.
void program_point(ProgramCase& c, TestCtx& ctx, PointRandom& random, int point, int victim, Window window,
                   uint64_t first, uint64_t last) {
    Ring& bench = c.bench;
    const int p = bench.primary();
    const bool primary = victim == p;
    const int cycles = pulse_cycles(random, point);
    const uint64_t offset = random.within(first, last);
    const char* anchor = window == Window::Poll ? "POLL" : "COLLECT";
    char text[160];
    std::snprintf(text, sizeof text, "point %d: tile %d reset for %d cycles %llu ps after %s left the primary", point,
                  victim, cycles, (unsigned long long)offset, anchor);
    const std::string when = text;
    ctx.note("%s", text);
    PointLog log(bench, ctx);

    ring::RingModel probe = c.model;
    const ring::ProgramExpect clean = probe.program(p, request_of(c, c.tiles));
    const size_t strobes_before = bench.fuse().strobes().size();
    bench.clear_transfers();
    apb_write_ok(bench.tile(p), ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    const int op = window == Window::Poll ? ring::kPoll : ring::kCollect;
    if (!wait_primary_sends(bench, ctx, ring::kCtrl, op, when)) return;
    bench.run_ps(offset);
    const uint64_t reset_ps = bench.now_ps();
    const uint64_t release = pulse(bench, ctx, victim, cycles, when);
    const bool delivered = primary ? frame_reaches_primary(bench, ctx, release, when)
                                   : request_reaches_primary(bench, ctx, victim, release, when);
    if (!delivered) {
        log.outcome();
        return;
    }

    // outcome
    bool success = false;
    if (primary) {
        if (!wait_ready(bench, ctx, kRecoverWait, when)) {
            log.outcome();
            return;
        }
        const std::vector<FuseModel::Strobe> strobes = strobes_from(bench, strobes_before);
        if (bench.fuse().word(0) != 0) {
            // the header went in before the reset
            success = true;
            ctx.note("%s: the programming had completed", when.c_str());
            check_array(bench, ctx, clean.image, when);
            c.model.program(p, request_of(c, c.tiles));
        } else {
            check_header_unwritten(bench, ctx, strobes, when);
        }
        c.model.reset(p);
        const uint32_t status = apb_read_ok(bench.tile(p), ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        ctx.check((status & kProgramFields) == 0, "%s: primary FUSE_STATUS 0x%08x keeps a programming", when.c_str(),
                  status);
    } else {
        const Standing standing = standing_of(c, victim, reset_ps);
        uint32_t status = 0;
        if (!wait_programmed(c, ctx, &status, when)) {
            log.outcome();
            return;
        }
        const int code = int(SMB_FST_PROG_ERR(status));
        const std::set<int> allowed = allowed_codes(standing);
        ctx.note("point %d: tile %d %s, PROG_ERR %d", point, victim, standing_name(standing), code);
        ctx.check(allowed.count(code) != 0 && (code != 0 || (status & SMB_FST_PROG_DONE)),
                  "%s: PROG_ERR %d (FUSE_STATUS 0x%08x) with the tile %s", when.c_str(), code, status,
                  standing_name(standing));
        const std::vector<FuseModel::Strobe> strobes = strobes_from(bench, strobes_before);
        success = code == 0 && (status & SMB_FST_PROG_DONE);
        if (success) {
            check_array(bench, ctx, clean.image, when);
            c.model.program(p, request_of(c, c.tiles));
        } else {
            ctx.check((status & (SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR)) == 0, "%s: FUSE_STATUS 0x%08x", when.c_str(),
                      status);
            if (!broadcast_follows(bench, ctx))
                ctx.check(((status & SMB_FST_LINK_ERR) != 0) == (code >= 4), "%s: LINK_ERR %d with PROG_ERR %d",
                          when.c_str(), int((status & SMB_FST_LINK_ERR) != 0), code);
            if (code >= 1 && code <= 3)
                ctx.check(strobes.empty(), "%s: %zu fuse words struck before a failed check", when.c_str(),
                          strobes.size());
            check_header_unwritten(bench, ctx, strobes, when);
        }
        c.model.reset(victim);
        if (!wait_ready(bench, ctx, kRecoverWait, when)) {
            log.outcome();
            return;
        }
    }
    check_ring(bench, ctx, c.model, when);
    log.outcome();
    if (success) return;

    // a successful programming of the same image
    const std::string after = when + ", next programming";
    if (primary) program_registers(c, ctx);
    if (!restore_ra(c, ctx, victim, after)) return;
    const bool struck = !strobes_from(bench, strobes_before).empty();
    if (struck && !primary) {
        bool refused = false;
        bench.tile(p).apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &refused);
        ctx.check(refused, "%s: PROGRAM accepted with fuse words written since the boot load", after.c_str());
    }
    if (!subset_of_image(bench, clean.image)) {
        ctx.note("%s: the array holds bits outside the image and is replaced", when.c_str());
        bench.fuse().blank();
    }
    if (struck && !primary) {
        if (!reboot_primary(c, ctx, after) || !restore_ra(c, ctx, p, after)) return;
    }
    if (!wait_ready(bench, ctx, kBootWait, after)) return;
    if (!program_clean(c, ctx, c.tiles, after)) return;
    check_ring(bench, ctx, c.model, after);
}

void program_points(TestCtx& ctx, bool secondaries, Window window, uint64_t salt) {
    ProgramCase c(ctx.seed);
    if (!program_setup(c, ctx) || !program_rehearsal(c, ctx)) return;
    PointRandom random(ctx.seed, salt);
    const int p = c.bench.primary();
    const ProgramTimes& t = c.times;
    const std::vector<int> victims = secondaries ? std::vector<int>{1, 2, 1, 2} : std::vector<int>{p, p, p};

    for (int point = 0; point < int(victims.size()); ++point) {
        const int victim = victims[size_t(point)];
        uint64_t first = 0, last = 0;
        if (window == Window::Poll) {
            last = t.collect_out;
            // after the victim forwarded POLL, then before
            if (victim != p) {
                if (point < 2)
                    first = t.poll_on.at(victim) + 1;
                else
                    last = t.poll_on.at(victim);
            }
        } else {
            last = victim == p ? t.collect_back : t.collect_left.at(victim);
        }
        program_point(c, ctx, random, point, victim, window, first, last);
        if (ctx.failures() > 0) break;
        if (point + 1 < int(victims.size()) && c.bench.fuse().word(0) != 0)
            if (!fresh_array(c, ctx, "after point " + std::to_string(point))) break;
    }
    check_errors(c.bench, ctx);
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================
struct BroadcastPoint {
    Broadcast kind;
    int victim;
};

void broadcast_points(TestCtx& ctx, const std::vector<BroadcastPoint>& points, uint64_t salt) {
    BroadcastCase c(ctx.seed);
    if (!rehearse_broadcast(c, ctx)) return;
    PointRandom random(ctx.seed, salt);
    for (int k = 0; k < int(points.size()); ++k) {
        broadcast_point(c, ctx, random, k, points[size_t(k)].kind, points[size_t(k)].victim);
        if (ctx.failures() > 0) break;
    }
    check_errors(c.bench, ctx);
}

// A secondary reset while the boot frame crosses the ring. The reset tile
// reloads, and a secondary behind it rejects a frame that lost or repeated
// a word and loads a later one.
SMB_TEST(ring_reset_secondary_during_boot_frame, CFG_REDUCED) {
    broadcast_points(ctx, {{Broadcast::Boot, 1}, {Broadcast::Boot, 2}, {Broadcast::Boot, 1}}, 11);
}

// Tile 2 reset while the REQUEST of a reloading tile 1 crosses it, and
// while tile 1's frame does. A lost request must not leave tile 1 waiting.
SMB_TEST(ring_reset_secondary_during_reload, CFG_REDUCED) {
    broadcast_points(ctx, {{Broadcast::ReloadRequest, 2}, {Broadcast::ReloadFrame, 2}, {Broadcast::ReloadRequest, 2}},
                     12);
}

// The primary reset in the middle of its frame: the frame stops and the
// primary broadcasts again after its boot load.
SMB_TEST(ring_reset_primary_during_broadcast, CFG_REDUCED) {
    broadcast_points(ctx, {{Broadcast::Boot, 0}, {Broadcast::Boot, 0}, {Broadcast::ReloadFrame, 0}}, 13);
}

// Secondaries reset from POLL to COLLECT: twice after the tile forwarded
// POLL, which must end in a link error, and twice before.
SMB_TEST(ring_reset_secondary_during_poll, CFG_REDUCED) { program_points(ctx, true, Window::Poll, 21); }

// Secondaries reset between COLLECT and their own forwarding of it, while
// they hold the lock.
SMB_TEST(ring_reset_secondary_during_collection, CFG_REDUCED) { program_points(ctx, true, Window::Collection, 22); }

// The primary reset from POLL to COLLECT, and during the collection. Locked
// secondaries are released by the frame after its boot load, and the header
// stays unwritten.
SMB_TEST(ring_reset_primary_during_poll, CFG_REDUCED) { program_points(ctx, false, Window::Poll, 23); }

SMB_TEST(ring_reset_primary_during_collection, CFG_REDUCED) { program_points(ctx, false, Window::Collection, 24); }

// Tile 1 held in reset from before the poll reaches it: the poll passes it
// in bypass, the programming ends with TILES and no fuse word, and one of
// tile 2 alone succeeds. Released, tile 1 loads the new image, which has no
// record of it.
SMB_TEST(ring_reset_secondary_held_through_programming, CFG_REDUCED) {
    ProgramCase c(ctx.seed);
    if (!program_setup(c, ctx)) return;
    Ring& bench = c.bench;
    const int p = bench.primary();
    const int held = 1;
    PointRandom random(ctx.seed, 25);
    const int delay = random.range(0, 150);
    ctx.note("tile %d held from %d primary cycles after the PROGRAM write", held, delay);

    const size_t strobes_before = bench.fuse().strobes().size();
    bench.clear_transfers();
    apb_write_ok(bench.tile(p), ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    bench.tile(p).tick(delay);
    bench.hold_reset(held, true);
    bench.set_rst_n(held, false);
    c.model.hold(held);
    const uint64_t hold_ps = bench.now_ps();

    const ring::ProgramExpect want = c.model.program(p, request_of(c, c.tiles));
    ctx.check(want.accepted && want.prog_err == 1, "the model ends the programming with PROG_ERR %d", want.prog_err);
    uint32_t status = 0;
    if (!wait_programmed(c, ctx, &status, "held")) return;
    for (const Ring::Transfer& t : bench.transfers(p))
        if (t.sent == ring::ctrl_word(ring::kPoll, bench.options(p).tile_id))
            ctx.check(t.req_ps > hold_ps, "held: POLL left the primary at %llu ps, before the hold at %llu ps",
                      (unsigned long long)t.req_ps, (unsigned long long)hold_ps);
    ctx.check(int(SMB_FST_PROG_ERR(status)) == want.prog_err, "held: PROG_ERR %u, model %d", SMB_FST_PROG_ERR(status),
              want.prog_err);
    ctx.check((status & (SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR | SMB_FST_LINK_ERR)) == 0,
              "held: FUSE_STATUS 0x%08x after TILES", status);
    ctx.check(strobes_from(bench, strobes_before).empty(), "held: fuse words struck before a failed check");
    ctx.check(bench.fuse().is_blank(), "held: the array is not blank");
    if (!wait_ready(bench, ctx, kBootWait, "held")) return;
    check_ring(bench, ctx, c.model, "held");

    // tile 2 alone, with tile 1 still held
    const uint16_t others = uint16_t(c.tiles & ~(1u << bench.options(held).tile_id));
    apb_write_ok(bench.tile(p), ctx, SMB_FUSE_TILES, others, "FUSE_TILES");
    if (!program_clean(c, ctx, others, "held, without tile 1")) return;
    check_ring(bench, ctx, c.model, "held, without tile 1");

    // release
    bench.hold_reset(held, false);
    bench.set_rst_n(held, true);
    const uint64_t release = bench.now_ps();
    read_at_reset_exit(bench, ctx, held, "release");
    c.model.reset(held);
    if (!request_reaches_primary(bench, ctx, held, release, "release")) return;
    if (!wait_ready(bench, ctx, kBootWait, "release")) return;
    check_ring(bench, ctx, c.model, "release");
    check_errors(bench, ctx);
}
