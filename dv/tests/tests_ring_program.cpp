// ============================================================================
// tests_ring_program.cpp : programming of the shared fuse array over the ring
// ============================================================================
#include <algorithm>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <set>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "../model/ring_model.h"
#include "Vsmb_top.h"
#include "apb_checked.h"
#include "repair_util.h"
#include "ring.h"
#include "runner.h"

namespace {

constexpr uint64_t kUs         = 1000000;     // ps
constexpr uint64_t kBootWait   = 400 * kUs;
constexpr uint64_t kProgWait   = 2000 * kUs;
constexpr uint64_t kQuiet      = 10 * kUs;
constexpr int kRowBits         = 3;
// long enough that both requests reach the primary before its boot frame,
// as the model takes it
constexpr int kFuseLatency     = 16;
constexpr int kPulse           = 12;

// bits 8 and 1 of a status word's record count
constexpr int kCountBit8 = 8;
constexpr int kCountBit1 = 1;
// the upper kind bit, which turns a control word into a frame word
constexpr int kKindBit = 33;
// FUSE_STATUS.WORDS_HI in bits 15:13
constexpr int kWordsHiShift = 13;

using FaultFn = std::function<void(Tb&, int)>;

// ----------------------------------------------------------------------------
// Faults
// ----------------------------------------------------------------------------
// Fields differ from tile to tile, so a record taken from the wrong tile
// shows. Instances 0 to 3 are shape A and 4 and 5 shape B.
void faults_three(Tb& tb, int pos) {
    const int b0 = tb.first_of(Shape::B);
    fault_row(tb.mem(0), 2 + pos, {4, 30});
    fault_column(tb.mem(2), 11 + pos, {1, 5, 6}, 1);
    tb.mem(b0).add_fault(stuck_main(tb.mem(b0), uint32_t(3 + pos) << 2, 40 + pos, 1));
}

void faults_two(Tb& tb, int pos) {
    const int b0 = tb.first_of(Shape::B);
    fault_row(tb.mem(1), 4 + pos, {7, 50});
    tb.mem(b0).add_fault(stuck_main(tb.mem(b0), uint32_t(1 + pos) << 2 | 2u, 90 + pos, 0));
}

// one failing cell or line in every repairable instance
void faults_every_instance(Tb& tb, int pos) {
    faults_three(tb, pos);
    const int b1 = tb.first_of(Shape::B) + 1;
    tb.mem(1).add_fault(stuck_main(tb.mem(1), uint32_t(6) << 3 | uint32_t(pos), 17 + pos, 1));
    fault_column(tb.mem(3), 60 - pos, {0, 3, 7}, 2);
    tb.mem(b1).add_fault(stuck_main(tb.mem(b1), uint32_t(5) << 2 | 3u, 101 + pos, 0));
}

// ----------------------------------------------------------------------------
// Ring under test
// ----------------------------------------------------------------------------
// The ring, its model and the RA expectation of every tile. A tile's
// captured fields are its RA result, which a PROGRAM takes from its slices.
struct ProgramRing {
    explicit ProgramRing(const RingOptions& options) : bench(options), model(bench.layout(), specs()) {
        for (int pos = 0; pos < bench.size(); ++pos) expect.push_back(std::make_unique<RaExpect>(bench.tile(pos)));
    }

    std::vector<ring::TileSpec> specs() {
        std::vector<ring::TileSpec> out;
        for (int pos = 0; pos < bench.size(); ++pos)
            out.push_back(ring::TileSpec{bench.options(pos).role, bench.options(pos).tile_id});
        return out;
    }

    int primary() const { return bench.primary(); }
    Tb& primary_tile() { return bench.tile(bench.primary()); }
    int link_into(int pos) const { return (pos + bench.size() - 1) % bench.size(); }
    // bit of every secondary's tile number
    uint16_t secondary_tiles() const {
        uint16_t tiles = 0;
        for (int pos = 0; pos < bench.size(); ++pos)
            if (ring::role_of(bench.options(pos).role) == ring::Role::Secondary)
                tiles |= uint16_t(1u << bench.options(pos).tile_id);
        return tiles;
    }

    Ring bench;
    ring::RingModel model;
    std::vector<std::unique_ptr<RaExpect>> expect;
    std::map<int, std::vector<RepairFields>> captured;
    uint32_t idle_status = 0;                // FUSE_STATUS as the programming ended
};

size_t transfer_count(const Ring& bench) {
    size_t count = 0;
    for (int link = 0; link < bench.size(); ++link) count += bench.transfers(link).size();
    return count;
}

// runs until no link word moves for kQuiet
bool settle(Ring& bench, uint64_t max_ps) {
    const uint64_t end = bench.now_ps() + max_ps;
    for (;;) {
        const size_t before = transfer_count(bench);
        bench.run_ps(kQuiet);
        if (transfer_count(bench) == before) return true;
        if (bench.now_ps() >= end) return false;
    }
}

void check_errors(Ring& bench, TestCtx& ctx) {
    for (const std::string& e : bench.errors()) ctx.fail("ring harness: %s", e.c_str());
}

// repair pins of every tile against the model
void check_pins_all(ProgramRing& r, TestCtx& ctx, const char* when) {
    for (int pos = 0; pos < r.bench.size(); ++pos) {
        const ring::TileExpect& want = r.model.tile(pos);
        if (want.in_reset) continue;
        const std::string where = std::string(when) + ", tile " + std::to_string(pos);
        ctx.check(r.bench.ready(pos) == want.ready, "%s: repair_ready %d, model %d", where.c_str(),
                  int(r.bench.ready(pos)), int(want.ready));
        check_pins(r.bench.tile(pos), ctx, want.fields, where.c_str());
    }
}

// every tile out of reset together, except those held, from the primary's
// array as it stands
bool boot(ProgramRing& r, TestCtx& ctx, const char* when) {
    Tb& p = r.primary_tile();
    p.fuse().set_latency(kFuseLatency);
    p.fuse().set_min_pulse(kPulse);
    r.model.set_array(r.primary(), p.fuse().words(0, kFuseWords));
    r.model.boot();
    r.bench.reset_all();
    const bool ready = r.bench.run_until([&]() { return r.bench.all_ready(); }, kBootWait);
    ctx.check(ready, "%s: a tile did not raise repair_ready", when);
    ctx.check(settle(r.bench, kBootWait), "%s: link words still moving", when);
    check_pins_all(r, ctx, when);
    for (int pos = 0; pos < r.bench.size(); ++pos) r.expect[size_t(pos)]->clear_all(r.bench.tile(pos));
    apb_write_ok(p, ctx, SMB_FUSE_PULSE, kPulse, "FUSE_PULSE");
    return ready;
}

// faults, then March C+ over every repairable instance with the RA result
// checked against the model
bool faulty_run(ProgramRing& r, TestCtx& ctx, int pos, const FaultFn& faults) {
    Tb& tb = r.bench.tile(pos);
    faults(tb, pos);
    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    const std::string when = "tile " + std::to_string(pos) + " March C+";
    if (!checked_repair_run(tb, ctx, *r.expect[size_t(pos)], run, false, when.c_str())) return false;
    r.captured[pos] = r.expect[size_t(pos)]->fields();
    return true;
}

bool faulty_runs(ProgramRing& r, TestCtx& ctx, const FaultFn& faults) {
    for (int pos = 0; pos < r.bench.size(); ++pos)
        if (!faulty_run(r, ctx, pos, faults)) return false;
    return true;
}

uint32_t fuse_status(ProgramRing& r, TestCtx& ctx) {
    return apb_read_ok(r.primary_tile(), ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
}

bool wait_fuse_idle(ProgramRing& r, TestCtx& ctx, const char* when) {
    const uint64_t end = r.bench.now_ps() + kProgWait;
    while (r.bench.now_ps() < end) {
        r.idle_status = fuse_status(r, ctx);
        if (!(r.idle_status & SMB_FST_BUSY)) return true;
    }
    ctx.fail("%s: FUSE_STATUS.BUSY still set after %llu us", when, (unsigned long long)(kProgWait / kUs));
    return false;
}

// FUSE_TILES, then FUSE_CMD.PROGRAM on the primary, until it is done and the
// ring is quiet again
bool program(ProgramRing& r, TestCtx& ctx, uint16_t tiles, const char* when) {
    Tb& p = r.primary_tile();
    apb_write_ok(p, ctx, SMB_FUSE_TILES, tiles, "FUSE_TILES");
    r.bench.clear_transfers();
    p.fuse().clear_activity();
    bool err = false;
    p.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    if (!ctx.check(!err, "%s: PROGRAM refused", when)) return false;
    if (!wait_fuse_idle(r, ctx, when)) return false;
    return ctx.check(settle(r.bench, kBootWait), "%s: link words still moving after the programming", when);
}

ring::ProgramExpect model_program(ProgramRing& r, uint16_t tiles, const std::set<int>& not_ready = {},
                                  std::optional<int> late_error = std::nullopt) {
    ring::ProgramRequest request;
    request.fuse_tiles = tiles;
    request.captured = r.captured;
    request.not_ready = not_ready;
    request.late_error = late_error;
    return r.model.program(r.primary(), request);
}

std::vector<uint64_t> words_seen(const Ring& bench, int link) {
    std::vector<uint64_t> words;
    for (const Ring::Transfer& t : bench.transfers(link)) words.push_back(t.seen);
    return words;
}

std::string link_words_text(const std::vector<uint64_t>& words, size_t from) {
    std::string text;
    for (size_t k = from; k < words.size() && k < from + 8; ++k) text += (k > from ? " " : "") + ring::word_text(words[k]);
    return text.empty() ? "none" : text;
}

// ----------------------------------------------------------------------------
// Checks of one programming
// ----------------------------------------------------------------------------
// FUSE_STATUS as the programming ended, the array and the words that came
// back to the primary. A broadcast after the programming clears LINK_ERR, so
// the status is the one read as BUSY fell. A failure in the checks of the
// poll writes no fuse word. The word count of a failure after them depends
// on where the run stopped, so it is left out.
void check_program(ProgramRing& r, TestCtx& ctx, const ring::ProgramExpect& want, const char* when,
                   bool late = false, bool broadcast_after = false) {
    const uint32_t status = r.idle_status;
    ctx.check(!(status & SMB_FST_BUSY), "%s: FUSE_STATUS.BUSY set", when);
    ctx.check(((status & SMB_FST_PROG_DONE) != 0) == want.prog_done, "%s: PROG_DONE %d, model %d", when,
              int((status & SMB_FST_PROG_DONE) != 0), int(want.prog_done));
    ctx.check(!(status & SMB_FST_VERIFY_ERR), "%s: VERIFY_ERR set", when);
    ctx.check(int(SMB_FST_PROG_ERR(status)) == want.prog_err, "%s: PROG_ERR %u, model %d", when,
              SMB_FST_PROG_ERR(status), want.prog_err);
    if (!broadcast_after)
        ctx.check(((status & SMB_FST_LINK_ERR) != 0) == want.link_err, "%s: LINK_ERR %d, model %d", when,
                  int((status & SMB_FST_LINK_ERR) != 0), int(want.link_err));
    if (!late)
        ctx.check(int(SMB_FST_WORDS(status)) == want.words, "%s: FUSE_STATUS.WORDS %u, model %d", when,
                  SMB_FST_WORDS(status), want.words);

    FuseModel& fuse = r.primary_tile().fuse();
    if (want.header_written) {
        const std::vector<uint32_t> burnt = fuse.words(0, int(want.image.size()));
        ctx.check(burnt == want.image, "%s: fuse array %s, model image %s", when, words_text(burnt).c_str(),
                  words_text(want.image).c_str());
        for (int w = int(want.image.size()); w < kFuseWords; ++w)
            if (!ctx.check(fuse.word(w) == 0, "%s: fuse word %d is 0x%08x past the image", when, w, fuse.word(w)))
                break;
    } else if (!late) {
        ctx.check(fuse.is_blank() && fuse.strobe_count() == 0, "%s: %llu strobes, array blank %d", when,
                  (unsigned long long)fuse.strobe_count(), int(fuse.is_blank()));
    } else {
        ctx.check(fuse.word(0) == 0, "%s: header 0x%08x written", when, fuse.word(0));
        for (int k = 1; k <= 2 * want.own_records && k < int(want.image.size()); ++k)
            if (!ctx.check(fuse.word(k) == want.image[size_t(k)], "%s: own record word %d is 0x%08x, model 0x%08x",
                           when, k, fuse.word(k), want.image[size_t(k)]))
                break;
    }

    // status words and the poll, then after a success the records and the
    // collect word
    const int p = r.primary();
    const std::vector<uint64_t> back = words_seen(r.bench, r.link_into(p));
    std::vector<uint64_t> expected = want.poll_words;
    if (want.prog_done) expected.insert(expected.end(), want.collect_words.begin(), want.collect_words.end());
    ctx.check(back.size() >= expected.size() && std::equal(expected.begin(), expected.end(), back.begin()),
              "%s: %zu words back at the primary (%s), model %zu (%s)", when, back.size(),
              link_words_text(back, 0).c_str(), expected.size(), link_words_text(expected, 0).c_str());
    const std::vector<uint64_t> sent = words_seen(r.bench, p);
    const uint64_t poll = ring::ctrl_word(ring::kPoll, r.bench.options(p).tile_id);
    ctx.check(!sent.empty() && sent.front() == poll, "%s: the primary's first word %s, expected %s", when,
              link_words_text(sent, 0).c_str(), ring::word_text(poll).c_str());
    const uint64_t release = ring::ctrl_word(ring::kRelease, r.bench.options(p).tile_id);
    const bool released = std::find(sent.begin(), sent.end(), release) != sent.end();
    ctx.check(released == (want.prog_err != 0), "%s: RELEASE sent %d after PROG_ERR %d", when, int(released),
              want.prog_err);
}

// FUSE_LINK.LOCKED of every secondary that is out of reset
void check_unlocked(ProgramRing& r, TestCtx& ctx, const char* when) {
    for (int pos = 0; pos < r.bench.size(); ++pos) {
        if (ring::role_of(r.bench.options(pos).role) != ring::Role::Secondary || !r.bench.rst_n(pos)) continue;
        const uint32_t link = apb_read_ok(r.bench.tile(pos), ctx, SMB_FUSE_LINK, "FUSE_LINK");
        ctx.check(!(link & SMB_FLK_LOCKED), "%s: tile %d still locked (FUSE_LINK 0x%08x)", when, pos, link);
    }
}

// A reset of every tile loads the programmed image, and every repair
// register then holds the tile's RA result from before the programming.
void check_reboot(ProgramRing& r, TestCtx& ctx, const char* when) {
    if (!boot(r, ctx, when)) return;
    for (int pos = 0; pos < r.bench.size(); ++pos) {
        if (r.model.tile(pos).in_reset) continue;
        auto it = r.captured.find(pos);
        const std::vector<RepairFields> want =
            it == r.captured.end() ? std::vector<RepairFields>(size_t(r.bench.layout().repairable())) : it->second;
        std::vector<RepairFields> canonical;
        for (const RepairFields& f : want) canonical.push_back(f.canonical());
        const std::string where = std::string(when) + ", tile " + std::to_string(pos) + " against its RA result";
        check_pins(r.bench.tile(pos), ctx, canonical, where.c_str());
    }
}

// The checks of the poll ended the programming: nothing was written, every
// secondary is unlocked and a new PROGRAM is accepted at once.
void check_step_two_failure(ProgramRing& r, TestCtx& ctx, int code, const char* when,
                            const std::set<int>& not_ready = {}) {
    const uint16_t tiles = uint16_t(apb_read_ok(r.primary_tile(), ctx, SMB_FUSE_TILES, "FUSE_TILES"));
    const ring::ProgramExpect want = model_program(r, tiles, not_ready);
    ctx.check(want.prog_err == code, "%s: the model ends with PROG_ERR %d, the case needs %d", when, want.prog_err,
              code);
    check_program(r, ctx, want, when);
    check_unlocked(r, ctx, when);
}

// ----------------------------------------------------------------------------
// Rings
// ----------------------------------------------------------------------------
RingOptions ring_ids(uint64_t seed, int first, int second) {
    RingOptions options = ring_standard(seed);
    options.tiles[1].tile_id = first;
    options.tiles[2].tile_id = second;
    return options;
}

}  // namespace

// ============================================================================
// Programming
// ============================================================================
// Every tile runs March C+ with faults, the primary programs the RA results
// of all three, and after a reset of every tile the repair registers hold
// them. FUSE_TILES also names the primary itself, whose bit is ignored.
SMB_TEST(ring_program_march_results, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_three)) return;

    const uint16_t tiles = uint16_t(r.secondary_tiles() | 1u);
    if (!program(r, ctx, tiles, "programming")) return;
    const ring::ProgramExpect want = model_program(r, tiles);
    ctx.check(want.prog_done && want.own_records == 3, "model: done %d with %d own records", int(want.prog_done),
              want.own_records);
    check_program(r, ctx, want, "programming");
    check_unlocked(r, ctx, "after the programming");
    for (int pos = 0; pos < r.bench.size(); ++pos)
        check_ra(r.bench.tile(pos), ctx, *r.expect[size_t(pos)],
                 ("tile " + std::to_string(pos) + " after the programming").c_str());

    bool err = false;
    r.primary_tile().apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "a second PROGRAM over the new image accepted");

    check_reboot(r, ctx, "reset of every tile");
    const uint32_t status = fuse_status(r, ctx);
    ctx.check(int(SMB_FST_RECORDS(status)) == 3 && (status & SMB_FST_IMAGE), "primary FUSE_STATUS 0x%08x after the reset",
              status);
    check_errors(r.bench, ctx);
}

// Every repairable instance of every tile needs a record: 18 records and 38
// words, the largest image a ring of three reduced tiles can make.
SMB_TEST(ring_program_words_read_back, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_every_instance)) return;

    const uint16_t tiles = r.secondary_tiles();
    if (!program(r, ctx, tiles, "programming")) return;
    const ring::ProgramExpect want = model_program(r, tiles);
    ctx.check(want.words == 38, "model: %d words, the case needs every instance of three tiles", want.words);
    check_program(r, ctx, want, "programming");
    check_reboot(r, ctx, "reset of every tile");
    check_errors(r.bench, ctx);
}

// A ring of three reduced tiles cannot pass 255 words: it has six
// repairable instances per tile, so at most 18 records and 38 words, and
// even sixteen tiles give 96 records and 194 words. A ring of four full
// tiles with a failing cell in each of their 40 repairable instances makes
// 160 records and 322 words, which needs the upper bits of
// FUSE_STATUS.WORDS.
SMB_TEST(ring_program_words_over_255, CFG_FULL) {
    RingOptions options = ring_standard(ctx.seed);
    options.tiles.push_back({2, 3, 3752, 300});
    ProgramRing r(options);
    if (!boot(r, ctx, "chip boot")) return;
    const FaultFn every_instance = [](Tb& tb, int pos) {
        for (int inst = 0; inst < num_repairable(tb); ++inst) {
            MacroModel& mem = tb.mem(inst);
            const uint32_t row = uint32_t(inst + pos) % 8;
            const uint32_t col = uint32_t(inst) % (tb.shape_of(inst) == Shape::A ? 8 : 4);
            const int col_bits = tb.shape_of(inst) == Shape::A ? 3 : 2;
            mem.add_fault(stuck_main(mem, row << col_bits | col, (5 * inst + pos) % mem.data_w(), inst & 1));
        }
    };
    if (!faulty_runs(r, ctx, every_instance)) return;

    const uint16_t tiles = r.secondary_tiles();
    if (!program(r, ctx, tiles, "programming")) return;
    const ring::ProgramExpect want = model_program(r, tiles);
    ctx.check(want.words > 255, "model: %d words, the case needs more than 255", want.words);
    check_program(r, ctx, want, "programming");
    const uint32_t status = fuse_status(r, ctx);
    ctx.check((status >> kWordsHiShift & 7u) == uint32_t(want.words) >> 8,
              "FUSE_STATUS 0x%08x: WORDS_HI %u, model %d", status, status >> kWordsHiShift & 7u,
              want.words >> 8);
    check_reboot(r, ctx, "reset of every tile");
    check_errors(r.bench, ctx);
}

// ============================================================================
// Failed checks of the poll
// ============================================================================
// Tile numbers 2 and then 1 along the ring.
SMB_TEST(ring_program_out_of_order, CFG_REDUCED) {
    ProgramRing r(ring_ids(ctx.seed, 2, 1));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;
    if (!program(r, ctx, r.secondary_tiles(), "out of order")) return;
    check_step_two_failure(r, ctx, SMB_PERR_TILES, "out of order");
    check_errors(r.bench, ctx);
}

SMB_TEST(ring_program_duplicate_tile, CFG_REDUCED) {
    ProgramRing r(ring_ids(ctx.seed, 1, 1));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;
    if (!program(r, ctx, r.secondary_tiles(), "two tiles 1")) return;
    check_step_two_failure(r, ctx, SMB_PERR_TILES, "two tiles 1");
    check_errors(r.bench, ctx);
}

// FUSE_TILES names tile 3, which is not on the ring, and then the second
// secondary is held in reset, so its bypass leaves its status out.
SMB_TEST(ring_program_missing_tile, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;

    if (!program(r, ctx, uint16_t(r.secondary_tiles() | 1u << 3), "tile 3 missing")) return;
    check_step_two_failure(r, ctx, SMB_PERR_TILES, "tile 3 missing");

    const int held = 2;
    r.bench.hold_reset(held, true);
    r.bench.set_rst_n(held, false);
    r.model.hold(held);
    r.bench.run_ps(kQuiet);
    if (!program(r, ctx, r.secondary_tiles(), "tile 2 held")) return;
    check_step_two_failure(r, ctx, SMB_PERR_TILES, "tile 2 held");

    // released, the tile reloads from the blank array
    r.bench.hold_reset(held, false);
    r.bench.set_rst_n(held, true);
    r.model.reset(held);
    ctx.check(r.bench.run_until([&]() { return r.bench.ready(held); }, kBootWait), "tile 2 not ready after release");
    settle(r.bench, kBootWait);
    check_unlocked(r, ctx, "tile 2 released");
    check_errors(r.bench, ctx);
}

// Bit 8 of every word into the primary is stuck at one after the boot, so
// each status word counts 256 records more and the total passes 511. With
// the bit free again, the next PROGRAM succeeds without a reset.
SMB_TEST(ring_program_too_large, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_three)) return;

    const int link = r.link_into(r.primary());
    r.bench.set_stuck_bit(link, kCountBit8, 1);
    r.model.set_link_fault(link, ring::LinkFault{kCountBit8, 1, false});
    if (!program(r, ctx, r.secondary_tiles(), "count bit 8 stuck")) return;
    check_step_two_failure(r, ctx, SMB_PERR_TOO_LARGE, "count bit 8 stuck");

    r.bench.set_stuck_bit(link, -1, 0);
    r.model.set_link_fault(link, ring::LinkFault{});
    const uint16_t tiles = r.secondary_tiles();
    if (!program(r, ctx, tiles, "retry")) return;
    check_program(r, ctx, model_program(r, tiles), "retry");
    check_reboot(r, ctx, "reset after the retry");
    check_errors(r.bench, ctx);
}

// ============================================================================
// Not ready
// ============================================================================
// The slow secondary runs a long group on its register files and is busy at
// every poll. The other one runs its repair group, and the second PROGRAM is
// timed so that the poll reaches it after its lanes ended and before
// mbist_done, while its slices make the final allocation. The delay comes
// from a first programming, whose poll finds it idle, and from a first run
// of the same group after RA_CMD.CLEAR. When both runs are over, a PROGRAM
// without a reset succeeds.
SMB_TEST(ring_program_not_ready, CFG_REDUCED) {
    RingOptions options = ring_standard(ctx.seed);
    options.apb_idle_max = 0;
    ProgramRing r(options);
    if (!boot(r, ctx, "chip boot")) return;
    const int p = r.primary(), busy = 1, late = 2;
    if (!faulty_run(r, ctx, p, faults_every_instance)) return;
    if (!faulty_run(r, ctx, busy, faults_three)) return;
    const uint16_t tiles = r.secondary_tiles();

    // long run of the busy tile, without its RA slices
    Tb& slow = r.bench.tile(busy);
    MarchRun long_run;
    long_run.plan = march_group(1, 1, march_members_of(slow, Shape::C), 0);
    long_run.plan.bg_count = 4;
    for (int k = 0; k < 4; ++k) long_run.plan.bg_kind[k] = k;
    march_program(slow, ctx, long_run.plan);
    march_invoke(slow, ctx, long_run);

    // first programming: poll delay to the late tile
    const uint64_t first_write = r.bench.now_ps();
    if (!program(r, ctx, tiles, "busy tile")) return;
    check_step_two_failure(r, ctx, SMB_PERR_NOT_READY, "busy tile", {busy});
    uint64_t poll_delay = 0;
    const uint64_t poll = ring::ctrl_word(ring::kPoll, r.bench.options(p).tile_id);
    for (const Ring::Transfer& t : r.bench.transfers(r.link_into(late)))
        if (t.seen == poll) poll_delay = t.req_ps - first_write;
    if (!ctx.check(poll_delay > 0, "the poll of the first programming did not reach tile %d", late)) return;

    // first run of the late tile: its lanes' end and done after the start
    Tb& late_tb = r.bench.tile(late);
    RaExpect& expect = *r.expect[size_t(late)];
    faults_every_instance(late_tb, late);
    MarchRun first;
    first.plan = repair_group(late_tb, kRowBits);
    if (!checked_repair_run(late_tb, ctx, expect, first, false, "late tile first run")) return;
    const uint64_t lanes_end = first.cmax - 1;
    const uint64_t done = late_tb.done_rise_cycle() - first.s;
    if (!ctx.check(done > lanes_end + kDoneDelay + 4, "late tile: done %llu cycles after the start, lanes end at %llu",
                   (unsigned long long)done, (unsigned long long)lanes_end))
        return;
    apb_write_ok(late_tb, ctx, SMB_RA_CMD, SMB_RA_CMD_CLEAR, "RA_CMD");
    expect.clear_all(late_tb);

    // second run, with the poll aimed at the middle of the allocation
    MarchRun second;
    second.plan = first.plan;
    march_program(late_tb, ctx, second.plan);
    march_invoke(late_tb, ctx, second);
    if (!march_wait_start(late_tb, ctx, second, 4000)) return;
    const uint64_t target_ps = r.bench.cycle_end_ps(late, second.s + (lanes_end + done - kDoneDelay) / 2);
    if (!ctx.check(target_ps > r.bench.now_ps() + poll_delay, "the allocation of tile %d comes too soon", late)) return;
    r.bench.run_ps(target_ps - poll_delay - r.bench.now_ps());
    const uint64_t second_write = r.bench.now_ps();
    if (!program(r, ctx, tiles, "busy and allocating tiles")) return;
    check_step_two_failure(r, ctx, SMB_PERR_NOT_READY, "busy and allocating tiles", {busy, late});

    uint64_t arrival = 0;
    for (const Ring::Transfer& t : r.bench.transfers(r.link_into(late)))
        if (t.seen == poll) arrival = t.req_ps;
    const uint64_t window_start = r.bench.cycle_end_ps(late, second.s + lanes_end);
    const uint64_t window_end = r.bench.cycle_end_ps(late, late_tb.done_rise_cycle() - kDoneDelay);
    ctx.note("poll %llu ps after the write, allocation from %llu to %llu ps after it",
             (unsigned long long)(arrival - second_write), (unsigned long long)(window_start - second_write),
             (unsigned long long)(window_end - second_write));
    ctx.check(arrival > window_start && arrival + 3 * r.bench.period_ps(late) < window_end,
              "the poll reached tile %d at %llu ps, outside its final allocation from %llu to %llu ps", late,
              (unsigned long long)arrival, (unsigned long long)window_start, (unsigned long long)window_end);
    ctx.check(late_tb.done_rise_cycle() - second.s == done, "the second run of tile %d ended %lld cycles later", late,
              (long long)(late_tb.done_rise_cycle() - second.s) - (long long)done);

    // both runs over, RA results as before
    if (!march_finish(late_tb, ctx, second, march_watchdog(second))) return;
    expect.feed_run(late_tb, second);
    check_ra(late_tb, ctx, expect, "late tile second run");
    r.captured[late] = expect.fields();
    if (!ctx.check(slow.run_until_done(march_watchdog(long_run)), "long run did not end")) return;
    slow.tick(4);

    if (!program(r, ctx, tiles, "retry")) return;
    const ring::ProgramExpect want = model_program(r, tiles);
    check_program(r, ctx, want, "retry");
    check_reboot(r, ctx, "reset after the retry");
    check_errors(r.bench, ctx);
}

// ============================================================================
// Failures after the poll
// ============================================================================
// The last secondary is reset once the poll is back at the primary, so the
// collect word finds it unlocked and it inserts an abort word. Its request
// is served by a broadcast after the programming, which clears LINK_ERR.
SMB_TEST(ring_program_abort, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_three)) return;
    const int p = r.primary(), victim = 2;
    Tb& primary = r.primary_tile();
    apb_write_ok(primary, ctx, SMB_FUSE_PULSE, 200, "FUSE_PULSE");

    const uint16_t tiles = r.secondary_tiles();
    apb_write_ok(primary, ctx, SMB_FUSE_TILES, tiles, "FUSE_TILES");
    r.bench.clear_transfers();
    primary.fuse().clear_activity();
    apb_write_ok(primary, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    const uint64_t poll = ring::ctrl_word(ring::kPoll, r.bench.options(p).tile_id);
    const bool back = r.bench.run_until(
        [&]() {
            for (const Ring::Transfer& t : r.bench.transfers(r.link_into(p)))
                if (t.seen == poll) return true;
            return false;
        },
        kBootWait);
    if (!ctx.check(back, "the poll did not come back")) return;
    r.bench.pulse_reset(victim, 3);
    if (!wait_fuse_idle(r, ctx, "abort")) return;
    ctx.check(settle(r.bench, kBootWait), "link words still moving after the abort");

    const ring::ProgramExpect want = model_program(r, tiles, {}, SMB_PERR_ABORT);
    const uint64_t abort = ring::ctrl_word(ring::kAbort, r.bench.options(victim).tile_id);
    const std::vector<uint64_t> seen = words_seen(r.bench, r.link_into(p));
    ctx.check(std::find(seen.begin(), seen.end(), abort) != seen.end(), "no ABORT of tile %d came back: %s", victim,
              link_words_text(seen, 0).c_str());
    check_program(r, ctx, want, "abort", true, true);
    check_unlocked(r, ctx, "after the abort");

    r.model.reset(victim);
    ctx.check(r.bench.run_until([&]() { return r.bench.ready(victim); }, kBootWait), "tile %d not ready", victim);
    settle(r.bench, kBootWait);
    check_pins_all(r, ctx, "after the reload of tile 2");
    const uint32_t link = apb_read_ok(primary, ctx, SMB_FUSE_LINK, "FUSE_LINK");
    const ring::TileExpect& want_primary = r.model.tile(p);
    ctx.check(!want_primary.frames || int(SMB_FLK_FRAMES(link)) == *want_primary.frames,
              "primary FUSE_LINK.FRAMES %u, model %d", SMB_FLK_FRAMES(link), want_primary.frames.value_or(-1));
    ctx.check(!(link & SMB_FLK_PENDING), "primary FUSE_LINK 0x%08x: request still pending", link);
    // the broadcast for the request clears LINK_ERR as it starts
    const uint32_t status = fuse_status(r, ctx);
    ctx.check(int(SMB_FST_PROG_ERR(status)) == SMB_PERR_ABORT && !(status & SMB_FST_LINK_ERR),
              "primary FUSE_STATUS 0x%08x after the broadcast", status);
    check_errors(r.bench, ctx);
}

// Bit 1 of every word into the primary is stuck at zero after the boot, so
// each secondary's status word counts no record for the two it inserts. The
// poll and the other control words keep that bit at zero.
SMB_TEST(ring_program_count, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;
    for (int pos = 0; pos < r.bench.size(); ++pos)
        if (!ctx.check(r.model.record_count(r.captured[pos]) == 2, "tile %d has %d records, the case needs 2", pos,
                       r.model.record_count(r.captured[pos])))
            return;

    const int link = r.link_into(r.primary());
    r.bench.set_stuck_bit(link, kCountBit1, 0);
    r.model.set_link_fault(link, ring::LinkFault{kCountBit1, 0, false});
    const uint16_t tiles = r.secondary_tiles();
    if (!program(r, ctx, tiles, "count bit 1 stuck")) return;
    check_program(r, ctx, model_program(r, tiles, {}, SMB_PERR_COUNT), "count bit 1 stuck", true);
    check_unlocked(r, ctx, "after the count mismatch");
    check_errors(r.bench, ctx);
}

// The upper kind bit of every word into the primary is stuck at zero after
// the boot, so the status words and the poll come back as frame words,
// which the primary drops. To it the link is cut, and its timer ends the
// programming after the no-progress limit.
SMB_TEST(ring_program_timeout, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;

    const int link = r.link_into(r.primary());
    r.bench.set_stuck_bit(link, kKindBit, 0);
    r.model.set_link_fault(link, ring::LinkFault{-1, 0, true});
    const uint16_t tiles = r.secondary_tiles();
    if (!program(r, ctx, tiles, "kind bit stuck")) return;
    const ring::ProgramExpect want = model_program(r, tiles);
    ctx.check(want.prog_err == SMB_PERR_TIMEOUT, "model: PROG_ERR %d", want.prog_err);
    check_program(r, ctx, want, "kind bit stuck");
    check_unlocked(r, ctx, "after the time-out");
    check_errors(r.bench, ctx);
}

// ============================================================================
// Refusals
// ============================================================================
SMB_TEST(ring_program_refused_on_secondary, CFG_REDUCED) {
    ProgramRing r(ring_standard(ctx.seed));
    if (!boot(r, ctx, "chip boot")) return;
    if (!faulty_runs(r, ctx, faults_two)) return;
    r.bench.clear_transfers();
    for (int pos = 0; pos < r.bench.size(); ++pos) {
        if (pos == r.primary()) continue;
        Tb& tb = r.bench.tile(pos);
        const uint32_t before = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        bool err = false;
        tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
        ctx.check(err, "PROGRAM on secondary %d accepted", pos);
        r.bench.run_ps(kQuiet);
        const uint32_t after = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        ctx.check(after == before, "tile %d FUSE_STATUS 0x%08x after a refused PROGRAM, 0x%08x before", pos, after,
                  before);
    }
    ctx.check(transfer_count(r.bench) == 0, "%zu link words after refused PROGRAM writes", transfer_count(r.bench));
    ctx.check(r.primary_tile().fuse().strobe_count() == 0, "fuse strobes after refused PROGRAM writes");
    check_unlocked(r, ctx, "refused PROGRAM");
    check_errors(r.bench, ctx);
}

// Both standalone codes refuse the link registers as an unmapped offset,
// and keep the release registers.
SMB_TEST(ring_link_registers_refused_standalone, CFG_REDUCED) {
    for (int role : {0, 3}) {
        tb.dut().fuse_role = uint8_t(role);
        tb.dut().tile_id = uint8_t(5);
        fuse_reset(tb);
        if (!ctx.check(wait_repair_ready(tb, 20000), "role %d: repair_ready low", role)) return;

        bool err = false;
        tb.apb_read(SMB_FUSE_TILES, &err);
        ctx.check(err, "role %d: FUSE_TILES read accepted", role);
        err = false;
        tb.apb_write(SMB_FUSE_TILES, 0x6, &err);
        ctx.check(err, "role %d: FUSE_TILES write accepted", role);
        err = false;
        tb.apb_read(SMB_FUSE_LINK, &err);
        ctx.check(err, "role %d: FUSE_LINK read accepted", role);
        err = false;
        tb.apb_write(SMB_FUSE_LINK, 0, &err);
        ctx.check(err, "role %d: FUSE_LINK write accepted", role);

        apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
        apb_write_ok(tb, ctx, SMB_FUSE_RETRY, 3, "FUSE_RETRY");
        ctx.check(apb_read_ok(tb, ctx, SMB_FUSE_RETRY, "FUSE_RETRY") == 3, "role %d: FUSE_RETRY not written", role);
        ctx.check(!tb.dut().m_link_req && !tb.dut().s_link_ack && !tb.dut().m_link_data,
                  "role %d: link outputs not zero", role);
    }
}

