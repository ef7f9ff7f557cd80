// ============================================================================
// tests_ring_boot.cpp : boot of several tiles from one broadcast image
// ============================================================================
#include <algorithm>
#include <map>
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

constexpr uint64_t kUs          = 1000000;     // ps
constexpr uint64_t kBootWait    = 400 * kUs;
constexpr uint64_t kGiveUpWait  = 3000 * kUs;
constexpr uint64_t kQuiet       = 40 * kUs;
constexpr int kFuseLatency      = 16;
constexpr int kRowBits          = 3;

// ----------------------------------------------------------------------------
// Images
// ----------------------------------------------------------------------------
std::map<int, std::vector<RepairFields>> ring_fields(const FuseLayout& layout, const std::vector<int>& tiles) {
    std::map<int, std::vector<RepairFields>> per_tile;
    for (int tile : tiles) per_tile[tile] = tile_fields(layout, tile);
    return per_tile;
}

// ----------------------------------------------------------------------------
// Ring set-up
// ----------------------------------------------------------------------------
std::vector<ring::TileSpec> specs_of(Ring& bench) {
    std::vector<ring::TileSpec> specs;
    for (int pos = 0; pos < bench.size(); ++pos)
        specs.push_back(ring::TileSpec{bench.options(pos).role, bench.options(pos).tile_id});
    return specs;
}

ring::RingModel model_of(Ring& bench, const std::vector<uint32_t>& image) {
    ring::RingModel model(bench.layout(), specs_of(bench));
    model.set_array(bench.primary(), image);
    return model;
}

void preload(Ring& bench, const std::vector<uint32_t>& image) {
    bench.fuse().blank();
    bench.fuse().preload(0, image);
    bench.fuse().set_latency(kFuseLatency);
}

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

bool wait_ready(Ring& bench, TestCtx& ctx, uint64_t max_ps, const char* when) {
    const bool ready = bench.run_until([&]() { return bench.all_ready(); }, max_ps);
    if (!ready)
        for (int pos = 0; pos < bench.size(); ++pos)
            ctx.check(bench.ready(pos) || !bench.rst_n(pos), "%s: tile %d repair_ready low after %llu us", when, pos,
                      (unsigned long long)(max_ps / kUs));
    ctx.check(settle(bench, max_ps), "%s: link words still moving after %llu us", when,
              (unsigned long long)(max_ps / kUs));
    return ready;
}

// every tile out of reset together, except those held
bool boot(Ring& bench, TestCtx& ctx, uint64_t max_ps = kBootWait) {
    bench.reset_all();
    return wait_ready(bench, ctx, max_ps, "chip boot");
}

// ----------------------------------------------------------------------------
// Checks against the model
// ----------------------------------------------------------------------------
template <class T>
void expect_field(TestCtx& ctx, const std::optional<T>& want, T seen, const char* when, int pos,
                  const char* name) {
    if (want)
        ctx.check(seen == *want, "%s: tile %d %s %lld, model %lld", when, pos, name, (long long)seen,
                  (long long)*want);
}

void check_tile(Ring& bench, TestCtx& ctx, const ring::RingModel& model, int pos, const char* when) {
    const ring::TileExpect& want = model.tile(pos);
    Tb& tb = bench.tile(pos);
    if (!ctx.check(want.known, "%s: the model cannot tell tile %d's outcome", when, pos)) return;
    if (want.in_reset) {
        ctx.check(!tb.dut().repair_ready, "%s: tile %d repair_ready high in reset", when, pos);
        return;
    }
    const std::string where = std::string(when) + ", tile " + std::to_string(pos);
    ctx.check(bool(tb.dut().repair_ready) == want.ready, "%s: repair_ready %d, model %d", where.c_str(),
              int(tb.dut().repair_ready), int(want.ready));
    ctx.check(bool(tb.dut().repair_error) == want.error, "%s: repair_error %d, model %d", where.c_str(),
              int(tb.dut().repair_error), int(want.error));
    check_pins(tb, ctx, want.fields, where.c_str());

    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check(((status & SMB_ST_REPAIR_READY) != 0) == want.ready && ((status & SMB_ST_REPAIR_ERROR) != 0) == want.error,
              "%s: STATUS 0x%08x, model REPAIR_READY %d REPAIR_ERROR %d", where.c_str(), status, int(want.ready),
              int(want.error));

    const uint32_t fuse = apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS");
    const char* w = where.c_str();
    expect_field(ctx, want.busy, (fuse & SMB_FST_BUSY) != 0, w, pos, "FUSE_STATUS.BUSY");
    expect_field(ctx, want.image, (fuse & SMB_FST_IMAGE) != 0, w, pos, "FUSE_STATUS.IMAGE");
    expect_field(ctx, want.boot_err, (fuse & SMB_FST_BOOT_ERR) != 0, w, pos, "FUSE_STATUS.BOOT_ERR");
    expect_field(ctx, want.link_err, (fuse & SMB_FST_LINK_ERR) != 0, w, pos, "FUSE_STATUS.LINK_ERR");
    expect_field(ctx, want.records, int(SMB_FST_RECORDS(fuse)), w, pos, "FUSE_STATUS.RECORDS");

    bool refused = false;
    const uint32_t link = tb.apb_read(SMB_FUSE_LINK, &refused);
    ctx.check(refused != want.link_regs, "%s: FUSE_LINK read %s", w, refused ? "refused" : "accepted");
    ctx.note("%s: FUSE_STATUS 0x%08x FUSE_LINK 0x%08x%s", w, fuse, link, refused ? " (refused)" : "");
    if (refused) return;
    expect_field(ctx, want.frames, int(SMB_FLK_FRAMES(link)), w, pos, "FUSE_LINK.FRAMES");
    ctx.check(int(SMB_FLK_FRAMES(link)) >= want.frames_at_least, "%s: FUSE_LINK.FRAMES %u, model at least %d", w,
              SMB_FLK_FRAMES(link), want.frames_at_least);
    expect_field(ctx, want.attempts, int(SMB_FLK_ATTEMPTS(link)), w, pos, "FUSE_LINK.ATTEMPTS");
    expect_field(ctx, want.waiting, (link & SMB_FLK_WAITING) != 0, w, pos, "FUSE_LINK.WAITING");
    expect_field(ctx, want.locked, (link & SMB_FLK_LOCKED) != 0, w, pos, "FUSE_LINK.LOCKED");
    expect_field(ctx, want.pending, (link & SMB_FLK_PENDING) != 0, w, pos, "FUSE_LINK.PENDING");
}

void check_ring(Ring& bench, TestCtx& ctx, const ring::RingModel& model, const char* when) {
    for (int pos = 0; pos < bench.size(); ++pos) check_tile(bench, ctx, model, pos, when);
}

void check_errors(Ring& bench, TestCtx& ctx) {
    for (const std::string& e : bench.errors()) ctx.fail("ring harness: %s", e.c_str());
}

// every word that crossed a link arrived as it was sent
void check_words_intact(Ring& bench, TestCtx& ctx, const char* when) {
    for (int link = 0; link < bench.size(); ++link)
        for (const Ring::Transfer& t : bench.transfers(link))
            if (!ctx.check(t.seen == t.sent, "%s: link %d word %s arrived as %s", when, link,
                           ring::word_text(t.sent).c_str(), ring::word_text(t.seen).c_str()))
                break;
}

// frame starts the primary sent on its output link
std::vector<size_t> frame_starts(const Ring& bench) {
    std::vector<size_t> starts;
    const std::vector<Ring::Transfer>& words = bench.transfers(bench.primary());
    for (size_t k = 0; k < words.size(); ++k)
        if (ring::frame_start(words[k].sent)) starts.push_back(k);
    return starts;
}

// the broadcast on the primary's output link against the model's frame
void check_broadcast(Ring& bench, TestCtx& ctx, const ring::RingModel& model, const char* when) {
    const std::vector<Ring::Transfer>& words = bench.transfers(bench.primary());
    const std::vector<size_t> starts = frame_starts(bench);
    if (!ctx.check(!starts.empty(), "%s: the primary sent no frame", when)) return;
    const std::vector<uint64_t> want = model.broadcast();
    for (size_t start : starts) {
        std::vector<uint64_t> seen;
        for (size_t k = start; k < words.size() && seen.size() < want.size(); ++k) seen.push_back(words[k].sent);
        ctx.check(seen == want, "%s: broadcast from word %zu differs from the model's %zu-word frame (first %s)", when,
                  start, want.size(), seen.empty() ? "none" : ring::word_text(seen[0]).c_str());
    }
}

// ----------------------------------------------------------------------------
// Ring under test
// ----------------------------------------------------------------------------
std::vector<uint32_t> three_tile_image(const FuseLayout& layout) {
    return fuse_encode_tiles(layout, ring_fields(layout, {0, 1, 2}));
}

void run_boot_case(TestCtx& ctx, const RingOptions& options, const std::vector<uint32_t>& image, const char* when,
                   uint64_t max_ps = kBootWait) {
    Ring bench(options);
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.boot();
    boot(bench, ctx, max_ps);
    check_ring(bench, ctx, model, when);
    check_broadcast(bench, ctx, model, when);
    check_errors(bench, ctx);
}

}  // namespace

// ============================================================================
// Model
// ============================================================================
SMB_TEST(ring_model_image_rules, CFG_REDUCED) {
    const FuseLayout layout{NUM_A, NUM_B};
    const std::vector<uint32_t> image = three_tile_image(layout);
    const FuseParsed parsed = fuse_parse(layout, image, FuseRules::MultiTile);
    ctx.check(parsed.check == FuseCheck::Valid, "three-tile image: %s", fuse_check_name(parsed.check));
    for (int tile = 0; tile < 3; ++tile) {
        const std::vector<RepairFields> want = tile_fields(layout, tile);
        const std::vector<RepairFields> seen = parsed.fields_of(layout, tile);
        for (size_t inst = 0; inst < want.size(); ++inst)
            ctx.check(seen[inst] == want[inst].canonical(), "tile %d instance %zu: %s", tile, inst,
                      seen[inst].text().c_str());
    }
    ctx.check(fuse_parse(layout, image, FuseRules::Standalone).check != FuseCheck::Valid,
              "a standalone tile accepts a three-tile image");
    const std::vector<uint32_t> tile_one = fuse_encode_tiles(layout, ring_fields(layout, {1}));
    ctx.check(fuse_parse(layout, tile_one, FuseRules::Standalone).check == FuseCheck::BadReserved,
              "a standalone tile accepts a tile field");

    // a release image is a valid one-tile image of tile 0
    const std::vector<uint32_t> release = fuse_encode(layout, tile_fields(layout, 0));
    ctx.check(fuse_parse(layout, release, FuseRules::MultiTile).check == FuseCheck::Valid, "release image rejected");

    // tiles descending, an instance repeated within a tile, a reserved bit 30
    std::vector<TileRecord> records = fuse_tile_records(layout, ring_fields(layout, {2, 1}));
    std::swap(records.front(), records.back());
    ctx.check(fuse_parse(layout, fuse_encode_tiles(records), FuseRules::MultiTile).check == FuseCheck::BadOrder,
              "descending tiles accepted");
    records = {{1, 2, repair(1, -1, -1, -1)}, {1, 2, repair(2, -1, -1, -1)}};
    ctx.check(fuse_parse(layout, fuse_encode_tiles(records), FuseRules::MultiTile).check == FuseCheck::BadOrder,
              "repeated instance accepted");
    records = {{1, 2, repair(1, -1, -1, -1)}, {2, 2, repair(2, -1, -1, -1)}};
    std::vector<uint32_t> words = fuse_encode_tiles(records);
    ctx.check(fuse_parse(layout, words, FuseRules::MultiTile).check == FuseCheck::Valid,
              "one instance on two tiles rejected");
    words[3] |= 1u << 30;
    words.back() = fuse_check_word(words, 2);
    ctx.check(fuse_parse(layout, words, FuseRules::MultiTile).check == FuseCheck::BadReserved,
              "record bit 30 accepted");

    // count of 9 bits: the largest image of the reduced build
    std::vector<int> all_tiles;
    for (int tile = 0; tile < 16; ++tile) all_tiles.push_back(tile);
    std::map<int, std::vector<RepairFields>> full;
    for (int tile : all_tiles) full[tile] = std::vector<RepairFields>(size_t(layout.repairable()), repair(1, -1, -1, -1));
    const std::vector<uint32_t> largest = fuse_encode_tiles(layout, full);
    const FuseParsed big = fuse_parse(layout, largest, FuseRules::MultiTile);
    ctx.check(big.check == FuseCheck::Valid && big.count == 16 * layout.repairable(), "largest image: %s, %d records",
              fuse_check_name(big.check), big.count);
    ctx.check(fuse_image_words(largest[0]) == int(largest.size()), "word count of the largest image");

    // the frame through a stuck bit, and the returned-frame comparison
    ring::RingModel model(layout, {{1, 0}, {2, 1}, {2, 2}});
    model.set_array(0, image);
    model.set_link_fault(1, ring::LinkFault{12, 1, false});
    model.boot();
    ctx.check(!model.tile(1).error && model.tile(2).error && model.tile(2).attempts == 4,
              "stuck header bit: tile 1 error %d, tile 2 error %d", int(model.tile(1).error),
              int(model.tile(2).error));
}

// ============================================================================
// Boot
// ============================================================================
// Standalone tiles on the ring's clocks boot from arrays of their own, keep
// their link outputs at zero and refuse the link registers.
SMB_TEST(ring_boot_standalone_tiles, CFG_REDUCED) {
    RingOptions options = ring_standard(ctx.seed);
    options.tiles[0].role = 0;
    options.tiles[1].role = 3;
    options.tiles[2].role = 0;
    Ring bench(options);
    const FuseLayout layout = bench.layout();
    ring::RingModel model(layout, specs_of(bench));
    std::vector<std::vector<uint32_t>> images = {fuse_encode(layout, tile_fields(layout, 0)), {},
                                                 fuse_encode(layout, tile_fields(layout, 2))};
    images[2][1] ^= 1u << 26;
    images[2].back() = fuse_check_word(images[2], int(images[2].size() / 2) - 1);
    for (int pos = 0; pos < bench.size(); ++pos) {
        bench.tile(pos).fuse().blank();
        bench.tile(pos).fuse().preload(0, images[size_t(pos)]);
        model.set_array(pos, images[size_t(pos)]);
    }
    model.boot();
    ctx.check(!model.tile(0).error && !model.tile(1).error && model.tile(2).error,
              "the model reads the images as error %d %d %d", int(model.tile(0).error), int(model.tile(1).error),
              int(model.tile(2).error));
    boot(bench, ctx);
    check_ring(bench, ctx, model, "standalone tiles");
    ctx.check(transfer_count(bench) == 0, "%zu words crossed the links of standalone tiles", transfer_count(bench));
    check_errors(bench, ctx);
}

SMB_TEST(ring_boot_multi_tile_image, CFG_REDUCED) {
    const RingOptions options = ring_standard(ctx.seed);
    const FuseLayout layout{NUM_A, NUM_B};
    // tile 5 is not on the ring, and its records only take room
    const std::vector<uint32_t> image = fuse_encode_tiles(layout, ring_fields(layout, {0, 1, 2, 5}));
    run_boot_case(ctx, options, image, "multi-tile image");
}

SMB_TEST(ring_boot_blank_image, CFG_REDUCED) {
    run_boot_case(ctx, ring_standard(ctx.seed), {}, "blank array");
}

SMB_TEST(ring_boot_invalid_check_word, CFG_REDUCED) {
    const FuseLayout layout{NUM_A, NUM_B};
    std::vector<uint32_t> image = three_tile_image(layout);
    image.back() ^= 1u << 7;
    run_boot_case(ctx, ring_standard(ctx.seed), image, "bad check word");
}

// valid for each tile alone, but the records of tile 2 come before tile 1
SMB_TEST(ring_boot_invalid_tile_order, CFG_REDUCED) {
    const FuseLayout layout{NUM_A, NUM_B};
    std::vector<TileRecord> records = fuse_tile_records(layout, ring_fields(layout, {0, 2}));
    for (const TileRecord& r : fuse_tile_records(layout, ring_fields(layout, {1}))) records.push_back(r);
    run_boot_case(ctx, ring_standard(ctx.seed), fuse_encode_tiles(records), "tiles out of order");
}

SMB_TEST(ring_boot_release_image, CFG_REDUCED) {
    const FuseLayout layout{NUM_A, NUM_B};
    run_boot_case(ctx, ring_standard(ctx.seed), fuse_encode(layout, tile_fields(layout, 0)), "release image");
}

// Records of every tile number, the most the reduced build's instances
// allow in ascending order (16 x 6 records, 194 words).
SMB_TEST(ring_boot_largest_image, CFG_REDUCED) {
    const FuseLayout layout{NUM_A, NUM_B};
    std::vector<int> tiles;
    for (int tile = 0; tile < 16; ++tile) tiles.push_back(tile);
    std::map<int, std::vector<RepairFields>> per_tile = ring_fields(layout, tiles);
    for (auto& entry : per_tile)
        for (int inst = 0; inst < layout.repairable(); ++inst)
            if (!entry.second[size_t(inst)].any()) entry.second[size_t(inst)] = repair(-1, -1, inst, -1);
    const std::vector<uint32_t> image = fuse_encode_tiles(layout, per_tile);
    ctx.check(image.size() == 194, "largest image has %zu words", image.size());
    run_boot_case(ctx, ring_standard(ctx.seed), image, "largest image");
}

// One chip boot, one broadcast: the requests of both secondaries reach the
// primary before it sends the first word of its frame.
SMB_TEST(ring_boot_one_broadcast, CFG_REDUCED) {
    Ring bench(ring_standard(ctx.seed));
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.assume_requests_first(true);
    model.boot();
    boot(bench, ctx);

    const int p = bench.primary();
    const std::vector<size_t> starts = frame_starts(bench);
    ctx.check(starts.size() == 1, "%zu frames left the primary, expected 1", starts.size());
    if (!starts.empty()) {
        const uint64_t first = bench.transfers(p)[starts[0]].req_ps;
        std::vector<int> requests;
        for (const Ring::Transfer& t : bench.transfers((p + bench.size() - 1) % bench.size()))
            if (ring::word_kind(t.seen) == ring::kCtrl && ring::ctrl_op(t.seen) == ring::kRequest) {
                requests.push_back(ring::ctrl_tile(t.seen));
                ctx.check(t.req_ps < first, "REQUEST of tile %d reached the primary at %llu ps, after its frame at %llu ps",
                          ring::ctrl_tile(t.seen), (unsigned long long)t.req_ps, (unsigned long long)first);
            }
        std::sort(requests.begin(), requests.end());
        ctx.check(requests == std::vector<int>({1, 2}), "%zu REQUEST words reached the primary, expected tiles 1 and 2",
                  requests.size());
    }
    check_ring(bench, ctx, model, "one broadcast");
    check_broadcast(bench, ctx, model, "one broadcast");
    check_words_intact(bench, ctx, "one broadcast");
    check_errors(bench, ctx);
}

// Data of every link arrives one sender period less 100 ps after the
// request, the largest lag the routing may add. A sender loads the data one
// of its cycles ahead of the request, so the data is delayed by two periods
// less 100 ps. The ring has a 4:1 ratio in both directions: primary to the
// slow secondary, and the slow secondary to a fast one.
SMB_TEST(ring_boot_data_skew, CFG_REDUCED) {
    RingOptions options = ring_standard(ctx.seed);
    options.tiles[2].period_ps = 1901;
    Ring bench(options);
    // the largest data delay of section 24.2: one period of the sender and two
    // of the receiver, less 100 ps
    for (int link = 0; link < bench.size(); ++link)
        bench.set_data_skew(link, bench.period_ps(link) + 2 * bench.period_ps((link + 1) % bench.size()) - 100);
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.boot();
    boot(bench, ctx);
    check_ring(bench, ctx, model, "data skew");
    check_broadcast(bench, ctx, model, "data skew");
    check_words_intact(bench, ctx, "data skew");
    check_errors(bench, ctx);
}

// Data bit 12 of the link into the last secondary is stuck at one, which
// sets a reserved header bit of every frame behind it. That tile fails four
// attempts and gives up, and the primary sees its frame come back changed.
SMB_TEST(ring_boot_stuck_data_bit, CFG_REDUCED) {
    Ring bench(ring_standard(ctx.seed));
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    const int link = 1;
    bench.set_stuck_bit(link, 12, 1);
    ring::RingModel model = model_of(bench, image);
    model.set_link_fault(link, ring::LinkFault{12, 1, false});
    model.boot();
    ctx.check(model.tile(2).error && model.tile(2).attempts == 4, "the model does not give up behind the stuck bit");
    boot(bench, ctx, kGiveUpWait);
    check_ring(bench, ctx, model, "stuck data bit");
    check_broadcast(bench, ctx, model, "stuck data bit");
    check_errors(bench, ctx);
}

// The first secondary is held in reset through the chip boot and bypassed.
// The second one boots through it, reloads after a reset of its own, and the
// first one loads when it is released.
SMB_TEST(ring_boot_secondary_held, CFG_REDUCED) {
    Ring bench(ring_standard(ctx.seed));
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.hold(1);
    model.boot();
    bench.hold_reset(1, true);
    boot(bench, ctx);
    check_ring(bench, ctx, model, "tile 1 held");

    bench.pulse_reset(2, 3);
    model.reset(2);
    wait_ready(bench, ctx, kBootWait, "tile 2 reset");
    check_ring(bench, ctx, model, "tile 2 reset through the bypass");

    bench.hold_reset(1, false);
    bench.set_rst_n(1, true);
    model.reset(1);
    wait_ready(bench, ctx, kBootWait, "tile 1 released");
    check_ring(bench, ctx, model, "tile 1 released");
    check_errors(bench, ctx);
}

// After the boot every tile runs March C+ with faults and applies its RA
// result as soft repair, then runs again with a new fault so that its RA
// state is not clean. A reset of one secondary reloads it from the image
// and leaves the pins and RA registers of the others as they were.
SMB_TEST(ring_boot_secondary_reset_alone, CFG_REDUCED) {
    Ring bench(ring_standard(ctx.seed));
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.boot();
    if (!boot(bench, ctx)) return;
    check_ring(bench, ctx, model, "boot");

    std::vector<RaExpect> expect;
    for (int pos = 0; pos < bench.size(); ++pos) {
        Tb& tb = bench.tile(pos);
        const int b0 = tb.first_of(Shape::B);
        fault_row(tb.mem(1), 2 + pos, {4, 30});
        fault_column(tb.mem(2), 11 + pos, {1, 5, 6}, 1);
        tb.mem(b0).add_fault(stuck_main(tb.mem(b0), uint32_t(3 + pos) << 2, 40 + pos, 1));
        expect.emplace_back(tb);
        expect.back().clear_all(tb);

        MarchRun run;
        run.plan = repair_group(tb, kRowBits);
        const std::string when = "tile " + std::to_string(pos) + " first March C+";
        if (!checked_repair_run(tb, ctx, expect.back(), run, false, when.c_str())) return;
        const std::vector<RepairFields> applied = expect.back().fields();
        apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
        tb.tick(4);
        model.soft_repair(pos, applied);
        check_pins(tb, ctx, applied, ("tile " + std::to_string(pos) + " after APPLY").c_str());
        expect.back().clear_all(tb);

        tb.mem(3).add_fault(stuck_main(tb.mem(3), uint32_t(5) << 3 | 2u, 7 + pos, 0));
        MarchRun again;
        again.plan = repair_group(tb, kRowBits);
        const std::string second = "tile " + std::to_string(pos) + " second March C+";
        if (!checked_repair_run(tb, ctx, expect.back(), again, false, second.c_str())) return;
    }

    const int victim = 1;
    bench.clear_transfers();
    bench.pulse_reset(victim, 2);
    model.reset(victim);
    wait_ready(bench, ctx, kBootWait, "tile 1 reset");
    check_ring(bench, ctx, model, "tile 1 reset alone");
    expect[size_t(victim)] = RaExpect(bench.tile(victim));
    expect[size_t(victim)].clear_all(bench.tile(victim));
    for (int pos = 0; pos < bench.size(); ++pos)
        check_ra(bench.tile(pos), ctx, expect[size_t(pos)],
                 ("tile " + std::to_string(pos) + " after the reset of tile 1").c_str());
    const std::vector<size_t> starts = frame_starts(bench);
    ctx.check(starts.size() == 1, "%zu frames for the reload of one secondary, expected 1", starts.size());
    check_errors(bench, ctx);
}

// repair_ready of every tile stays low until its frame is applied: after
// the last word of the frame reached a secondary, or the last boot read of
// the primary was answered. The repair pins change once, before or at the
// rise, and only to the model's fields.
SMB_TEST(ring_boot_ready_after_frame, CFG_REDUCED) {
    Ring bench(ring_standard(ctx.seed));
    const std::vector<uint32_t> image = three_tile_image(bench.layout());
    preload(bench, image);
    ring::RingModel model = model_of(bench, image);
    model.boot();
    bench.fuse().clear_activity();
    bench.reset_all();
    const uint64_t release = bench.now_ps();
    wait_ready(bench, ctx, kBootWait, "chip boot");
    check_ring(bench, ctx, model, "ready after frame");

    const std::vector<RepairFields> none(size_t(bench.layout().repairable()));
    for (int pos = 0; pos < bench.size(); ++pos) {
        const uint64_t rise = bench.ready_rise_ps(pos);
        if (!ctx.check(rise > release, "tile %d: no repair_ready rise after the reset", pos)) continue;

        uint64_t applied = 0;
        const int prev = (pos + bench.size() - 1) % bench.size();
        if (pos == bench.primary()) {
            const std::vector<FuseModel::Read>& reads = bench.fuse().reads();
            ctx.check(!reads.empty() && reads.back().answered, "tile %d: boot reads not answered", pos);
            const int words = fuse_image_words(image[0]);
            int seen = 0;
            for (const FuseModel::Read& r : reads)
                if (r.answered && r.addr < words) ++seen;
            ctx.check(seen >= words, "tile %d: %d boot reads, image of %d words", pos, seen, words);
            if (seen >= words) applied = bench.cycle_end_ps(pos, reads[size_t(words - 1)].answer);
        } else {
            // last word of the frame that began at the last frame start before the rise
            const std::vector<Ring::Transfer>& words = bench.transfers(prev);
            size_t start = words.size();
            for (size_t k = 0; k < words.size(); ++k)
                if (words[k].req_ps < rise && ring::frame_start(words[k].seen)) start = k;
            if (!ctx.check(start < words.size(), "tile %d: repair_ready rose without a frame", pos)) continue;
            const size_t last = start + size_t(fuse_image_words(ring::word_data(words[start].seen))) - 1;
            if (!ctx.check(last < words.size(), "tile %d: frame cut short", pos)) continue;
            applied = words[last].req_ps;
        }
        ctx.check(rise > applied, "tile %d: repair_ready rose at %llu ps, frame applied at %llu ps", pos,
                  (unsigned long long)rise, (unsigned long long)applied);

        int changes = 0;
        std::vector<RepairFields> last = none;
        for (const Ring::PinChange& c : bench.pin_changes(pos)) {
            if (c.time_ps <= release) continue;
            if (c.fields != last) {
                ++changes;
                ctx.check(c.time_ps > applied, "tile %d: repair pins changed at %llu ps before the frame was in", pos,
                          (unsigned long long)c.time_ps);
                ctx.check(c.time_ps <= rise, "tile %d: repair pins changed at %llu ps after repair_ready rose", pos,
                          (unsigned long long)c.time_ps);
                last = c.fields;
            }
        }
        ctx.check(last == model.tile(pos).fields, "tile %d: repair pins after the boot differ from the model", pos);
        ctx.check(changes <= 1, "tile %d: repair pins changed %d times during the boot", pos, changes);
    }
    check_errors(bench, ctx);
}
