// ============================================================================
// tests_misr.cpp : ROM signature test against the MISR model
// ============================================================================
#include <string>
#include <vector>

#include "log_util.h"

namespace {

constexpr int kRomRowBits = 3;

uint64_t read_sig(Tb& tb, TestCtx& ctx, int rom) {
  return apb_read_ok(tb, ctx, SMB_SIG_LO(rom), "SIG_LO") |
         (static_cast<uint64_t>(apb_read_ok(tb, ctx, SMB_SIG_HI(rom), "SIG_HI")) << 32);
}

uint64_t inst_fail(Tb& tb, TestCtx& ctx) {
  return apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO") |
         (static_cast<uint64_t>(apb_read_ok(tb, ctx, SMB_INST_FAIL_HI, "INST_FAIL_HI")) << 32);
}

uint64_t good_signature(Tb& tb, const MarchGroup& group, int inst) {
  const LaneResult lane = run_lane(march_lane_cfg(group, Shape::D), nullptr);
  return rom_expected_signature(lane, tb.mem(inst).init_seed());
}

// first tested word whose bit `bit` has the cell value `value`
uint32_t word_with(const MacroModel& mem, int bit, bool value, uint32_t from, uint32_t words) {
  for (uint32_t addr = from; addr < words; ++addr)
    if (mem.cell(mem.prow_of(addr, false), mem.pcol_of(addr, bit)) == value) return addr;
  return from;
}

void restore_rom(MacroModel& mem, uint32_t words) {
  mem.clear_faults();
  for (uint32_t addr = 0; addr < words; ++addr)
    mem.poke(addr, false, Bits(MacroModel::rom_word(mem.init_seed(), addr)));
}

struct RomCase {
  std::string name;
  Fault fault;
};

std::vector<RomCase> rom_cases(const MacroModel& mem, uint32_t words) {
  std::vector<RomCase> cases;
  auto cell_fault = [&](Fault::Kind kind, uint32_t addr, int bit) {
    Fault fault;
    fault.kind = kind;
    fault.prow = mem.prow_of(addr, false);
    fault.pcol = mem.pcol_of(addr, bit);
    return fault;
  };

  Fault stuck = cell_fault(Fault::StuckAt, 5, 17);
  stuck.value = !mem.cell(stuck.prow, stuck.pcol);
  cases.push_back({"stuck-at cell", stuck});

  Fault word;
  word.kind = Fault::StuckWord;
  word.addr = 10;
  word.word = Bits(MacroModel::rom_word(mem.init_seed(), 10) ^ 0xFF00ull);
  cases.push_back({"stuck word", word});

  // bridges between neighbouring words of one row, with cells that differ
  for (Fault::Kind kind : {Fault::BridgeAnd, Fault::BridgeOr}) {
    const bool one = kind == Fault::BridgeAnd;
    uint32_t addr = 0;
    for (uint32_t a = 0; a + 1 < words; a += 2)
      if (mem.cell(mem.prow_of(a, false), mem.pcol_of(a, 9)) == one &&
          mem.cell(mem.prow_of(a + 1, false), mem.pcol_of(a + 1, 9)) != one) {
        addr = a;
        break;
      }
    Fault bridge = cell_fault(kind, addr, 9);
    bridge.prow2 = mem.prow_of(addr + 1, false);
    bridge.pcol2 = mem.pcol_of(addr + 1, 9);
    cases.push_back({kind == Fault::BridgeAnd ? "AND bridge" : "OR bridge", bridge});
  }

  Fault row;
  row.kind = Fault::RowDecode;
  row.row = 1;
  row.row2 = 2;
  cases.push_back({"row decode", row});

  Fault column;
  column.kind = Fault::ColDecode;
  column.col = 2;
  column.col2 = 5;
  cases.push_back({"column decode", column});

  Fault retention = cell_fault(Fault::Retention, word_with(mem, 3, true, 20, words), 3);
  retention.value = 0;
  retention.hold_cycles = 1;
  cases.push_back({"retention", retention});
  return cases;
}

}  // namespace

// ============================================================================
// Good ROM
// ============================================================================
SMB_TEST(misr_good_rom_passes, CFG_REDUCED) {
  const int first = tb.first_of(Shape::D);
  for (int prog : {static_cast<int>(SMB_PROG_ROM_READ), static_cast<int>(SMB_PROG_MARCH_CP)}) {
    MarchGroup group = march_group(3, 9, {first, first + 1}, kRomRowBits);
    group.prog = prog;
    group.bg_count = prog == static_cast<int>(SMB_PROG_MARCH_CP) ? 2 : 1;
    group.bg_kind[1] = SMB_BG_CHECKER;
    LogRun run;
    run.plan.groups = {group};
    for (int inst : group.members) run.plan.exp_sig[inst] = good_signature(tb, group, inst);
    log_program(tb, ctx, run.plan);
    log_invoke(tb, ctx, run);
    if (!ctx.check(tb.run_until_done(20000), "no mbist_done, program %d", prog)) return;
    tb.tick(10);

    const LogExpect expect = log_expect(tb, ctx, run);
    for (int inst : group.members) {
      const uint64_t want = run.plan.exp_sig.at(inst);
      ctx.check(expect.signature.at(inst) == want, "program %d inst %d: model signature differs on a good ROM",
                prog, inst);
      const uint64_t sig = read_sig(tb, ctx, inst - first);
      ctx.check(sig == want, "program %d inst %d: SIG 0x%016llx, EXP_SIG 0x%016llx", prog, inst, as_ull(sig),
                as_ull(want));
    }
    ctx.check(inst_fail(tb, ctx) == 0 && !tb.fail(), "program %d: a good ROM fails", prog);
    log_check_dyn_fail(tb, ctx, expect);
    ctx.check(log_status(tb, ctx) == SMB_LST_EMPTY, "program %d: log not empty", prog);
    const uint64_t end = expect.groups.at(9).end_cycle;
    ctx.check(tb.done_rise_cycle() == end + kDoneDelay, "program %d: mbist_done in cycle %llu, expected %llu",
              prog, as_ull(tb.done_rise_cycle()), as_ull(end + kDoneDelay));
  }
}

// ============================================================================
// Faulty ROM
// ============================================================================
SMB_TEST(misr_rom_fault_types, CFG_REDUCED) {
  const int good = tb.first_of(Shape::D);
  const int bad = good + 1;
  const int ctrl = 2;
  MarchGroup group = march_group(ctrl, 12, {good, bad}, kRomRowBits);
  group.prog = SMB_PROG_ROM_READ;
  const uint32_t words = 1u << (kRomRowBits + shape_full_col_bits(Shape::D));

  MacroModel& mem = tb.mem(bad);
  restore_rom(mem, words);
  const std::vector<RomCase> cases = rom_cases(mem, words);
  for (const RomCase& item : cases) {
    restore_rom(mem, words);
    mem.add_fault(item.fault);

    LogRun run;
    run.plan.groups = {group};
    run.plan.mode = LogMode::Count;
    for (int inst : group.members) run.plan.exp_sig[inst] = good_signature(tb, group, inst);
    log_program(tb, ctx, run.plan);
    log_invoke(tb, ctx, run);
    if (!ctx.check(tb.run_until_done(20000), "%s: no mbist_done", item.name.c_str())) return;
    tb.tick(10);

    const LogExpect expect = log_expect(tb, ctx, run);
    const uint64_t want = expect.signature.at(bad);
    const uint64_t exp_sig = run.plan.exp_sig.at(bad);
    ctx.check(want != exp_sig, "%s: the model sees no change in the signature", item.name.c_str());
    ctx.check(read_sig(tb, ctx, bad - good) == want, "%s: SIG 0x%016llx, model 0x%016llx",
              item.name.c_str(), as_ull(read_sig(tb, ctx, bad - good)), as_ull(want));
    ctx.check(read_sig(tb, ctx, 0) == run.plan.exp_sig.at(good), "%s: SIG of the good ROM differs",
              item.name.c_str());
    const uint64_t fails = inst_fail(tb, ctx);
    ctx.check(fails == (1ull << bad) && tb.fail(), "%s: INST_FAIL 0x%llx", item.name.c_str(), as_ull(fails));
    log_check_dyn_fail(tb, ctx, expect);

    // the signature record with its fixed tag
    std::vector<RecordBeats> drained;
    log_drain(tb, ctx, drained);
    ctx.check(expect.outcome.logged.size() == 1 && expect.outcome.logged[0].instr == kSigInstr &&
                  expect.outcome.logged[0].ctrl == ctrl,
              "%s: model logs %zu records", item.name.c_str(), expect.outcome.logged.size());
    log_check_records(ctx, item.name.c_str(), drained, expect.outcome.logged);
    ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0, "%s: OVERFLOW not zero", item.name.c_str());

    // dyn_fail in e + 4 and done in e + 8, as without the compare
    const uint64_t end = expect.groups.at(12).end_cycle;
    ctx.check(tb.dyn_fail_cycles(bad).size() == 1 && tb.dyn_fail_cycles(bad)[0] == end + kSigDynDelay,
              "%s: ROM dyn_fail %s, end cycle %llu", item.name.c_str(),
              march_cycles_text(tb.dyn_fail_cycles(bad)).c_str(), as_ull(end));
    ctx.check(tb.done_rise_cycle() == end + kDoneDelay, "%s: mbist_done in cycle %llu, expected %llu",
              item.name.c_str(), as_ull(tb.done_rise_cycle()), as_ull(end + kDoneDelay));
  }
  restore_rom(mem, words);
  ctx.note("%zu ROM fault types checked", cases.size());
}
