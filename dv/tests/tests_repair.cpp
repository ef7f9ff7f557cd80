// ============================================================================
// tests_repair.cpp : redundancy analysis, repair chain and fuse controller
// ============================================================================
#include <algorithm>
#include <utility>

#include "Vsmb_top.h"
#include "repair_util.h"

namespace {

constexpr int kRowBits         = 3;      // 8 logical rows per run
constexpr uint64_t kBootWait   = 20000;
constexpr uint64_t kProgWait   = 200000;
constexpr int kChainBitsA      = 38;
constexpr int kChainBitsB      = 28;

const int kInstA0 = 0;
const int kInstA1 = 1;
const int kInstA2 = 2;
const int kInstA3 = 3;

int inst_b(const Tb& tb, int k) { return tb.first_of(Shape::B) + k; }

// ----------------------------------------------------------------------------
// Fault sets
// ----------------------------------------------------------------------------
// A0: row 5 on three I/Os and I/O 9 in three rows. B0: one cell.
void faults_a0_b0(Tb& tb) {
    fault_row(tb.mem(kInstA0), 5, {3, 17, 40});
    fault_column(tb.mem(kInstA0), 9, {1, 2, 6}, 2);
    tb.mem(inst_b(tb, 0)).add_fault(stuck_main(tb.mem(inst_b(tb, 0)), 3u << 2 | 1u, 20, 1));
}

bool model_state(TestCtx& ctx, const RaExpect& expect, int inst, ra::RaState want) {
    return ctx.check(expect.result(inst).state == want, "model: instance %d is %s, the case needs %s", inst,
                     ra::state_name(expect.result(inst).state), ra::state_name(want));
}

// ----------------------------------------------------------------------------
// Fuse helpers
// ----------------------------------------------------------------------------
uint32_t fuse_status(Tb& tb, TestCtx& ctx) { return apb_read_ok(tb, ctx, SMB_FUSE_STATUS, "FUSE_STATUS"); }

bool wait_fuse_idle(Tb& tb, TestCtx& ctx, uint64_t max_cycles) {
    const uint64_t limit = tb.cycle() + max_cycles;
    while (tb.cycle() < limit)
        if (!(fuse_status(tb, ctx) & SMB_FST_BUSY)) return true;
    ctx.fail("FUSE_STATUS.BUSY still set after %llu cycles", (unsigned long long)max_cycles);
    return false;
}

// rst_n low for four cycles, then the boot load
bool reboot(Tb& tb, TestCtx& ctx) {
    fuse_reset(tb);
    tb.tick(3);
    return ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise after the reset");
}

std::vector<uint32_t> array_words(Tb& tb, int count) { return tb.fuse().words(0, count); }

// every word past the image still blank
void check_rest_blank(Tb& tb, TestCtx& ctx, int from) {
    for (int w = from; w < FuseModel::kWords; ++w)
        if (!ctx.check(tb.fuse().word(w) == 0, "fuse word %d is 0x%08x past the image", w, tb.fuse().word(w))) return;
}

// image of the given per-instance fields, preloaded into the array
std::vector<uint32_t> preload_image(Tb& tb, const std::vector<RepairFields>& fields) {
    const std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), fields);
    tb.fuse().preload(0, image);
    return image;
}

RepairFields rows_fields(int row0, int row1) {
    RepairFields f;
    f.row_en[0] = row0 >= 0;
    f.row[0] = std::max(row0, 0);
    f.row_en[1] = row1 >= 0;
    f.row[1] = std::max(row1, 0);
    return f;
}

RepairFields cols_fields(int col0, int col1) {
    RepairFields f;
    f.col_en[0] = col0 >= 0;
    f.col[0] = std::max(col0, 0);
    f.col_en[1] = col1 >= 0;
    f.col[1] = std::max(col1, 0);
    return f;
}

// several instances with rows and columns, for boot timing and restarts
std::vector<RepairFields> mixed_fields(const Tb& tb) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    fields[0] = rows_fields(7, 300);
    fields[0].col_en[1] = true;
    fields[0].col[1] = 71;
    fields[size_t(tb.num_of(Shape::A) - 1)] = cols_fields(0, 33);
    fields[size_t(inst_b(tb, 0))] = rows_fields(511, -1);
    fields[size_t(inst_b(tb, 0))].col_en[0] = true;
    fields[size_t(inst_b(tb, 0))].col[0] = 143;
    fields[size_t(num_repairable(tb) - 1)] = cols_fields(-1, 128);
    return fields;
}

// boot reads from cycle `from` on: words 0 to 2n+1, each once, in order
void check_boot_reads(Tb& tb, TestCtx& ctx, uint64_t from, int words) {
    std::vector<int> seen;
    for (const FuseModel::Read& read : tb.fuse().reads())
        if (read.cycle >= from) seen.push_back(read.addr);
    std::vector<int> want;
    for (int w = 0; w < words; ++w) want.push_back(w);
    std::string text;
    for (int a : seen) text += std::to_string(a) + " ";
    ctx.check(seen == want, "boot read words %s, expected 0 to %d in order", text.c_str(), words - 1);
}

// first cycle with repair_ready high, from the pin
uint64_t ready_rise(Tb& tb, uint64_t max_cycles) {
    const uint64_t limit = tb.cycle() + max_cycles;
    while (!tb.repair_ready() && tb.cycle() < limit) tb.tick();
    return tb.repair_ready() ? tb.cycle() - 1 : ~0ull;
}

// Bound of the boot load in section 21.3: 32 + W x (L + 4) + S + NUM_A +
// NUM_B + 16 cycles from the domain leaving reset.
uint64_t boot_bound(const Tb& tb, int words, int latency) {
    const uint64_t chain = uint64_t(tb.num_of(Shape::A)) * kChainBitsA + uint64_t(tb.num_of(Shape::B)) * kChainBitsB;
    return 32 + uint64_t(words) * uint64_t(latency + 4) + chain + uint64_t(tb.num_of(Shape::A) + tb.num_of(Shape::B)) +
           16;
}

void check_boot_timing(Tb& tb, TestCtx& ctx, const std::vector<uint32_t>& image, int latency) {
    tb.fuse().set_latency(latency);
    tb.fuse().clear_activity();
    fuse_reset(tb);
    const uint64_t exit = tb.cycle() + 2;
    const int words = image.empty() ? 1 : int(image.size());
    const uint64_t bound = boot_bound(tb, words, latency);
    const uint64_t rise = ready_rise(tb, bound + 4000);
    if (!ctx.check(rise != ~0ull, "repair_ready did not rise (%d words, latency %d)", words, latency)) return;

    ctx.check(rise - exit <= bound, "repair_ready %llu cycles after reset, bound %llu (%d words, latency %d)",
              (unsigned long long)(rise - exit), (unsigned long long)bound, words, latency);
    const std::vector<FuseModel::Read>& reads = tb.fuse().reads();
    ctx.check(!reads.empty() && reads.back().answered && reads.back().answer < rise,
              "repair_ready in cycle %llu before the last boot read was answered", (unsigned long long)rise);
    check_boot_reads(tb, ctx, exit, words);
    ctx.note("%d words, latency %d: repair_ready %llu cycles after reset, bound %llu", words, latency,
             (unsigned long long)(rise - exit), (unsigned long long)bound);
}

void check_boot_outcome(Tb& tb, TestCtx& ctx, bool image, bool error, int records) {
    const bool pin_error = tb.dut().repair_error;
    ctx.check(pin_error == error, "repair_error %d, expected %d", pin_error, error);
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_REPAIR_READY) != 0, "STATUS 0x%08x without REPAIR_READY", status);
    ctx.check(((status & SMB_ST_REPAIR_ERROR) != 0) == error, "STATUS 0x%08x, REPAIR_ERROR expected %d", status,
              error);
    const uint32_t fuse = fuse_status(tb, ctx);
    const uint32_t want = (image ? SMB_FST_IMAGE : 0u) | (error ? SMB_FST_BOOT_ERR : 0u);
    ctx.check((fuse & (SMB_FST_BUSY | SMB_FST_IMAGE | SMB_FST_BOOT_ERR)) == want,
              "FUSE_STATUS 0x%08x, expected IMAGE %d BOOT_ERR %d and not BUSY", fuse, image, error);
    ctx.check(int(SMB_FST_RECORDS(fuse)) == records, "FUSE_STATUS.RECORDS %u, expected %d", SMB_FST_RECORDS(fuse),
              records);
}

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
// set-up with a first run of every repairable instance
RepairSetupOptions setup_options(const Tb& tb, std::function<void(Tb&)> faults, bool run = true) {
    RepairSetupOptions options;
    options.faults = std::move(faults);
    options.plan = repair_group(tb, kRowBits);
    options.ready_wait = kBootWait;
    options.run = run;
    return options;
}

MarchRun first_run(Tb& tb, TestCtx& ctx, RaExpect& expect, const char* when) {
    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    checked_repair_run(tb, ctx, expect, run, false, when);
    return run;
}

void apply_and_recheck(Tb& tb, TestCtx& ctx, RaExpect& expect) {
    const std::vector<RepairFields> want = expect.fields();
    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
    tb.tick(4);
    check_pins(tb, ctx, want, "after APPLY");
    expect.clear_all(tb);
    check_ra(tb, ctx, expect, "after APPLY");

    MarchRun again;
    again.plan = repair_group(tb, kRowBits);
    checked_repair_run(tb, ctx, expect, again, true, "repeat March C+");
}

// Program with PROGRAM writes back to back from the invoke on. Every write
// before mbist_done must be refused. Returns the cycle of the accepted one.
uint64_t program_at_done(Tb& tb, TestCtx& ctx, MarchRun& run) {
    march_program(tb, ctx, run.plan);
    march_invoke(tb, ctx, run);
    uint64_t accepted = 0;
    const uint64_t limit = tb.cycle() + march_watchdog(run) + 400;
    while (!accepted && tb.cycle() < limit) {
        const bool done_before = tb.done();
        tb.apb_start(true, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM);
        while (tb.apb_busy()) tb.tick();
        if (!tb.apb_last_err()) {
            accepted = tb.apb_last_ready_cycle();
            ctx.check(done_before || tb.done(), "PROGRAM accepted in cycle %llu before mbist_done",
                      (unsigned long long)accepted);
        }
        ctx.check(tb.fuse().strobe_count() == 0 || accepted, "fuse strobe while PROGRAM was being refused");
    }
    ctx.check(accepted != 0, "PROGRAM never accepted");
    ctx.check(tb.done_rise_cycle() > 0 && accepted >= tb.done_rise_cycle() + 1,
              "PROGRAM acted at the edge ending cycle %llu, mbist_done rose in cycle %llu",
              (unsigned long long)(accepted - 1),
              (unsigned long long)tb.done_rise_cycle());

    march_wait_start(tb, ctx, run, 0);
    for (int inst : run.plan.members) {
        LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
        cfg.base_cycle = run.s;
        MacroModel mem = run.before.at(inst);
        run.result[inst] = run_lane(cfg, &mem, run.frozen);
    }
    return accepted;
}

}  // namespace

// ============================================================================
// Fuse array model
// ============================================================================
SMB_TEST(fuse_model_read_and_program, CFG_REDUCED) {
    TbOptions options;
    options.seed = ctx.seed;
    Tb bench(options);
    FuseModel fuse(bench);
    Vsmb_top& pins = bench.dut();
    const uint64_t base = bench.cycle() + 1000;
    uint64_t cyc = base;

    auto step = [&](bool rd, bool prog, int addr, uint32_t wdata) -> bool {
        fuse.drive(pins, cyc);
        const bool valid = pins.m_fuse_rvalid;
        pins.m_fuse_rd = rd;
        pins.m_fuse_prog = prog;
        pins.m_fuse_addr = uint16_t(addr);
        pins.m_fuse_wdata = wdata;
        fuse.sample(pins, cyc);
        ++cyc;
        return valid;
    };
    fuse.sample(pins, 3);

    // blank read, then a preloaded word at latency 5
    fuse.preload(17, 0x12345678u);
    fuse.set_latency(5);
    step(true, false, 17, 0);
    int answer = -1;
    for (int k = 1; k <= 8; ++k)
        if (step(false, false, 0, 0)) {
            answer = k;
            ctx.check(pins.m_fuse_rdata == 0x12345678u, "read data 0x%08x", pins.m_fuse_rdata);
        }
    ctx.check(answer == 5, "rvalid %d cycles after the request, latency 5", answer);

    // full strobe blows the bits set in wdata, a short one blows nothing
    fuse.set_min_pulse(10);
    const uint32_t data = 0x00F0000Fu;
    step(false, false, 40, data);
    for (int k = 0; k < 10; ++k) step(false, true, 40, data);
    step(false, false, 40, data);
    ctx.check(fuse.word(40) == data, "word 40 0x%08x after a full strobe", fuse.word(40));
    step(false, false, 41, data);
    for (int k = 0; k < 9; ++k) step(false, true, 41, data);
    step(false, false, 41, data);
    ctx.check(fuse.word(41) == 0, "word 41 0x%08x after a short strobe", fuse.word(41));

    // weak bits
    fuse.set_weak_bit(42, 0, 2);
    fuse.set_weak_bit(42, 1, FuseModel::kNeverBlows);
    for (int round = 0; round < 3; ++round) {
        step(false, false, 42, 3u);
        for (int k = 0; k < 10; ++k) step(false, true, 42, 3u);
        step(false, false, 42, 3u);
        const uint32_t want = round == 0 ? 0u : 1u;
        ctx.check(fuse.word(42) == want, "weak word after %d strobes 0x%08x, expected 0x%08x", round + 1,
                  fuse.word(42), want);
    }
    ctx.check(fuse.strobe_count() == 5 && fuse.strobes_at(42) == 3 && fuse.bit_strikes(42, 1) == 3,
              "strobe counts %llu, %d, %d", (unsigned long long)fuse.strobe_count(), fuse.strobes_at(42),
              fuse.bit_strikes(42, 1));

    // a blown bit never returns to zero
    step(false, false, 40, 0);
    for (int k = 0; k < 10; ++k) step(false, true, 40, 0);
    step(false, false, 40, 0);
    ctx.check(fuse.word(40) == data, "word 40 0x%08x after a zero strobe", fuse.word(40));
    ctx.check(bench.errors().empty(), "harness errors on legal pin activity: %s",
              bench.errors().empty() ? "" : bench.errors().front().c_str());

    // protocol errors: a read while one is outstanding, data changing during a strobe
    step(true, false, 1, 0);
    step(true, false, 2, 0);
    for (int k = 0; k < 6; ++k) step(false, false, 3, 0);
    const size_t after_read = bench.errors().size();
    ctx.check(after_read == 1, "%zu harness errors after an overlapping read", after_read);
    step(false, false, 50, 1u);
    for (int k = 0; k < 10; ++k) step(false, true, 50, k == 4 ? 3u : 1u);
    step(false, false, 50, 1u);
    ctx.check(bench.errors().size() == after_read + 1 && fuse.word(50) == 0,
              "changing data in a strobe: %zu errors, word 0x%08x", bench.errors().size() - after_read,
              fuse.word(50));
}

// ============================================================================
// Fuse image encoder and checker
// ============================================================================
SMB_TEST(fuse_image_encode_decode, CFG_BOTH) {
    const FuseLayout layout = fuse_layout_of(tb);
    std::vector<RepairFields> fields(size_t(layout.repairable()));
    fields[1] = rows_fields(5, 1000);
    fields[1].col_en[0] = true;
    fields[1].col[0] = 9;
    fields[size_t(layout.num_a)] = cols_fields(-1, 143);
    fields[size_t(layout.num_a)].row[1] = 3;

    const std::vector<uint32_t> image = fuse_encode(layout, fields);
    ctx.check(image.size() == 6, "image of two records has %zu words", image.size());
    ctx.check(image[0] == 0x53420002u, "header 0x%08x", image[0]);
    ctx.check(image[1] == (1u | 3u << 6 | 1u << 8 | 9u << 10), "record 0 word 0 0x%08x", image[1]);
    ctx.check(image[2] == (5u | 1000u << 16), "record 0 word 1 0x%08x", image[2]);
    ctx.check(image[3] == (uint32_t(layout.num_a) | 2u << 8 | 143u << 18), "record 1 word 0 0x%08x", image[3]);
    ctx.check(image[4] == 0, "record 1 word 1 0x%08x, disabled row field not zero", image[4]);
    ctx.check(image[5] == (0x5A5A5A5Au ^ image[0] ^ image[1] ^ image[2] ^ image[3] ^ image[4]), "check word 0x%08x",
              image[5]);

    FuseDecoded decoded = fuse_decode(layout, image);
    ctx.check(decoded.check == FuseCheck::Valid && decoded.records == 2, "decode: %s, %d records",
              fuse_check_name(decoded.check), decoded.records);
    for (int inst = 0; inst < layout.repairable(); ++inst)
        ctx.check(decoded.fields[size_t(inst)] == fields[size_t(inst)].canonical(), "decode: instance %d %s", inst,
                  decoded.fields[size_t(inst)].text().c_str());

    auto rejected = [&](std::vector<uint32_t> words, FuseCheck want, const char* what) {
        words.resize(size_t(kFuseWords), 0);
        const FuseDecoded d = fuse_decode(layout, words);
        ctx.check(d.check == want, "%s: %s, expected %s", what, fuse_check_name(d.check), fuse_check_name(want));
        bool none = true;
        for (const RepairFields& f : d.fields) none &= !f.any();
        ctx.check(none, "%s: fields applied from a rejected image", what);
    };
    std::vector<uint32_t> bad = image;
    bad[5] ^= 0x100u;
    rejected(bad, FuseCheck::BadCheckWord, "check word");
    bad = image;
    bad[0] ^= 0x10000u;
    rejected(bad, FuseCheck::BadMagic, "magic");
    bad = image;
    bad[0] |= 0x100u;
    rejected(bad, FuseCheck::BadReserved, "header bits 15:8");
    bad = fuse_encode_records({{layout.num_a, rows_fields(3, -1)}, {1, rows_fields(4, -1)}});
    rejected(bad, FuseCheck::BadOrder, "descending instances");
    bad = fuse_encode_records({{layout.repairable(), rows_fields(3, -1)}});
    rejected(bad, FuseCheck::BadOrder, "instance of shape C");
    bad = fuse_encode_records({{layout.num_a, rows_fields(3, 4)}});
    rejected(bad, FuseCheck::BadUnused, "shape B row 1");
    bad = image;
    bad[0] = fuse_header(layout.repairable() + 1);
    rejected(bad, FuseCheck::BadCount, "record count");
    rejected(std::vector<uint32_t>(1, 0u), FuseCheck::Blank, "blank");
}

// ============================================================================
// RA and soft repair
// ============================================================================
SMB_TEST(repair_ra_soft_repair, CFG_REDUCED) {
    // RA_RESULT read from the first cycle after done
    RepairSetupOptions options = setup_options(tb, faults_a0_b0);
    options.watch = kInstA0;
    RepairSetup setup = repair_setup(tb, ctx, options);
    RaExpect& expect = setup.expect;
    if (!setup.ran) return;

    if (!model_state(ctx, expect, kInstA0, ra::RaState::Repaired)) return;
    model_state(ctx, expect, inst_b(tb, 0), ra::RaState::Repaired);
    const uint32_t want = expected_ra_result(expect.result(kInstA0), expect.used(kInstA0));
    ctx.check(!(setup.at_done & SMB_RAR_BUSY) && setup.at_done == want,
              "RA_RESULT 0x%08x right after done, final 0x%08x", setup.at_done, want);
    apply_and_recheck(tb, ctx, expect);
}

SMB_TEST(repair_faulty_spare_row, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, [](Tb& bench) {
        MacroModel& mem = bench.mem(kInstA1);
        for (int bit : {5, 30, 61}) mem.add_fault(stuck_spare_row(mem, 0, 2, bit, 1));
        fault_row(mem, 4, {2, 12, 22});
    }));
    RaExpect& expect = setup.expect;

    if (!model_state(ctx, expect, kInstA1, ra::RaState::Repaired)) return;
    ctx.check(expect.result(kInstA1).row_bad == 1u, "model: spare row 0 not bad (0x%x)",
              expect.result(kInstA1).row_bad);
    apply_and_recheck(tb, ctx, expect);
}

SMB_TEST(repair_stuck_io_with_row, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, [](Tb& bench) {
        MacroModel& mem = bench.mem(kInstA2);
        fault_column(mem, 33, {0, 1, 2, 3, 4, 5, 6, 7}, 1);
        for (int k = 0; k < 2; ++k) mem.add_fault(stuck_spare_row(mem, k, 1, 33, k));
        fault_row(mem, 6, {1, 50, 70});
    }));
    RaExpect& expect = setup.expect;

    if (!model_state(ctx, expect, kInstA2, ra::RaState::Repaired)) return;
    const RepairFields f = fields_of(expect.result(kInstA2));
    ctx.check((f.row_en[0] || f.row_en[1]) && (f.col_en[0] || f.col_en[1]),
              "model: the case needs a row and a column, got %s", f.text().c_str());
    apply_and_recheck(tb, ctx, expect);
}

SMB_TEST(repair_twisted_row, CFG_REDUCED) {
    const int inst = inst_b(tb, 1);
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, [&](Tb& bench) {
        MacroModel& mem = bench.mem(inst);
        ctx.check(mem.topo().twist, "shape B macro is not twisted");
        fault_row(mem, 2, {7, 77, 140});
        ctx.check(mem.faults().front().prow == 3, "logical row 2 placed on physical row %d",
                  mem.faults().front().prow);
    }));
    RaExpect& expect = setup.expect;

    if (!model_state(ctx, expect, inst, ra::RaState::Repaired)) return;
    const RepairFields f = fields_of(expect.result(inst));
    ctx.check(f.row_en[0] && f.row[0] == 2, "model: expected logical row 2, got %s", f.text().c_str());
    apply_and_recheck(tb, ctx, expect);
}

SMB_TEST(repair_spare_only_fails, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, [](Tb& bench) {
        MacroModel& row_a = bench.mem(kInstA1);
        row_a.add_fault(stuck_spare_row(row_a, 1, 4, 12, 1));
        MacroModel& io_a = bench.mem(kInstA2);
        io_a.add_fault(stuck_main(io_a, 3u << 3 | 6u, io_a.data_w() + 1, 0));
        MacroModel& io_b = bench.mem(inst_b(bench, 1));
        io_b.add_fault(stuck_main(io_b, 5u << 2 | 2u, io_b.data_w(), 1));
    }, false));
    RaExpect& expect = setup.expect;

    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    if (!repair_run(tb, ctx, run)) return;
    expect.feed_run(tb, run);
    ctx.check(!expect.work_at_end(), "model: a spare-only fault left RA work");
    check_done_cycle(tb, ctx, run, false, "March C+ with spare-only fails");
    check_run_fails(tb, ctx, run, true, "March C+ with spare-only fails");
    check_ra(tb, ctx, expect, "March C+ with spare-only fails");
    ctx.check(expect.result(kInstA1).row_bad == 0 && expect.result(kInstA2).col_bad == 2u &&
                  expect.result(inst_b(tb, 1)).col_bad == 1u,
              "model: spare row 1 of A1 bad %x, column bad A2 %x B1 %x", expect.result(kInstA1).row_bad,
              expect.result(kInstA2).col_bad, expect.result(inst_b(tb, 1)).col_bad);
}

// ============================================================================
// Programming and boot load
// ============================================================================
SMB_TEST(repair_fuse_program_boot, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    RaExpect& expect = setup.expect;
    if (!model_state(ctx, expect, kInstA0, ra::RaState::Repaired)) return;

    // program
    const std::vector<uint32_t>& image = setup.image;
    const int n = int(image.size() / 2) - 1;
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;
    const uint32_t status = fuse_status(tb, ctx);
    ctx.check((status & (SMB_FST_IMAGE | SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR | SMB_FST_BOOT_ERR)) ==
                  (SMB_FST_IMAGE | SMB_FST_PROG_DONE),
              "FUSE_STATUS 0x%08x after programming", status);
    ctx.check(SMB_FST_WORDS(status) == image.size(), "FUSE_STATUS.WORDS %u, image has %zu words", SMB_FST_WORDS(status),
              image.size());
    const std::vector<uint32_t> burnt = array_words(tb, int(image.size()));
    ctx.check(burnt == image, "fuse array %s, image %s", words_text(burnt).c_str(), words_text(image).c_str());
    check_rest_blank(tb, ctx, int(image.size()));

    // records, check word, header last
    std::vector<int> order;
    for (const FuseModel::Strobe& s : tb.fuse().strobes()) order.push_back(s.addr);
    std::vector<int> want_order;
    for (int w = 1; w <= 2 * n + 1; ++w) want_order.push_back(w);
    want_order.push_back(0);
    ctx.check(order == want_order, "%zu strobes, not one per word from word 1 with the header last", order.size());
    for (const FuseModel::Strobe& s : tb.fuse().strobes())
        ctx.check(s.fall - s.rise == 0x100, "strobe on word %d lasted %llu cycles, FUSE_PULSE 256", s.addr,
                  (unsigned long long)(s.fall - s.rise));

    bool refused = false;
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &refused);
    ctx.check(refused, "second PROGRAM over the new image accepted");

    // boot load of the new image
    if (!reboot(tb, ctx)) return;
    const FuseDecoded decoded = fuse_decode(fuse_layout_of(tb), tb.fuse().words(0, kFuseWords));
    ctx.check(decoded.check == FuseCheck::Valid, "programmed image is %s", fuse_check_name(decoded.check));
    check_boot_outcome(tb, ctx, true, false, n);
    check_pins(tb, ctx, decoded.fields, "after the boot load");
    expect.clear_all(tb);
    check_ra(tb, ctx, expect, "after the boot load");

    MarchRun clean;
    clean.plan = repair_group(tb, kRowBits);
    checked_repair_run(tb, ctx, expect, clean, true, "March C+ after the boot load");
}

SMB_TEST(repair_program_at_done, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, [](Tb& bench) {
        faults_a0_b0(bench);
        fault_row(bench.mem(kInstA3), 1, {0, 1, 2, 3});
    }, false));
    RaExpect& expect = setup.expect;

    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    program_at_done(tb, ctx, run);
    expect.feed_run(tb, run);
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;

    const std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), expect.fields());
    const std::vector<uint32_t> burnt = array_words(tb, int(image.size()));
    ctx.check(burnt == image, "fuse array %s, image of the final result %s", words_text(burnt).c_str(),
              words_text(image).c_str());
    check_ra(tb, ctx, expect, "after programming");
}

SMB_TEST(repair_commands_refused_while_busy, CFG_REDUCED) {
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0, false));
    RaExpect& expect = setup.expect;

    // during a run
    MarchRun run;
    run.plan = repair_group(tb, kRowBits);
    march_program(tb, ctx, run.plan);
    march_invoke(tb, ctx, run);
    march_wait_start(tb, ctx, run, 4000);
    for (uint32_t cmd : {SMB_RA_CMD_APPLY, SMB_RA_CMD_CLEAR}) {
        bool err = false;
        tb.apb_write(SMB_RA_CMD, cmd, &err);
        ctx.check(err && tb.busy(), "RA_CMD 0x%x during the run: PSLVERR %d, busy %d", cmd, err, tb.busy());
    }
    bool err = false;
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "PROGRAM during the run accepted");
    ctx.check(tb.run_until_done(march_watchdog(run)), "no done");
    tb.tick(4);
    march_wait_start(tb, ctx, run, 0);
    for (int inst : run.plan.members) {
        LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
        cfg.base_cycle = run.s;
        MacroModel mem = run.before.at(inst);
        run.result[inst] = run_lane(cfg, &mem, run.frozen);
    }
    expect.feed_run(tb, run);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after refused APPLY");
    check_ra(tb, ctx, expect, "after refused RA commands");

    // while the fuse controller programs
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    ctx.check((fuse_status(tb, ctx) & SMB_FST_BUSY) != 0, "FUSE_STATUS.BUSY clear after PROGRAM");
    for (uint32_t cmd : {SMB_RA_CMD_APPLY, SMB_RA_CMD_CLEAR}) {
        tb.apb_write(SMB_RA_CMD, cmd, &err);
        ctx.check(err, "RA_CMD 0x%x while programming accepted", cmd);
    }
    tb.apb_write(SMB_FUSE_PULSE, 0x80, &err);
    ctx.check(err, "FUSE_PULSE write while programming accepted");
    tb.apb_write(SMB_FUSE_RETRY, 1, &err);
    ctx.check(err, "FUSE_RETRY write while programming accepted");
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "PROGRAM while programming accepted");
    ctx.check(apb_read_ok(tb, ctx, SMB_FUSE_PULSE, "FUSE_PULSE") == 0x100u, "FUSE_PULSE changed by a refused write");
    ctx.check(apb_read_ok(tb, ctx, SMB_FUSE_RETRY, "FUSE_RETRY") == 2u, "FUSE_RETRY changed by a refused write");
    wait_fuse_idle(tb, ctx, kProgWait);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after APPLY while programming");

    // FUSE_PULSE of zero
    tb.apb_write(SMB_FUSE_PULSE, 0, &err);
    ctx.check(err, "FUSE_PULSE of zero accepted");
}

SMB_TEST(repair_program_refused_over_image, CFG_REDUCED) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    fields[kInstA1] = rows_fields(3, -1);
    const std::vector<uint32_t> image = preload_image(tb, fields);
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, true, false, 1);

    tb.fuse().clear_activity();
    bool err = false;
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "PROGRAM over an existing image accepted");
    tb.tick(600);
    ctx.check(tb.fuse().strobe_count() == 0, "%llu strobes after a refused PROGRAM",
              (unsigned long long)tb.fuse().strobe_count());
    ctx.check(array_words(tb, int(image.size())) == image, "image changed");
}

SMB_TEST(repair_program_weak_retry, CFG_REDUCED) {
    const RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    const std::vector<uint32_t>& image = setup.image;
    if (!ctx.check(image.size() > 2 && image[1] != 0, "image %s has no record", words_text(image).c_str())) return;

    const int bit = __builtin_ctz(image[1]);
    tb.fuse().set_weak_bit(1, bit, 2);
    apb_write_ok(tb, ctx, SMB_FUSE_PULSE, 0xD0, "FUSE_PULSE");
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;

    const uint32_t status = fuse_status(tb, ctx);
    ctx.check((status & (SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR)) == SMB_FST_PROG_DONE,
              "FUSE_STATUS 0x%08x after a retry", status);
    ctx.check(tb.fuse().strobes_at(1) == 2, "word 1 strobed %d times, its weak bit needs 2", tb.fuse().strobes_at(1));
    ctx.check(tb.fuse().strobe_count() == image.size() + 1, "%llu strobes for %zu words and one retry",
              (unsigned long long)tb.fuse().strobe_count(), image.size());
    for (const FuseModel::Strobe& s : tb.fuse().strobes())
        ctx.check(s.fall - s.rise == 0xD0, "strobe on word %d lasted %llu cycles, FUSE_PULSE 208", s.addr,
                  (unsigned long long)(s.fall - s.rise));
    ctx.check(array_words(tb, int(image.size())) == image, "fuse array %s, image %s",
              words_text(array_words(tb, int(image.size()))).c_str(), words_text(image).c_str());
}

SMB_TEST(repair_program_weak_never, CFG_REDUCED) {
    const RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    const std::vector<uint32_t>& image = setup.image;
    if (!ctx.check(image.size() > 3 && image[2] != 0, "image %s has no row record", words_text(image).c_str()))
        return;

    tb.fuse().set_weak_bit(2, __builtin_ctz(image[2]), FuseModel::kNeverBlows);
    apb_write_ok(tb, ctx, SMB_FUSE_RETRY, 3, "FUSE_RETRY");
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;

    const uint32_t status = fuse_status(tb, ctx);
    ctx.check((status & (SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR | SMB_FST_IMAGE)) == (SMB_FST_VERIFY_ERR | SMB_FST_IMAGE),
              "FUSE_STATUS 0x%08x after a bit that never blows", status);
    ctx.check(tb.fuse().strobes_at(2) == 4, "word 2 strobed %d times with FUSE_RETRY 3", tb.fuse().strobes_at(2));
    ctx.check(tb.fuse().word(0) == 0 && tb.fuse().strobes_at(0) == 0, "header written (0x%08x)", tb.fuse().word(0));
    for (int w = 3; w < int(image.size()); ++w)
        ctx.check(tb.fuse().strobes_at(w) == 0, "word %d strobed after the verify error", w);

    bool err = false;
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "PROGRAM accepted after a started programming");

    // the partial image is no image
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, false, false, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after booting a partial image");
}

// ============================================================================
// Boot images
// ============================================================================
SMB_TEST(repair_boot_bad_check_word, CFG_REDUCED) {
    std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), mixed_fields(tb));
    image.back() ^= 0x00010000u;
    tb.fuse().preload(0, image);
    ctx.check(fuse_decode(fuse_layout_of(tb), image).check == FuseCheck::BadCheckWord, "image not rejected by the model");
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, true, true, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a bad check word");
}

SMB_TEST(repair_boot_bad_magic, CFG_REDUCED) {
    std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), mixed_fields(tb));
    image[0] ^= 0x00080000u;
    image.back() ^= 0x00080000u;
    tb.fuse().preload(0, image);
    ctx.check(fuse_decode(fuse_layout_of(tb), image).check == FuseCheck::BadMagic, "image not rejected by the model");
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, true, true, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a bad magic");
}

SMB_TEST(repair_boot_blank, CFG_REDUCED) {
    fuse_reset(tb);
    const uint64_t exit = tb.cycle() + 2;
    ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise after the reset");
    check_boot_outcome(tb, ctx, false, false, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a blank boot");
    check_boot_reads(tb, ctx, exit, 1);
}

SMB_TEST(repair_boot_read_timeout, CFG_REDUCED) {
    preload_image(tb, mixed_fields(tb));
    tb.fuse().set_silent(3, true);
    tb.fuse().clear_activity();
    fuse_reset(tb);
    const uint64_t rise = ready_rise(tb, kBootWait);
    if (!ctx.check(rise != ~0ull, "repair_ready did not rise after an unanswered read")) return;

    uint64_t silent = ~0ull;
    for (const FuseModel::Read& read : tb.fuse().reads())
        if (read.addr == 3 && silent == ~0ull) silent = read.cycle;
    if (!ctx.check(silent != ~0ull, "word 3 never read")) return;
    ctx.check(rise >= silent + 64, "repair_ready in cycle %llu, %llu cycles after the unanswered read",
              (unsigned long long)rise, (unsigned long long)(rise - silent));
    check_boot_outcome(tb, ctx, true, true, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a read time-out");
}

SMB_TEST(repair_boot_reset_restart, CFG_REDUCED) {
    const std::vector<RepairFields> fields = mixed_fields(tb);
    const std::vector<uint32_t> image = preload_image(tb, fields);
    tb.fuse().set_latency(6);
    tb.fuse().clear_activity();
    fuse_reset(tb);

    // rst_n again once three words have been read
    const uint64_t limit = tb.cycle() + 2000;
    while (tb.fuse().read_count() < 3 && tb.cycle() < limit) tb.tick();
    ctx.check(tb.fuse().read_count() >= 3 && !tb.repair_ready(), "boot load not under way (%llu reads)",
              (unsigned long long)tb.fuse().read_count());
    tb.set_rst_n(false);
    tb.tick(2);
    tb.set_rst_n(true);
    const uint64_t exit = tb.cycle() + 2;
    tb.tick(3);
    ctx.check(!tb.repair_ready(), "repair_ready high right after the second reset");
    if (!ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise after the restart")) return;

    check_boot_reads(tb, ctx, exit, int(image.size()));
    check_boot_outcome(tb, ctx, true, false, int(image.size() / 2) - 1);
    check_pins(tb, ctx, fields, "after the restarted load");
}

SMB_TEST(repair_infield_both_rows_used, CFG_REDUCED) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    fields[kInstA3] = rows_fields(1, 6);
    preload_image(tb, fields);
    if (!reboot(tb, ctx)) return;
    check_pins(tb, ctx, fields, "after the boot load");

    fault_row(tb.mem(kInstA3), 3, {4, 5, 6});
    RaExpect expect(tb);
    expect.clear_all(tb);
    check_ra(tb, ctx, expect, "after the boot load");
    first_run(tb, ctx, expect, "in-field March C+");
    if (!model_state(ctx, expect, kInstA3, ra::RaState::Unrepairable)) return;
    const RaRegs regs = read_ra(tb, ctx, kInstA3);
    ctx.check(SMB_RAR_ROW_USED(regs.result) == 3u, "RA_RESULT 0x%08x, ROW_USED not both rows", regs.result);
}

// ============================================================================
// Reset, abort and functional access around the boot load
// ============================================================================
SMB_TEST(repair_abort_pending_invoke, CFG_REDUCED) {
    preload_image(tb, mixed_fields(tb));
    tb.fuse().set_latency(16);
    fuse_reset(tb);
    tb.tick(3);

    // two groups on two controllers, invoked before repair_ready
    const int b0 = inst_b(tb, 0);
    apb_write_ok(tb, ctx, SMB_GROUP_CFG(0), reg::group_cfg_value(0, reg::PROG_MARCH_CP), "GROUP_CFG");
    apb_write_ok(tb, ctx, SMB_GROUP_CFG(1), reg::group_cfg_value(1, reg::PROG_MARCH_CP), "GROUP_CFG");
    apb_write_ok(tb, ctx, SMB_INST_CFG(kInstA0), reg::inst_cfg_value(true, 0, 1), "INST_CFG");
    apb_write_ok(tb, ctx, SMB_INST_CFG(b0), reg::inst_cfg_value(true, 1, 1), "INST_CFG");
    apb_write_ok(tb, ctx, SMB_GROUP_ENABLE, 3u, "GROUP_ENABLE");
    if (!ctx.check(!tb.repair_ready(), "repair_ready already high, the invoke would not be held")) return;
    tb.clear_monitors();
    apb_write_ok(tb, ctx, SMB_CMD, SMB_CMD_INVOKE, "CMD");
    const uint32_t held = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((held & SMB_ST_INVOKE_PENDING) && !tb.repair_ready(), "STATUS 0x%08x, invoke not held", held);

    apb_write_ok(tb, ctx, SMB_CMD, SMB_CMD_ABORT, "CMD");
    ctx.check(wait_repair_ready(tb, kBootWait), "repair_ready did not rise");
    tb.tick(200);
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & (SMB_ST_DONE | SMB_ST_ABORTED)) == (SMB_ST_DONE | SMB_ST_ABORTED) &&
                  !(status & (SMB_ST_BUSY | SMB_ST_INVOKE_PENDING)),
              "STATUS 0x%08x after aborting the held invoke", status);
    ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_STARTED, "GROUP_STARTED") == 0, "a group started after the abort");
    ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED") == 3u, "groups 0 and 1 not aborted");
    for (int inst : {kInstA0, b0})
        ctx.check(march_test_ops(tb, inst).empty(), "instance %d: %zu test ops after the aborted invoke", inst,
                  march_test_ops(tb, inst).size());
}

SMB_TEST(repair_func_write_before_ready, CFG_REDUCED) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    fields[kInstA0] = rows_fields(2, -1);
    preload_image(tb, fields);
    tb.fuse().set_latency(8);

    // write row 2 from the first cycle after reset until repair_ready, with
    // the request cycle as data
    const ShapeGeom& g = shape_geom(Shape::A);
    const uint32_t addr = 2u << g.col_bits | 5u;
    const uint32_t spare_addr = addr & ((1u << g.col_bits) - 1);
    const Bits data_mask = Bits::ones(g.data_w);
    Tb::FuncReq early;
    early.wr = true;
    early.waddr = addr;
    early.wmask = data_mask;
    tb.set_rst_n(false);
    tb.tick(4);
    tb.set_rst_n(true);
    tb.tick(2);
    tb.clear_monitors();
    const Bits spare_before = tb.mem(kInstA0).peek(spare_addr, true) & data_mask;
    const uint64_t first = tb.cycle();
    const uint64_t limit = tb.cycle() + kBootWait;
    while (!tb.repair_ready() && tb.cycle() < limit) {
        early.wdata = Bits(0xA5A5000000000000ull | tb.cycle());
        tb.func_request(kInstA0, early);
        tb.tick();
    }
    if (!ctx.check(tb.repair_ready(), "repair_ready did not rise")) return;
    const uint64_t rise = tb.cycle() - 1;
    tb.tick(2);
    check_pins(tb, ctx, fields, "after the boot load");

    // Only the request of the cycle repair_ready rose may reach the macro.
    for (const PinOp& op : tb.pin_ops(kInstA0))
        if (!ctx.check(!op.we || op.cycle == rise + 1, "write at the macro pins in cycle %llu, repair_ready rose in cycle %llu",
                       (unsigned long long)op.cycle, (unsigned long long)rise))
            break;
    const Bits spare_after = tb.mem(kInstA0).peek(spare_addr, true) & data_mask;
    const Bits legal = Bits(0xA5A5000000000000ull | rise);
    ctx.check(spare_after == spare_before || spare_after == legal,
              "spare row 0 holds %s after writes from cycle %llu to %llu", spare_after.to_hex(g.data_w).c_str(),
              (unsigned long long)first, (unsigned long long)rise);

    // the repaired row lives in spare row 0
    Tb::FuncReq late = early;
    late.wdata = Bits(0xFEDCBA9876543210ull) & Bits::ones(g.data_w);
    tb.func_request(kInstA0, late);
    tb.tick();
    Tb::FuncReq read;
    read.rd = true;
    read.raddr = addr;
    tb.func_request(kInstA0, read);
    tb.tick(4);
    ctx.check((tb.mem(kInstA0).peek(spare_addr, true) & Bits::ones(g.data_w)) == late.wdata,
              "write to repaired row 2 did not reach spare row 0");
    ctx.check(tb.func_mismatches() == 0, "%llu functional path mismatches", (unsigned long long)tb.func_mismatches());
}

SMB_TEST(repair_ready_timing, CFG_REDUCED) {
    check_boot_timing(tb, ctx, {}, 2);
    check_boot_timing(tb, ctx, {}, 16);
    const std::vector<uint32_t> image = preload_image(tb, mixed_fields(tb));
    check_boot_timing(tb, ctx, image, 1);
    check_boot_timing(tb, ctx, image, 16);
    check_boot_outcome(tb, ctx, true, false, int(image.size() / 2) - 1);
    check_pins(tb, ctx, mixed_fields(tb), "after the timed boot load");
}

// ============================================================================
// Full tile
// ============================================================================
SMB_TEST(repair_full_boot_every_record, CFG_FULL) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    for (int inst = 0; inst < num_repairable(tb); ++inst) {
        const bool b = tb.shape_of(inst) == Shape::B;
        fields[size_t(inst)] = rows_fields(inst * 7 % (b ? 512 : 1024), b ? -1 : inst * 13 % 1024);
        fields[size_t(inst)].col_en[inst & 1] = true;
        fields[size_t(inst)].col[inst & 1] = inst * 3 % (b ? 144 : 72);
    }
    const std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), fields);
    tb.fuse().preload(0, image);
    check_boot_timing(tb, ctx, image, 3);
    check_boot_outcome(tb, ctx, true, false, num_repairable(tb));
    check_pins(tb, ctx, fields, "after the boot load");
}

SMB_TEST(repair_full_bad_check_word, CFG_FULL) {
    std::vector<RepairFields> fields(size_t(num_repairable(tb)));
    fields[23] = rows_fields(1023, 0);
    fields[39] = cols_fields(143, 0);
    std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), fields);
    image.back() ^= 0x80000000u;
    tb.fuse().preload(0, image);
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, true, true, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after a bad check word");
}

SMB_TEST(repair_full_ra_high_instances, CFG_FULL) {
    const int last_a = tb.num_of(Shape::A) - 1;
    const int last_b = num_repairable(tb) - 1;
    RepairSetupOptions options = setup_options(tb, [&](Tb& bench) {
        fault_row(bench.mem(last_a), 3, {0, 35, 71});
        fault_column(bench.mem(last_b), 100, {0, 4, 7}, 3);
    });
    options.plan = march_group(0, 0, {last_a, last_b}, kRowBits);
    RepairSetup setup = repair_setup(tb, ctx, options);
    RaExpect& expect = setup.expect;
    if (!setup.ran) return;

    model_state(ctx, expect, last_a, ra::RaState::Repaired);
    model_state(ctx, expect, last_b, ra::RaState::Repaired);

    const std::vector<RepairFields> want = expect.fields();
    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
    tb.tick(4);
    check_pins(tb, ctx, want, "after APPLY");
}

// ============================================================================
// APPLY and PROGRAM after an aborted group
// ============================================================================
namespace {

// Runs the group and aborts it once every instance of `watch` has reported
// `fails` fails, which must come before the lanes end. The members' slices
// are then incomplete.
bool aborted_run(Tb& tb, TestCtx& ctx, RaExpect& expect, MarchRun& run, const std::vector<int>& watch, size_t fails) {
    march_program(tb, ctx, run.plan);
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 4000)) return false;

    auto seen = [&]() {
        for (int inst : watch)
            if (tb.dyn_fail_cycles(inst).size() < fails) return false;
        return true;
    };
    const uint64_t limit = tb.cycle() + march_watchdog(run);
    while (!seen() && !tb.done() && tb.cycle() < limit) tb.tick();
    if (!ctx.check(seen() && !tb.done(), "the watched members did not fail %zu times before done", fails))
        return false;

    apb_write_ok(tb, ctx, SMB_CMD, SMB_CMD_ABORT, "CMD");
    const uint64_t edge = tb.apb_last_ready_cycle();
    while (!tb.done() && tb.cycle() < edge + 64) tb.tick();
    if (!ctx.check(tb.done(), "mbist_done not high 64 cycles after the abort")) return false;
    tb.tick(4);
    expect.abort_run(run);

    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & (SMB_ST_DONE | SMB_ST_ABORTED | SMB_ST_BUSY)) == (SMB_ST_DONE | SMB_ST_ABORTED),
              "STATUS 0x%08x after the abort, expected DONE and ABORTED", status);
    const uint32_t group = 1u << run.plan.group;
    const uint32_t aborted = apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED");
    const uint32_t done = apb_read_ok(tb, ctx, SMB_GROUP_DONE, "GROUP_DONE");
    return ctx.check(aborted == group && !(done & group), "GROUP_ABORTED 0x%04x GROUP_DONE 0x%04x, group %d not aborted",
                     aborted, done, run.plan.group);
}

void check_program_status(Tb& tb, TestCtx& ctx, const std::vector<uint32_t>& image) {
    const uint32_t status = fuse_status(tb, ctx);
    ctx.check((status & (SMB_FST_BUSY | SMB_FST_IMAGE | SMB_FST_BOOT_ERR | SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR)) ==
                  (SMB_FST_IMAGE | SMB_FST_PROG_DONE),
              "FUSE_STATUS 0x%08x after programming, expected IMAGE and PROG_DONE", status);
    ctx.check(SMB_FST_WORDS(status) == image.size(), "FUSE_STATUS.WORDS %u, image has %zu words",
              SMB_FST_WORDS(status), image.size());
}

// one strobe per word from word 1 on, the check word, then the header
void check_program_order(Tb& tb, TestCtx& ctx, const std::vector<uint32_t>& image, int repeat_word = -1) {
    std::vector<int> order;
    for (const FuseModel::Strobe& s : tb.fuse().strobes()) order.push_back(s.addr);
    std::vector<int> want;
    for (int w = 1; w < int(image.size()); ++w) {
        want.push_back(w);
        if (w == repeat_word) want.push_back(w);
    }
    want.push_back(0);
    std::string text;
    for (int w : order) text += std::to_string(w) + " ";
    ctx.check(order == want, "strobed words %s, expected %zu strobes from word 1 with the header last", text.c_str(),
              want.size());
}

}  // namespace

SMB_TEST(repair_apply_after_abort, CFG_REDUCED) {
    std::vector<RepairFields> boot(size_t(num_repairable(tb)));
    boot[kInstA0] = rows_fields(6, -1);
    boot[size_t(inst_b(tb, 1))] = cols_fields(-1, 100);
    preload_image(tb, boot);
    if (!reboot(tb, ctx)) return;
    check_pins(tb, ctx, boot, "after the boot load");

    fault_row(tb.mem(kInstA0), 2, {3, 17, 40});
    fault_row(tb.mem(kInstA1), 4, {2, 12, 22});
    tb.mem(inst_b(tb, 0)).add_fault(stuck_main(tb.mem(inst_b(tb, 0)), 3u << 2 | 1u, 20, 1));
    RaExpect expect(tb);
    expect.clear_all(tb);

    // allocations of a completed group, not applied
    first_run(tb, ctx, expect, "March C+");
    for (int inst : {kInstA0, kInstA1, inst_b(tb, 0)})
        if (!model_state(ctx, expect, inst, ra::RaState::Repaired)) return;

    // A0, A1 and B1 aborted after their first fails, A2, A3 and B0 complete
    MarchRun run;
    run.plan = march_group(0, 0, {kInstA0, kInstA1, inst_b(tb, 1)}, kRowBits);
    if (!aborted_run(tb, ctx, expect, run, {kInstA0, kInstA1}, 2)) return;
    check_ra(tb, ctx, expect, "after the abort");
    check_pins(tb, ctx, boot, "after the abort");

    const std::vector<RepairFields> want = expect.fields();
    ctx.check(want[kInstA0] == boot[kInstA0].canonical() && !want[kInstA1].any() &&
                  want[size_t(inst_b(tb, 1))] == boot[size_t(inst_b(tb, 1))].canonical() &&
                  want[size_t(inst_b(tb, 0))] == fields_of(expect.result(inst_b(tb, 0))),
              "expected APPLY fields do not separate the aborted members from the completed ones");
    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
    tb.tick(4);
    check_pins(tb, ctx, want, "after APPLY");
    expect.clear_all(tb);
    check_ra(tb, ctx, expect, "after APPLY");

    // the aborted stretch is gone, so a full March allocates A0 and A1 again
    first_run(tb, ctx, expect, "March C+ after APPLY");
    model_state(ctx, expect, kInstA0, ra::RaState::Repaired);
    model_state(ctx, expect, kInstA1, ra::RaState::Repaired);
    model_state(ctx, expect, inst_b(tb, 0), ra::RaState::Clean);
    apply_and_recheck(tb, ctx, expect);
}

SMB_TEST(repair_program_after_abort, CFG_REDUCED) {
    // A0 and B0 repaired and applied, so their registers hold entries
    RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    RaExpect& expect = setup.expect;
    if (!model_state(ctx, expect, kInstA0, ra::RaState::Repaired)) return;
    const std::vector<RepairFields> applied = expect.fields();
    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_APPLY, "RA_CMD");
    tb.tick(4);
    check_pins(tb, ctx, applied, "after APPLY");
    expect.clear_all(tb);

    // new rows in A1 and A3, allocated by a completed group and not applied
    fault_row(tb.mem(kInstA1), 4, {2, 12, 22});
    fault_row(tb.mem(kInstA3), 1, {0, 1, 2, 3});
    first_run(tb, ctx, expect, "March C+ with new faults");
    if (!model_state(ctx, expect, kInstA1, ra::RaState::Repaired)) return;
    if (!model_state(ctx, expect, kInstA3, ra::RaState::Repaired)) return;

    // A0, A1 and B0 aborted, A3 keeps its allocation
    MarchRun run;
    run.plan = march_group(0, 0, {kInstA0, kInstA1, inst_b(tb, 0)}, kRowBits);
    if (!aborted_run(tb, ctx, expect, run, {kInstA1}, 2)) return;
    check_ra(tb, ctx, expect, "after the abort");

    const std::vector<RepairFields> want = expect.fields();
    ctx.check(want[kInstA0] == applied[kInstA0].canonical() && !want[kInstA1].any() && want[kInstA3].any(),
              "expected image fields do not separate the aborted members from the completed ones");
    const std::vector<uint32_t> image = fuse_encode(fuse_layout_of(tb), want);
    tb.fuse().clear_activity();
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;
    check_program_status(tb, ctx, image);
    const std::vector<uint32_t> burnt = array_words(tb, int(image.size()));
    ctx.check(burnt == image, "fuse array %s, image %s", words_text(burnt).c_str(), words_text(image).c_str());
    check_rest_blank(tb, ctx, int(image.size()));
    check_program_order(tb, ctx, image);

    // PROGRAM neither updates the repair registers nor clears RA
    check_pins(tb, ctx, applied, "after PROGRAM");
    check_ra(tb, ctx, expect, "after PROGRAM");

    if (!reboot(tb, ctx)) return;
    const FuseDecoded decoded = fuse_decode(fuse_layout_of(tb), tb.fuse().words(0, kFuseWords));
    ctx.check(decoded.check == FuseCheck::Valid, "programmed image is %s", fuse_check_name(decoded.check));
    check_boot_outcome(tb, ctx, true, false, int(image.size() / 2) - 1);
    check_pins(tb, ctx, want, "after the boot load");
    expect.clear_all(tb);
    check_ra(tb, ctx, expect, "after the boot load");
}

// ============================================================================
// Programming read-back with no answer
// ============================================================================
namespace {

constexpr uint64_t kReadTimeout  = 64;
constexpr uint64_t kTimeoutSlack = 16;     // allowed from the time-out to the next step

// first cycle with FUSE_STATUS.BUSY read clear, polled back to back
uint64_t fuse_idle_cycle(Tb& tb, TestCtx& ctx, uint64_t max_cycles) {
    const uint64_t limit = tb.cycle() + max_cycles;
    while (tb.cycle() < limit) {
        const uint64_t from = tb.cycle();
        if (!(fuse_status(tb, ctx) & SMB_FST_BUSY)) return from;
    }
    ctx.fail("FUSE_STATUS.BUSY still set after %llu cycles", (unsigned long long)max_cycles);
    return ~0ull;
}

std::vector<FuseModel::Read> reads_of(Tb& tb, int addr) {
    std::vector<FuseModel::Read> out;
    for (const FuseModel::Read& read : tb.fuse().reads())
        if (read.addr == addr) out.push_back(read);
    return out;
}

std::vector<FuseModel::Strobe> strobes_of(Tb& tb, int addr) {
    std::vector<FuseModel::Strobe> out;
    for (const FuseModel::Strobe& s : tb.fuse().strobes())
        if (s.addr == addr) out.push_back(s);
    return out;
}

// A time-out may be taken only once cycle read + 64 has shown no rvalid, so
// the next strobe rises from read + 65 on.
void check_timeout_gap(TestCtx& ctx, uint64_t read, uint64_t next, const char* what) {
    ctx.check(next > read + kReadTimeout && next <= read + kReadTimeout + kTimeoutSlack,
              "%s %llu cycles after the unanswered read, expected %llu to %llu", what,
              (unsigned long long)(next - read), (unsigned long long)(kReadTimeout + 1),
              (unsigned long long)(kReadTimeout + kTimeoutSlack));
    ctx.note("%s %llu cycles after the unanswered read", what, (unsigned long long)(next - read));
}

}  // namespace

SMB_TEST(repair_program_readback_lost_once, CFG_REDUCED) {
    const RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    const std::vector<uint32_t>& image = setup.image;
    if (!ctx.check(image.size() > 3, "image %s has no record", words_text(image).c_str())) return;

    tb.fuse().set_silent_reads(1, 1);
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    if (!wait_fuse_idle(tb, ctx, kProgWait)) return;

    check_program_status(tb, ctx, image);
    const std::vector<uint32_t> burnt = array_words(tb, int(image.size()));
    ctx.check(burnt == image, "fuse array %s, image %s", words_text(burnt).c_str(), words_text(image).c_str());
    check_program_order(tb, ctx, image, 1);
    for (const FuseModel::Strobe& s : tb.fuse().strobes())
        ctx.check(s.fall - s.rise == 0x100, "strobe on word %d lasted %llu cycles, FUSE_PULSE 256", s.addr,
                  (unsigned long long)(s.fall - s.rise));

    // the first read-back of word 1 goes unanswered, the one after the retry is answered
    const std::vector<FuseModel::Read> reads = reads_of(tb, 1);
    const std::vector<FuseModel::Strobe> strobes = strobes_of(tb, 1);
    if (!ctx.check(reads.size() == 2 && strobes.size() == 2, "word 1: %zu reads and %zu strobes, expected 2 each",
                   reads.size(), strobes.size()))
        return;
    ctx.check(!reads[0].answered && reads[1].answered, "word 1 read-backs answered %d and %d, expected 0 and 1",
              reads[0].answered, reads[1].answered);
    ctx.check(reads[0].cycle >= strobes[0].fall && reads[1].cycle >= strobes[1].fall,
              "word 1 read back before its strobe ended");
    check_timeout_gap(ctx, reads[0].cycle, strobes[1].rise, "retry strobe of word 1");
    ctx.check(tb.fuse().silent_reads_left(1) == 0, "silent read of word 1 not used");
}

SMB_TEST(repair_program_readback_never_returns, CFG_REDUCED) {
    const RepairSetup setup = repair_setup(tb, ctx, setup_options(tb, faults_a0_b0));
    const std::vector<uint32_t>& image = setup.image;
    if (!ctx.check(image.size() > 3 && image[2] != 0, "image %s has no row record", words_text(image).c_str()))
        return;

    const int retries = 1;
    tb.fuse().set_silent(2, true);
    apb_write_ok(tb, ctx, SMB_FUSE_RETRY, uint32_t(retries), "FUSE_RETRY");
    apb_write_ok(tb, ctx, SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, "FUSE_CMD");
    const uint64_t idle = fuse_idle_cycle(tb, ctx, kProgWait);
    if (idle == ~0ull) return;

    const uint32_t status = fuse_status(tb, ctx);
    ctx.check((status & (SMB_FST_BUSY | SMB_FST_IMAGE | SMB_FST_PROG_DONE | SMB_FST_VERIFY_ERR)) ==
                  (SMB_FST_IMAGE | SMB_FST_VERIFY_ERR),
              "FUSE_STATUS 0x%08x after read-backs that never return, expected IMAGE and VERIFY_ERR", status);
    ctx.check(SMB_FST_WORDS(status) == 1u, "FUSE_STATUS.WORDS %u, only word 1 was verified", SMB_FST_WORDS(status));

    // word 1 once, word 2 once and once per retry, nothing after it
    const std::vector<FuseModel::Strobe> strobes = strobes_of(tb, 2);
    const std::vector<FuseModel::Read> reads = reads_of(tb, 2);
    ctx.check(tb.fuse().strobes_at(1) == 1, "word 1 strobed %d times", tb.fuse().strobes_at(1));
    ctx.check(int(strobes.size()) == retries + 1, "word 2 strobed %zu times with FUSE_RETRY %d", strobes.size(),
              retries);
    ctx.check(tb.fuse().strobe_count() == uint64_t(retries + 2), "%llu strobes in all, expected %d",
              (unsigned long long)tb.fuse().strobe_count(), retries + 2);
    ctx.check(tb.fuse().word(0) == 0 && tb.fuse().strobes_at(0) == 0, "header written (0x%08x)", tb.fuse().word(0));
    ctx.check(tb.fuse().word(2) == image[2], "word 2 holds 0x%08x, its strobes carried 0x%08x", tb.fuse().word(2),
              image[2]);
    if (!ctx.check(reads.size() == strobes.size(), "word 2: %zu read-backs for %zu strobes", reads.size(),
                   strobes.size()))
        return;
    for (size_t k = 0; k < reads.size(); ++k) {
        ctx.check(!reads[k].answered && reads[k].cycle >= strobes[k].fall, "word 2 read-back %zu answered or early", k);
        if (k + 1 < strobes.size()) check_timeout_gap(ctx, reads[k].cycle, strobes[k + 1].rise, "retry strobe of word 2");
    }

    // BUSY read clear within the slack and one status read of the time-out
    const uint64_t last = reads.back().cycle;
    ctx.check(idle > last + kReadTimeout && idle <= last + kReadTimeout + kTimeoutSlack + 8,
              "FUSE_STATUS.BUSY read clear %llu cycles after the last unanswered read",
              (unsigned long long)(idle - last));

    bool err = false;
    tb.apb_write(SMB_FUSE_CMD, SMB_FUSE_CMD_PROGRAM, &err);
    ctx.check(err, "PROGRAM accepted after a started programming");

    // no header, so no image at the next boot
    tb.fuse().set_silent(2, false);
    if (!reboot(tb, ctx)) return;
    check_boot_outcome(tb, ctx, false, false, 0);
    check_pins(tb, ctx, std::vector<RepairFields>(size_t(num_repairable(tb))), "after booting a partial image");
}
