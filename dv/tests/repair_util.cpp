// ============================================================================
// repair_util.cpp : RA expectations, repair pins and fuse checks
// ============================================================================
#include "repair_util.h"

#include <cstdio>

// ============================================================================
// Conversions
// ============================================================================
FuseLayout fuse_layout_of(const Tb& tb) { return FuseLayout{tb.num_of(Shape::A), tb.num_of(Shape::B)}; }

int num_repairable(const Tb& tb) { return tb.num_of(Shape::A) + tb.num_of(Shape::B); }

ra::RaShape ra_shape_of(Shape shape) { return shape == Shape::B ? ra::RaShape::b() : ra::RaShape::a(); }

RepairFields fields_of(const ra::RaResult& result) {
    RepairFields f;
    for (int k = 0; k < 2; ++k) {
        f.row_en[k] = (result.row_en >> k) & 1u;
        f.row[k] = int(result.row[k]);
        f.col_en[k] = (result.col_en >> k) & 1u;
        f.col[k] = int(result.col[k]);
    }
    return f.canonical();
}

RepairFields fields_of(const ra::RepairRegister& rep) {
    RepairFields f;
    for (int k = 0; k < 2; ++k) {
        f.row_en[k] = (rep.row_en >> k) & 1u;
        f.row[k] = int(rep.row[k]);
        f.col_en[k] = (rep.col_en >> k) & 1u;
        f.col[k] = int(rep.col[k]);
    }
    return f.canonical();
}

ra::RepairRegister register_of(const RepairFields& fields) {
    const RepairFields f = fields.canonical();
    ra::RepairRegister rep;
    for (int k = 0; k < 2; ++k) {
        rep.row_en |= uint32_t(f.row_en[k]) << k;
        rep.row[k] = uint32_t(f.row[k]);
        rep.col_en |= uint32_t(f.col_en[k]) << k;
        rep.col[k] = uint32_t(f.col[k]);
    }
    return rep;
}

RepairFields pin_fields(Tb& tb, int inst) {
    MacroModel& mem = tb.mem(inst);
    RepairFields f;
    for (int k = 0; k < mem.spare_rows(); ++k) {
        f.row_en[k] = mem.repair_row_en(k);
        f.row[k] = mem.repair_row(k);
    }
    for (int k = 0; k < mem.spare_io(); ++k) {
        f.col_en[k] = mem.repair_col_en(k);
        f.col[k] = mem.repair_col(k);
    }
    return f;
}

std::vector<RepairFields> all_pin_fields(Tb& tb) {
    std::vector<RepairFields> out;
    for (int inst = 0; inst < num_repairable(tb); ++inst) out.push_back(pin_fields(tb, inst));
    return out;
}

// ============================================================================
// Faults
// ============================================================================
namespace {

// section 9.1, row repair not applied
int main_prow(const MacroModel& mem, int row) {
    const Topo& t = mem.topo();
    const int r1 = t.row_bits > 1 ? (row >> 1) & 1 : 0;
    return (row & ~1) | ((row & 1) ^ (t.twist ? r1 : 0));
}

}  // namespace

Fault stuck_main(const MacroModel& mem, uint32_t addr, int bit, int value) {
    Fault f;
    f.kind = Fault::StuckAt;
    f.prow = main_prow(mem, int(addr >> mem.topo().col_bits));
    f.pcol = mem.pcol_of(addr, bit);
    f.value = value;
    return f;
}

Fault stuck_spare_row(const MacroModel& mem, int k, int column, int bit, int value) {
    Fault f;
    f.kind = Fault::StuckAt;
    f.prow = mem.rows() + k;
    f.pcol = mem.pcol_of_io(bit, column);
    f.value = value;
    return f;
}

void fault_row(MacroModel& mem, int row, const std::vector<int>& bits) {
    const uint32_t addr = uint32_t(row) << mem.topo().col_bits;
    for (size_t k = 0; k < bits.size(); ++k) mem.add_fault(stuck_main(mem, addr, bits[k], int(k & 1)));
}

void fault_column(MacroModel& mem, int bit, const std::vector<int>& rows, int column) {
    for (size_t k = 0; k < rows.size(); ++k) {
        const uint32_t addr = uint32_t(rows[k]) << mem.topo().col_bits | uint32_t(column);
        mem.add_fault(stuck_main(mem, addr, bit, int(k & 1)));
    }
}

// ============================================================================
// Expected RA state
// ============================================================================
std::vector<ModelFail> compared_fails(const LaneResult& lane, const RepairFields& rep, int data_w) {
    Bits ignored;
    for (int k = 0; k < 2; ++k)
        if (rep.col_en[k]) ignored.set(data_w + k, true);
    const Bits data_mask = Bits::ones(data_w);

    std::vector<ModelFail> out;
    for (ModelFail fail : lane.fails) {
        fail.failing_bits = fail.failing_bits & ~ignored;
        if (fail.failing_bits.popcount() == 0) continue;
        fail.spare_fail = fail.pass == 0 || (fail.failing_bits & data_mask).popcount() == 0;
        out.push_back(fail);
    }
    return out;
}

RaExpect::RaExpect(const Tb& tb) {
    for (int inst = 0; inst < num_repairable(tb); ++inst) {
        ra::RaInputs in;
        in.shape = ra_shape_of(tb.shape_of(inst));
        models_.emplace_back(in);
        used_.push_back(RepairFields());
    }
}

void RaExpect::clear_all(Tb& tb) {
    for (int inst = 0; inst < repairable(); ++inst) {
        used_[size_t(inst)] = pin_fields(tb, inst);
        models_[size_t(inst)].clear(register_of(used_[size_t(inst)]));
    }
}

void RaExpect::feed_run(Tb& tb, const MarchRun& run) {
    work_ = false;
    for (const auto& entry : run.result) {
        const int inst = entry.first;
        if (inst >= repairable()) continue;
        ra::RaModel& model = models_[size_t(inst)];
        for (const ModelFail& fail : compared_fails(entry.second, used_[size_t(inst)], tb.mem(inst).data_w()))
            model.feed(fail.pass == 1, fail.addr, fail.failing_bits);
        work_ |= model.has_work();
        model.finish();
    }
}

void RaExpect::abort_run(const MarchRun& run) {
    for (int inst : run.plan.members)
        if (inst < repairable()) models_[size_t(inst)].abort();
}

std::vector<RepairFields> RaExpect::fields() const {
    std::vector<RepairFields> out;
    for (int inst = 0; inst < repairable(); ++inst) out.push_back(fields_of(result(inst)));
    return out;
}

// ============================================================================
// Register checks
// ============================================================================
RaRegs read_ra(Tb& tb, TestCtx& ctx, int inst) {
    RaRegs regs;
    apb_write_ok(tb, ctx, SMB_RA_SEL, uint32_t(inst), "RA_SEL");
    regs.result = apb_read_ok(tb, ctx, SMB_RA_RESULT, "RA_RESULT");
    regs.rows = apb_read_ok(tb, ctx, SMB_RA_ROWS, "RA_ROWS");
    regs.cols = apb_read_ok(tb, ctx, SMB_RA_COLS, "RA_COLS");
    return regs;
}

uint32_t expected_ra_result(const ra::RaResult& result, const RepairFields& used) {
    return uint32_t(result.state) | (result.row_en & 3u) << 8 | (result.col_en & 3u) << 12 | (result.row_bad & 3u) << 16 |
           (result.col_bad & 3u) << 20 | used.row_en_bits() << 24 | used.col_en_bits() << 28;
}

void check_ra(Tb& tb, TestCtx& ctx, const RaExpect& expect, const char* when) {
    uint64_t repaired = 0, unrepairable = 0;
    for (int inst = 0; inst < expect.repairable(); ++inst) {
        const ra::RaState state = expect.result(inst).state;
        if (state == ra::RaState::Repaired) repaired |= 1ull << inst;
        if (state == ra::RaState::Unrepairable) unrepairable |= 1ull << inst;
    }
    const uint64_t seen_repaired = apb_read_ok(tb, ctx, SMB_RA_REPAIRED_LO, "RA_REPAIRED_LO") |
                                   uint64_t(apb_read_ok(tb, ctx, SMB_RA_REPAIRED_HI, "RA_REPAIRED_HI")) << 32;
    const uint64_t seen_unrep = apb_read_ok(tb, ctx, SMB_RA_UNREP_LO, "RA_UNREP_LO") |
                                uint64_t(apb_read_ok(tb, ctx, SMB_RA_UNREP_HI, "RA_UNREP_HI")) << 32;
    ctx.check(seen_repaired == repaired, "%s: RA_REPAIRED 0x%llx, model 0x%llx", when,
              (unsigned long long)seen_repaired, (unsigned long long)repaired);
    ctx.check(seen_unrep == unrepairable, "%s: RA_UNREP 0x%llx, model 0x%llx", when, (unsigned long long)seen_unrep,
              (unsigned long long)unrepairable);

    for (int inst = 0; inst < expect.repairable(); ++inst) {
        const ra::RaResult& want = expect.result(inst);
        const uint32_t want_result = expected_ra_result(want, expect.used(inst));
        const RaRegs seen = read_ra(tb, ctx, inst);
        const std::string shape_text = want.text(ra_shape_of(tb.shape_of(inst)));
        ctx.check(seen.result == want_result, "%s: instance %d RA_RESULT 0x%08x, model 0x%08x (%s)", when, inst,
                  seen.result, want_result, shape_text.c_str());
        const RepairFields got = seen.fields().canonical();
        const RepairFields exp = fields_of(want);
        ctx.check(got == exp, "%s: instance %d RA fields %s, model %s", when, inst, got.text().c_str(),
                  exp.text().c_str());
    }
}

void check_pins(Tb& tb, TestCtx& ctx, const std::vector<RepairFields>& want, const char* when) {
    for (int inst = 0; inst < num_repairable(tb) && inst < int(want.size()); ++inst) {
        const RepairFields seen = pin_fields(tb, inst).canonical();
        const RepairFields exp = want[size_t(inst)].canonical();
        ctx.check(seen == exp, "%s: instance %d repair pins %s, expected %s", when, inst, seen.text().c_str(),
                  exp.text().c_str());
    }
}

// ============================================================================
// Runs
// ============================================================================
MarchGroup repair_group(const Tb& tb, int row_bits) {
    std::vector<int> members;
    for (int inst = 0; inst < num_repairable(tb); ++inst) members.push_back(inst);
    return march_group(0, 0, members, row_bits);
}

bool repair_run(Tb& tb, TestCtx& ctx, MarchRun& run, int watch, uint32_t* at_done) {
    march_program(tb, ctx, run.plan);
    if (watch >= 0) apb_write_ok(tb, ctx, SMB_RA_SEL, uint32_t(watch), "RA_SEL");
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 4000)) return false;

    const uint64_t limit = tb.cycle() + march_watchdog(run) + 200;
    while (!tb.done()) {
        if (tb.cycle() >= limit) {
            ctx.fail("mbist_done did not rise by cycle %llu", (unsigned long long)limit);
            return false;
        }
        tb.tick();
    }

    // read issued in the first cycle after mbist_done rose
    if (watch >= 0) {
        tb.apb_start(false, SMB_RA_RESULT, 0);
        while (tb.apb_busy()) tb.tick();
        ctx.check(!tb.apb_last_err(), "RA_RESULT read after done refused");
        if (at_done) *at_done = tb.apb_last_rdata();
    }
    tb.tick(4);

    for (int inst : run.plan.members) {
        LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
        cfg.base_cycle = run.s;
        MacroModel mem = run.before.at(inst);
        run.result[inst] = run_lane(cfg, &mem, run.frozen);
    }
    return true;
}

void check_done_cycle(Tb& tb, TestCtx& ctx, const MarchRun& run, bool work, const char* when) {
    const uint64_t fixed = run.s + run.cmax - 1 + kDoneDelay;
    const uint64_t seen = tb.done_rise_cycle();
    if (work)
        ctx.check(seen >= fixed && seen <= fixed + ra::kFinalMax,
                  "%s: mbist_done rose in cycle %llu, fixed count %llu, RA allowance %d", when,
                  (unsigned long long)seen, (unsigned long long)fixed, ra::kFinalMax);
    else
        ctx.check(seen == fixed, "%s: mbist_done rose in cycle %llu, expected %llu with no RA work", when,
                  (unsigned long long)seen, (unsigned long long)fixed);
    ctx.note("%s: mbist_done %lld cycles after the fixed count", when, (long long)(seen - fixed));
}

void check_run_fails(Tb& tb, TestCtx& ctx, const MarchRun& run, bool expect_clean, const char* when) {
    uint64_t want_fail = 0;
    for (const auto& entry : run.result) {
        const int inst = entry.first;
        const bool repairable = inst < num_repairable(tb);
        const RepairFields rep = repairable ? pin_fields(tb, inst) : RepairFields();
        const std::vector<ModelFail> fails = compared_fails(entry.second, rep, tb.mem(inst).data_w());
        for (const ModelFail& fail : fails)
            if (!fail.spare_fail) want_fail |= 1ull << inst;

        std::vector<uint64_t> cycles;
        for (const ModelFail& fail : fails) cycles.push_back(run.s + fail.dyn_offset());
        ctx.check(tb.dyn_fail_cycles(inst) == cycles, "%s: instance %d dyn_fail cycles %s, model %s", when, inst,
                  march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(), march_cycles_text(cycles).c_str());
    }
    const uint64_t seen = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO") |
                          uint64_t(apb_read_ok(tb, ctx, SMB_INST_FAIL_HI, "INST_FAIL_HI")) << 32;
    ctx.check(seen == want_fail, "%s: INST_FAIL 0x%llx, model 0x%llx", when, (unsigned long long)seen,
              (unsigned long long)want_fail);
    if (expect_clean) ctx.check(want_fail == 0, "%s: the model still fails 0x%llx", when, (unsigned long long)want_fail);
}

bool checked_repair_run(Tb& tb, TestCtx& ctx, RaExpect& expect, MarchRun& run, bool expect_clean, const char* when,
                        int watch, uint32_t* at_done) {
    if (!repair_run(tb, ctx, run, watch, at_done)) return false;
    expect.feed_run(tb, run);
    check_done_cycle(tb, ctx, run, expect.work_at_end(), when);
    check_run_fails(tb, ctx, run, expect_clean, when);
    check_ra(tb, ctx, expect, when);
    return true;
}

// ============================================================================
// Shared set-up
// ============================================================================
RepairSetup repair_setup(Tb& tb, TestCtx& ctx, const RepairSetupOptions& options) {
    ctx.check(wait_repair_ready(tb, options.ready_wait), "repair_ready low after the initial reset");
    if (options.faults) options.faults(tb);
    RepairSetup setup(tb);
    setup.expect.clear_all(tb);

    if (options.run) {
        setup.run.plan = options.plan;
        setup.ran = checked_repair_run(tb, ctx, setup.expect, setup.run, false, "March C+", options.watch,
                                       &setup.at_done);
        setup.image = fuse_encode(fuse_layout_of(tb), setup.expect.fields());
    }

    tb.fuse().clear_activity();
    return setup;
}

// ============================================================================
// Fuse
// ============================================================================
bool wait_repair_ready(Tb& tb, uint64_t max_cycles) {
    const uint64_t limit = tb.cycle() + max_cycles;
    while (!tb.repair_ready()) {
        if (tb.cycle() >= limit) return false;
        tb.tick();
    }
    return true;
}

void fuse_reset(Tb& tb) {
    tb.set_rst_n(false);
    tb.tick(4);
    tb.set_rst_n(true);
}

std::string words_text(const std::vector<uint32_t>& words) {
    std::string text;
    char item[16];
    for (size_t k = 0; k < words.size() && k < 16; ++k) {
        std::snprintf(item, sizeof item, "%s%08x", k ? " " : "", words[k]);
        text += item;
    }
    if (words.size() > 16) text += " ...";
    return text;
}
