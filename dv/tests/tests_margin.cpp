// ============================================================================
// tests_margin.cpp : margin sweep steps, fails, spares and cycle counts
// ============================================================================
#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "log_util.h"
#include "margin_util.h"
#include "repair_util.h"

namespace {

constexpr uint64_t kReadyWait = 20000;

// MARGIN[s] from the read and write level of each step
uint32_t margin_table(const int read[4], const int write[4]) {
  uint32_t table = 0;
  for (int k = 0; k < kMarginSteps; ++k)
    table |= static_cast<uint32_t>((read[k] & 3) | ((write[k] & 3) << 2)) << (4 * k);
  return table;
}

std::vector<int> everyone(const Tb& tb) {
  std::vector<int> members;
  for (int inst = 0; inst < tb.num_inst(); ++inst) members.push_back(inst);
  return members;
}

void clear_faults(Tb& tb) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) tb.mem(inst).clear_faults();
}

// A margin fault on `bit` of a random word of the pass, with the threshold
// that fails one step in the model. Returns that step, or -1.
int add_single_step_fault(Tb& tb, TestCtx& ctx, const MarginRun& run, int inst, bool write,
                          bool spare, int bit, std::mt19937_64& random) {
  MacroModel& mem = tb.mem(inst);
  const Shape shape = tb.shape_of(inst);
  const std::vector<PassGeom> passes = lane_passes(shape, run.plan.topo[static_cast<int>(shape)]);
  const PassGeom& pass = spare ? passes.front() : passes.back();
  const uint32_t addr = static_cast<uint32_t>(random() % pass.words);
  const Fault fault = write ? margin_write_fault(mem, addr, spare, bit, 0)
                            : margin_read_fault(mem, addr, spare, bit, 0);
  int step = -1;
  const int threshold = margin_single_step(run, shape, mem, fault, &step);
  if (!ctx.check(threshold >= 0, "inst %d: no threshold of a %s margin fault at %s@%u bit %d fails "
                 "one step", inst, write ? "write" : "read", spare ? "spare " : "", addr, bit))
    return -1;
  Fault placed = fault;
  placed.threshold = threshold;
  mem.add_fault(placed);
  ctx.note("inst %d: %s margin fault at %s@%u bit %d, threshold %d, fails step %d", inst,
           write ? "write" : "read", spare ? "spare " : "", addr, bit, threshold, step);
  return step;
}

// every member whose fault was meant for one step fails in that step alone
void check_single_steps(TestCtx& ctx, const MarginRun& run, const std::map<int, int>& steps) {
  for (const auto& entry : steps) {
    const auto found = run.expect.find(entry.first);
    if (!ctx.check(found != run.expect.end(), "inst %d is no member", entry.first)) continue;
    ctx.check(entry.second >= 0 && found->second.margin_fail == 1u << entry.second,
              "inst %d: model fails steps %s, the fault was chosen for step %d", entry.first,
              margin_mask_text(found->second.margin_fail).c_str(), entry.second);
  }
}

}  // namespace

// ============================================================================
// Four steps on every shape
// ============================================================================
// Read and write levels are a different order of 0 to 3 on every shape, so
// the read and the write faults of a shape fail different steps.
SMB_TEST(margin_sweep_every_shape, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x2545F4914F6CDD1Dull + 3);
  clear_faults(tb);

  MarginRun run;
  run.plan = march_group(1, 3, everyone(tb), 3);
  run.plan.bg_count = 2;
  run.plan.bg_kind[1] = 1;
  run.sweep.mask = 0xF;
  run.sweep.gap = 3;
  const int read_a[4] = {3, 1, 0, 2}, write_a[4] = {0, 2, 3, 1};
  const int read_b[4] = {0, 3, 2, 1}, write_b[4] = {1, 0, 2, 3};
  const int read_c[4] = {1, 2, 3, 0}, write_c[4] = {2, 3, 0, 1};
  const int read_d[4] = {2, 0, 1, 3}, write_d[4] = {0, 0, 0, 0};
  run.sweep.table[0] = margin_table(read_a, write_a);
  run.sweep.table[1] = margin_table(read_b, write_b);
  run.sweep.table[2] = margin_table(read_c, write_c);
  run.sweep.table[3] = margin_table(read_d, write_d);

  // A: read and write in the main array, a read in a spare row and a write
  // in spare column 0; B and C: a read and a write; D: a read, the other clean
  std::map<int, int> steps;
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);
  const int data_a = shape_data_width(Shape::A);
  auto bit_of = [&](Shape shape) { return static_cast<int>(random() % shape_data_width(shape)); };
  steps[a + 0] = add_single_step_fault(tb, ctx, run, a + 0, false, false, bit_of(Shape::A), random);
  steps[a + 1] = add_single_step_fault(tb, ctx, run, a + 1, true, false, bit_of(Shape::A), random);
  steps[a + 2] = add_single_step_fault(tb, ctx, run, a + 2, false, true, bit_of(Shape::A), random);
  steps[a + 3] = add_single_step_fault(tb, ctx, run, a + 3, true, false, data_a, random);
  steps[b + 0] = add_single_step_fault(tb, ctx, run, b + 0, false, false, bit_of(Shape::B), random);
  steps[b + 1] = add_single_step_fault(tb, ctx, run, b + 1, true, false, bit_of(Shape::B), random);
  steps[c + 0] = add_single_step_fault(tb, ctx, run, c + 0, false, false, bit_of(Shape::C), random);
  steps[c + 1] = add_single_step_fault(tb, ctx, run, c + 1, true, false, bit_of(Shape::C), random);
  steps[d + 0] = add_single_step_fault(tb, ctx, run, d + 0, false, false, bit_of(Shape::D), random);
  if (ctx.failures()) return;

  tb.set_func_margin(a, 0x5);
  if (!margin_run(tb, ctx, run)) return;
  check_single_steps(ctx, run, steps);
  ctx.check(run.expect.at(d + 1).margin_fail == 0 && !run.expect.at(d + 1).inst_fail,
            "the clean ROM fails in the model");
  margin_check(tb, ctx, run);
}

// ============================================================================
// Weak spares
// ============================================================================
// A spare row with three weak I/Os at one step and a spare column weak at
// one step are bad. The main-array faults need a row and a column, so the
// RA result shows the other spare taken.
SMB_TEST(margin_weak_spares, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 17);
  clear_faults(tb);
  RaExpect expect(tb);
  expect.clear_all(tb);

  std::vector<int> members = march_members_of(tb, Shape::A);
  for (int inst : march_members_of(tb, Shape::B)) members.push_back(inst);
  MarginRun run;
  run.plan = march_group(2, 5, members, 3);
  run.sweep.mask = 0x6;
  run.sweep.gap = 2;
  const int read[4] = {0, 3, 1, 2}, write[4] = {0, 0, 0, 0};
  run.sweep.table[0] = margin_table(read, write);
  run.sweep.table[1] = margin_table(read, write);

  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  std::map<int, int> steps;

  // weak spare row 0 (A) and the single spare row (B), three I/Os each
  for (int inst : {a + 0, b + 0}) {
    const Shape shape = tb.shape_of(inst);
    const int data_w = shape_data_width(shape);
    const int column = static_cast<int>(random() % (1u << shape_full_col_bits(shape)));
    int step = -1;
    for (int k = 0; k < 3; ++k) {
      const Fault fault =
          margin_read_fault(tb.mem(inst), static_cast<uint32_t>(column), true, (11 * k + 5) % data_w, 0);
      const int threshold = margin_single_step(run, shape, tb.mem(inst), fault, &step);
      if (!ctx.check(threshold >= 0, "inst %d: no single-step threshold in the spare row", inst))
        return;
      Fault placed = fault;
      placed.threshold = threshold;
      tb.mem(inst).add_fault(placed);
    }
    steps[inst] = step;
    // a main row with three failing I/Os needs a row
    const uint32_t row = 1 + static_cast<uint32_t>(random() % 6);
    fault_row(tb.mem(inst), static_cast<int>(row), {2, 9, 30});
  }

  // weak spare column 0 (A) and 1 (B), and a data column stuck in three rows
  for (int inst : {a + 1, b + 1}) {
    const Shape shape = tb.shape_of(inst);
    const int spare_bit = shape_data_width(shape) + (inst == b + 1 ? 1 : 0);
    steps[inst] = add_single_step_fault(tb, ctx, run, inst, false, false, spare_bit, random);
    fault_column(tb.mem(inst), 17, {0, 3, 5}, static_cast<int>(random() % 4));
  }
  if (ctx.failures()) return;

  if (!margin_run(tb, ctx, run)) return;

  // the weak spares fail at their own step, the main-array faults at every step
  for (const auto& entry : steps) {
    unsigned spare_steps = 0;
    for (const ModelFail& fail : run.result.at(entry.first).fails)
      if (fail.spare_fail) spare_steps |= 1u << fail.step;
    ctx.check(entry.second >= 0 && spare_steps == 1u << entry.second,
              "inst %d: model spare fails in steps %s, the weak spare was chosen for step %d",
              entry.first, margin_mask_text(spare_steps).c_str(), entry.second);
    ctx.check(run.expect.at(entry.first).margin_fail == static_cast<unsigned>(run.sweep.mask),
              "inst %d: model fails steps %s", entry.first,
              margin_mask_text(run.expect.at(entry.first).margin_fail).c_str());
  }
  margin_check(tb, ctx, run);

  expect.feed_run(tb, run);
  check_ra(tb, ctx, expect, "after the sweep");
  ctx.check((expect.result(a + 0).row_bad & 1u) && (expect.result(b + 0).row_bad & 1u),
            "model: weak spare rows not bad (A 0x%x, B 0x%x)", expect.result(a + 0).row_bad,
            expect.result(b + 0).row_bad);
  ctx.check((expect.result(a + 1).col_bad & 1u) && (expect.result(b + 1).col_bad & 2u),
            "model: weak spare columns not bad (A 0x%x, B 0x%x)", expect.result(a + 1).col_bad,
            expect.result(b + 1).col_bad);
  ctx.note("RA: A0 %s, B0 %s, A1 %s, B1 %s",
           expect.result(a + 0).text(ra_shape_of(Shape::A)).c_str(),
           expect.result(b + 0).text(ra_shape_of(Shape::B)).c_str(),
           expect.result(a + 1).text(ra_shape_of(Shape::A)).c_str(),
           expect.result(b + 1).text(ra_shape_of(Shape::B)).c_str());
}

// ============================================================================
// ROM signature per step
// ============================================================================
SMB_TEST(margin_rom_step_signature, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0xD1B54A32D192ED03ull + 29);
  clear_faults(tb);
  const int d = tb.first_of(Shape::D);

  MarginRun run;
  run.plan = march_group(3, 7, march_members_of(tb, Shape::D), 4);
  run.plan.prog = reg::PROG_ROM_READ;
  run.sweep.mask = 0xB;
  run.sweep.gap = 2;
  const int read[4] = {1, 3, 0, 2}, write[4] = {0, 0, 0, 0};
  run.sweep.table[3] = margin_table(read, write);
  const int step = add_single_step_fault(tb, ctx, run, d, false, false,
                                         static_cast<int>(random() % 64), random);
  if (step < 0) return;

  if (!margin_run(tb, ctx, run)) return;
  margin_check(tb, ctx, run);

  // one signature record, of the failing step, in x + 4 of that step's END
  const LaneResult& result = run.result.at(d);
  std::vector<LogRecord> own;
  for (const LogRecord& record : run.records)
    if (record.inst == d) own.push_back(record);
  uint64_t end = 0;
  for (const MarginSpan& span : result.spans)
    if (span.step == step) end = run.s + span.end;
  ctx.check(own.size() == 1 && own[0].step == step && own[0].instr == kSigInstr &&
                own[0].cycle == end + kSigDynDelay,
            "inst %d: %zu model records, first of step %d in cycle %llu, END of step %d in %llu", d,
            own.size(), own.empty() ? -1 : own[0].step,
            own.empty() ? 0ull : as_ull(own[0].cycle), step, as_ull(end));
  ctx.check(run.expect.at(d + 1).margin_fail == 0, "the clean ROM fails in the model");

  // an invoke clears the step-fail bits, and without a sweep the weak word
  // reads at the functional level
  MarginRun plain;
  plain.plan = run.plan;
  plain.sweep = run.sweep;
  plain.sweep.mask = 0;
  if (!margin_run(tb, ctx, plain)) return;
  margin_check(tb, ctx, plain);
}

// ============================================================================
// Cycle counts
// ============================================================================
// Every shape alone and all shapes together, with G 1 to 4: done in e + 8
// for e = s + S x C + (S - 1) x (G - 1) - 1, each change at its cycle.
SMB_TEST(margin_cycle_counts, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  clear_faults(tb);
  const int read[4] = {1, 2, 3, 0}, write[4] = {3, 1, 0, 2};
  int index = 0;

  // one group against the model and the formula, from the plain cost of the
  // slowest lane
  auto run_counted = [&](const std::vector<int>& members, int mask, int gap) {
    MarginRun run;
    run.plan = march_group(index % NUM_CTRL, (3 * index + 2) % 16, members, 2);
    run.plan.bg_count = 1 + index % 2;
    run.plan.bg_kind[1] = 4;
    run.plan.seed = 0x1234567u + static_cast<uint32_t>(index);
    if (members.size() == 1 && tb.shape_of(members[0]) == Shape::D) run.plan.prog = reg::PROG_ROM_READ;
    run.sweep.mask = mask;
    run.sweep.gap = gap;
    for (int s = 0; s < 4; ++s) run.sweep.table[s] = margin_table(read, write) ^ (0x1111u * s);
    ++index;
    if (!margin_run(tb, ctx, run)) return false;
    margin_check(tb, ctx, run);

    uint64_t run_cost = 0;
    for (int inst : members) {
      MarchGroup plan = run.plan;
      run_cost = std::max(run_cost, lane_cost(march_lane_cfg(plan, tb.shape_of(inst))));
    }
    const uint64_t count = margin_steps(run.sweep.mask).size();
    const uint64_t e = run.s + count * run_cost + (count - 1) * (gap - 1) - 1;
    ctx.check(tb.done_rise_cycle() == e + kDoneDelay,
              "G %d mask %x, %zu members: done in %llu, formula %llu (s %llu, C %llu)", gap,
              run.sweep.mask, members.size(), as_ull(tb.done_rise_cycle()),
              as_ull(e + kDoneDelay), as_ull(run.s), as_ull(run_cost));
    if (ctx.failures()) {
      ctx.note("G %d, mask %x, group of %zu members", gap, mask, members.size());
      return false;
    }
    return true;
  };

  const int masks[4] = {0xF, 0x5, 0xA, 0xE};
  for (int gap = 1; gap <= 4; ++gap) {
    std::vector<std::vector<int>> groups;
    for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D})
      groups.push_back({tb.first_of(shape) + (gap - 1) % tb.num_of(shape)});
    groups.push_back(everyone(tb));
    for (const std::vector<int>& members : groups)
      if (!run_counted(members, masks[gap - 1], gap)) return;
  }

  // a single step at each setting, every shape at once
  for (int bit = 0; bit < 4; ++bit)
    if (!run_counted(everyone(tb), 1 << bit, 4 - bit)) return;
}

// ============================================================================
// Bitmap stream
// ============================================================================
// The diagnosis instance fails in one step through a weak cell and in every
// step through a stuck one; the stream carries each record with its step.
SMB_TEST(margin_stream_records, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x94D049BB133111EBull + 5);
  clear_faults(tb);
  const int diag = tb.first_of(Shape::B) + 1;
  const int other = tb.first_of(Shape::A) + 2;

  MarginRun run;
  run.plan = march_group(0, 9, {other, diag, tb.first_of(Shape::C)}, 2);
  run.sweep.mask = 0x7;
  run.sweep.gap = 4;
  const int read[4] = {0, 2, 3, 1}, write[4] = {2, 3, 0, 1};
  for (int s = 0; s < 4; ++s) run.sweep.table[s] = margin_table(read, write);
  const int step = add_single_step_fault(tb, ctx, run, diag, true, false, 100, random);
  tb.mem(diag).add_fault(stuck_pin_fault(tb.mem(diag), 9, 3, 1));
  add_single_step_fault(tb, ctx, run, other, false, false, 7, random);
  if (step < 0) return;

  margin_program(tb, ctx, run);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_STREAM, "LOG_MODE");
  apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(diag), "DIAG_INST");
  tb.bitmap().clear();
  margin_invoke(tb, ctx, run);
  if (!margin_finish(tb, ctx, run, margin_watchdog(run))) return;
  tb.tick(200);

  // credit holds may move the ops, so the pins are taken as they came
  MarginChecks checks;
  checks.pins = false;
  checks.done = false;
  checks.exact = false;
  checks.log = false;
  margin_check(tb, ctx, run, checks);

  LogConfig cfg;
  cfg.mode = LogMode::Stream;
  cfg.diag_inst = diag;
  const LogOutcome outcome = fail_tree(run.records, cfg);
  std::vector<int> seen_steps;
  for (const LogRecord& record : outcome.logged)
    if (std::find(seen_steps.begin(), seen_steps.end(), record.step) == seen_steps.end())
      seen_steps.push_back(record.step);
  ctx.check(seen_steps.size() == 3, "model records of %zu steps, expected every step of the sweep",
            seen_steps.size());
  log_check_records(ctx, "bitmap stream", sink_records(tb), outcome.logged);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(outcome.overflow));
}
