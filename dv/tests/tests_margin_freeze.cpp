// ============================================================================
// tests_margin_freeze.cpp : hold, abort and log stop around margin steps
// ============================================================================
#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "log_util.h"
#include "margin_util.h"
#include "repair_util.h"
#include "sched_util.h"

namespace {

constexpr uint64_t kReadyWait  = 20000;
constexpr uint64_t kAbortQuiet = 3;
constexpr uint64_t kAbortMax   = 16;
constexpr int      kFunctional = 0xB;   // no step of freeze_run uses it

void tick_to(Tb& tb, uint64_t cycle) {
  while (tb.cycle() < cycle) tb.tick();
}

// A0, B0 and C0 of one controller, March C+ over four rows, four steps with
// different read and write levels, and a functional margin that no step uses
MarginRun freeze_run(Tb& tb, int ctrl, int group, int gap, bool rom) {
  std::vector<int> members = {tb.first_of(Shape::A), tb.first_of(Shape::B), tb.first_of(Shape::C)};
  if (rom) members.push_back(tb.first_of(Shape::D));
  MarginRun run;
  run.plan = march_group(ctrl, group, members, 2);
  run.sweep.mask = 0xF;
  run.sweep.gap = gap;
  run.sweep.table[0] = 0x6C93;
  run.sweep.table[1] = 0xDA34;
  run.sweep.table[2] = 0x43E9;
  run.sweep.table[3] = 0x3102;
  for (int inst = 0; inst < tb.num_inst(); ++inst) tb.set_func_margin(inst, kFunctional);
  return run;
}

// a stuck cell of A0 that every step fails, and a weak cell of C0 that one does
void freeze_faults(Tb& tb, TestCtx& ctx, const MarginRun& run, std::mt19937_64& random) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) tb.mem(inst).clear_faults();
  const int a = tb.first_of(Shape::A);
  const int c = tb.first_of(Shape::C);
  tb.mem(a).add_fault(stuck_pin_fault(tb.mem(a), static_cast<uint32_t>(random() % 32),
                                      static_cast<int>(random() % 72), static_cast<int>(random() & 1)));
  const Fault weak = margin_read_fault(tb.mem(c), static_cast<uint32_t>(random() % 16),
                                       false, static_cast<int>(random() % 128), 0);
  Fault placed = weak;
  placed.threshold = margin_single_step(run, Shape::C, tb.mem(c), weak, nullptr);
  ctx.check(placed.threshold >= 0, "no single-step threshold on inst %d", c);
  tb.mem(c).add_fault(placed);
}

// offset of the last op of `step` on the lane of `shape`, unfrozen
uint64_t last_op_of_step(const MarginRun& run, Shape shape, int step) {
  uint64_t last = 0;
  for (const ModelOp& op : run.lane.at(static_cast<int>(shape)).ops)
    if (op.step == step && op_visible(shape, op)) last = op.offset;
  return last;
}

const MarginSpan& span_of(const MarginRun& run, Shape shape, int step) {
  const std::vector<MarginSpan>& spans = run.lane.at(static_cast<int>(shape)).spans;
  for (const MarginSpan& span : spans)
    if (span.step == step) return span;
  return spans.back();
}

void check_functional_after(Tb& tb, TestCtx& ctx) {
  const uint64_t mismatches = tb.func_mismatches();
  const uint64_t from = tb.cycle();
  tb.func_traffic((1ull << tb.num_inst()) - 1, 0.5);
  tb.tick(400);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the run",
            as_ull(tb.func_mismatches() - mismatches));
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    ctx.check(count_func_ops(tb, inst, from) > 0, "inst %d: no functional op after the run", inst);
    for (const PinOp& op : tb.pin_ops(inst))
      if (op.cycle >= from && op.func && op.margin != kFunctional) {
        ctx.fail("inst %d: functional op in cycle %llu at margin %x, functional input %x", inst,
                 as_ull(op.cycle), static_cast<unsigned>(op.margin),
                 static_cast<unsigned>(kFunctional));
        break;
      }
  }
}

// hold pin high in cycles [from, until), frozen at the pins from from + 2 to until + 1
void hold_window(Tb& tb, MarginRun& run, int ctrl, uint64_t from, uint64_t until) {
  tick_to(tb, from);
  tb.set_hold(ctrl, true);
  tick_to(tb, until);
  tb.set_hold(ctrl, false);
  for (uint64_t cycle = from + 2; cycle < until + 2; ++cycle) run.frozen.push_back(cycle - run.s);
}

// CMD.ABORT acting at `edge`, two cycles after its transfer starts
uint64_t abort_at(Tb& tb, TestCtx& ctx, uint64_t edge) {
  tick_to(tb, edge - 2);
  bool err = false;
  const uint64_t seen = cmd_write(tb, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused during the run");
  ctx.check(seen == edge, "ABORT acted at edge %llu, planned %llu", as_ull(seen), as_ull(edge));
  return seen;
}

// Abort timing and the exit of the margin pins, for an abort whose write
// acted at `edge`.
void check_abort(Tb& tb, TestCtx& ctx, MarginRun& run, uint64_t edge) {
  const uint64_t limit = edge + 4 * kAbortMax;
  while (!tb.done() && tb.cycle() < limit) tb.tick();
  ctx.check(tb.done_rise_cycle() > edge && tb.done_rise_cycle() <= edge + kAbortMax,
            "mbist_done rose in cycle %llu, abort edge %llu", as_ull(tb.done_rise_cycle()),
            as_ull(edge));
  tb.tick(40);

  run.partial = true;
  run.abort_edge = edge;
  margin_evaluate(tb, ctx, run);
  const uint64_t gap = static_cast<uint64_t>(run.sweep.gap);
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const std::vector<PinOp> pins = march_test_ops(tb, inst);

    // every op in the input register by the edge completes, none from edge + 3
    LaneCfg cfg = margin_lane_cfg(run, shape);
    size_t needed = 0;
    for (const ModelOp& op : run_lane(cfg, nullptr, run.frozen).ops)
      if (op_visible(shape, op) && run.s + op.offset <= edge) ++needed;
    ctx.check(pins.size() >= needed, "inst %d: %zu test ops at the pins, %zu reached the pins by "
              "the abort edge %llu", inst, pins.size(), needed, as_ull(edge));
    const uint64_t last = pins.empty() ? 0 : pins.back().cycle;
    ctx.check(last < edge + kAbortQuiet, "inst %d: test op in cycle %llu, abort edge %llu", inst,
              as_ull(last), as_ull(edge));

    // the exit change: the first cycle after the edge without an op, then G quiet cycles
    const std::vector<MarginChange>& changes = tb.margin_changes(inst);
    if (!ctx.check(!changes.empty() && changes.back().value == kFunctional,
                   "inst %d: margin pins not back on the functional value after the abort", inst))
      continue;
    const uint64_t exit = changes.back().cycle;
    uint64_t fall = 0;
    for (const auto& active : tb.test_active_edges(inst))
      if (!active.second) fall = active.first;
    margin_check_quiet(tb, ctx, inst, run.sweep.gap, run.invoke_cycle);
    ctx.check(fall + 1 >= exit + gap && fall <= tb.done_rise_cycle(),
              "inst %d: mbist_test_active fell in cycle %llu, exit change in %llu, G %llu, "
              "mbist_done in %llu", inst, as_ull(fall), as_ull(exit), as_ull(gap),
              as_ull(tb.done_rise_cycle()));

    // A lane that ended its sweep before the abort left on its own. The
    // others leave in the cycle after the collar leaves test, at most 3
    // cycles after the edge and after the last test op.
    if (exit < edge) continue;
    ctx.check(exit > last && exit <= edge + kAbortQuiet,
              "inst %d: exit change in cycle %llu, last test op %llu, abort edge %llu", inst,
              as_ull(exit), as_ull(last), as_ull(edge));
    ctx.check(fall <= exit + gap, "inst %d: mbist_test_active fell in cycle %llu, %llu cycles after "
              "the exit change of the abort (G %llu)", inst, as_ull(fall), as_ull(fall - exit),
              as_ull(gap));
    ctx.check(tb.done_rise_cycle() + 1 >= exit + gap,
              "mbist_done in cycle %llu before the exit gap of inst %d (change in %llu, G %llu)",
              as_ull(tb.done_rise_cycle()), inst, as_ull(exit), as_ull(gap));
  }

  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((status & (SMB_ST_DONE | SMB_ST_ABORTED | SMB_ST_BUSY)) == (SMB_ST_DONE | SMB_ST_ABORTED),
            "STATUS 0x%08x after the abort", status);
  const uint32_t aborted = apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(aborted == 1u << run.plan.group, "GROUP_ABORTED 0x%04x, group %d", aborted,
            run.plan.group);

  // the hold, when there is one, is known, so the prefix keeps its cycles
  MarginChecks checks;
  checks.done = false;
  margin_check(tb, ctx, run, checks);
}

}  // namespace

// ============================================================================
// Hold
// ============================================================================
// Hold windows that start at a random cycle of a step gap of the shape A
// lane and at its last op of a step. The gap slots freeze with the lane.
SMB_TEST(margin_hold_in_gap, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x5851F42D4C957F2Dull + 101);
  for (int gap : {4, 2}) {
    const int ctrl = gap == 4 ? 2 : 1;
    MarginRun run = freeze_run(tb, ctrl, 6 + gap, gap, true);
    freeze_faults(tb, ctx, run, random);
    margin_program(tb, ctx, run);
    margin_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;

    uint64_t shift = 0;
    std::vector<std::pair<uint64_t, uint64_t>> windows;
    for (int step = 0; step < 3; ++step) {
      const MarginSpan& span = span_of(run, Shape::A, step);
      const uint64_t first = step == 1 ? last_op_of_step(run, Shape::A, step)
                                       : span.end + random() % static_cast<uint64_t>(gap);
      const uint64_t length = 1 + random() % 20;
      const uint64_t from = run.s + first + shift - 2;
      hold_window(tb, run, ctrl, from, from + length);
      windows.push_back({from, from + length});
      shift += length;
    }
    if (!margin_finish(tb, ctx, run, margin_watchdog(run))) return;
    margin_check(tb, ctx, run);
    for (const auto& window : windows)
      for (int inst : run.plan.members)
        ctx.check(count_test_ops(tb, inst, window.first + 2, window.second + 1) == 0,
                  "inst %d: test op while held (%llu to %llu)", inst, as_ull(window.first),
                  as_ull(window.second));
    check_functional_after(tb, ctx);
    if (ctx.failures()) {
      ctx.note("G %d, s %llu, holds from %llu, %llu, %llu", gap, as_ull(run.s),
               as_ull(windows[0].first), as_ull(windows[1].first), as_ull(windows[2].first));
      return;
    }
  }
}

// ============================================================================
// Abort
// ============================================================================
SMB_TEST(margin_abort_in_gap, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x2545F4914F6CDD1Dull + 7);
  MarginRun run = freeze_run(tb, 0, 4, 4, false);
  freeze_faults(tb, ctx, run, random);
  margin_program(tb, ctx, run);
  margin_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;
  const MarginSpan& span = span_of(run, Shape::A, 1);
  // one to three cycles after the END, so the change it carries is at the pins
  const uint64_t edge = abort_at(tb, ctx, run.s + span.end + 1 + random() % 3);
  check_abort(tb, ctx, run, edge);
  check_functional_after(tb, ctx);
  ctx.note("abort edge %llu, END of step 1 on shape A in %llu", as_ull(edge),
           as_ull(run.s + span.end));
}

SMB_TEST(margin_abort_at_last_op, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0xBF58476D1CE4E5B9ull + 11);
  MarginRun run = freeze_run(tb, 3, 12, 3, false);
  freeze_faults(tb, ctx, run, random);
  margin_program(tb, ctx, run);
  margin_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;
  const uint64_t edge = abort_at(tb, ctx, run.s + last_op_of_step(run, Shape::A, 2));
  check_abort(tb, ctx, run, edge);
  check_functional_after(tb, ctx);
}

// Held from a random cycle of a step gap, then aborted while still held: the
// collars count their exit gap while held.
SMB_TEST(margin_abort_held_in_gap, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x94D049BB133111EBull + 13);
  const int ctrl = 1;
  MarginRun run = freeze_run(tb, ctrl, 2, 4, false);
  freeze_faults(tb, ctx, run, random);
  margin_program(tb, ctx, run);
  margin_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const MarginSpan& span = span_of(run, Shape::A, 0);
  const uint64_t from = run.s + span.end + 1 + random() % 3 - 2;
  tick_to(tb, from);
  tb.set_hold(ctrl, true);
  const uint64_t edge = abort_at(tb, ctx, from + 6 + random() % 8);
  tb.tick(static_cast<int>(5 + random() % 20));
  const uint64_t until = tb.cycle();
  tb.set_hold(ctrl, false);
  for (uint64_t cycle = from + 2; cycle < until + 2; ++cycle) run.frozen.push_back(cycle - run.s);
  check_abort(tb, ctx, run, edge);
  for (int inst : run.plan.members)
    ctx.check(count_test_ops(tb, inst, from + 2, tb.cycle()) == 0,
              "inst %d: test op after the hold rose in cycle %llu", inst, as_ull(from));
  check_functional_after(tb, ctx);
  ctx.note("hold from %llu to %llu, abort edge %llu, END of step 0 in %llu", as_ull(from),
           as_ull(until), as_ull(edge), as_ull(run.s + span.end));
}

// ============================================================================
// Diagnosis stop
// ============================================================================
// A0 fails the last three reads of every step (stuck cells at words 0 to 2,
// read last by the final down element) and STOP_COUNT 1 stops it at every
// fail, so stops fall on a step's last ops and in the gap after them.
SMB_TEST(margin_stop_resume, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 19);
  const int ctrl = 2;
  MarginRun run = freeze_run(tb, ctrl, 8, 4, true);
  freeze_faults(tb, ctx, run, random);
  const int a = tb.first_of(Shape::A);
  tb.mem(a).clear_faults();
  const Topo& topo = run.plan.topo[static_cast<int>(Shape::A)];
  const PassGeom main = lane_passes(Shape::A, topo).back();
  for (uint32_t addr = 0; addr < 3; ++addr) {
    const int bit = static_cast<int>(random() % 72);
    const bool background = pin_word(Shape::A, topo, main, addr, 0, 1, false).get(bit);
    tb.mem(a).add_fault(stuck_pin_fault(tb.mem(a), addr, bit, background ? 0 : 1));
  }

  margin_program(tb, ctx, run);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_STOP, "LOG_MODE");
  apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(a), "DIAG_INST");
  apb_write_ok(tb, ctx, SMB_STOP_COUNT, 1, "STOP_COUNT");
  margin_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  std::vector<RecordBeats> drained;
  std::vector<uint64_t> stops;
  std::vector<uint64_t> resumes;
  const uint64_t limit = tb.cycle() + margin_watchdog(run) + 20000;
  while (!tb.done() && tb.cycle() < limit) {
    tb.tick();
    if (!((tb.paused() >> ctrl) & 1u)) continue;
    stops.push_back(tb.cycle());
    tb.tick(static_cast<int>(random() % 12));
    const uint32_t status = log_status(tb, ctx);
    ctx.check((status & SMB_LST_STOPPED(ctrl)) != 0, "LOG_STATUS 0x%08x while paused", status);
    log_drain(tb, ctx, drained);
    bool err = false;
    resumes.push_back(cmd_write(tb, SMB_CMD_RESUME(ctrl), &err) - 1);
    if (!ctx.check(!err, "RESUME refused while stopped")) return;
    tb.tick(2);
  }
  if (!ctx.check(tb.done(), "mbist_done did not rise by cycle %llu", as_ull(limit))) return;
  tb.tick(4);
  log_drain(tb, ctx, drained);

  margin_evaluate(tb, ctx, run);
  MarginChecks checks;
  checks.pins = false;
  checks.done = false;
  checks.exact = false;
  checks.log = false;
  margin_check(tb, ctx, run, checks);

  LogConfig cfg;
  cfg.mode = LogMode::Stop;
  cfg.diag_inst = a;
  const LogOutcome outcome = fail_tree(run.records, cfg);
  log_check_records(ctx, "stop-mode log", drained, outcome.logged);
  const std::vector<size_t> model_stops = stop_records(outcome.logged, 1, resumes);
  ctx.check(stops.size() == model_stops.size() && stops.size() >= 4,
            "%zu stops, the model stops %zu times over %zu diagnosis fails", stops.size(),
            model_stops.size(), outcome.logged.size());

  // A step of March C+ starts with an op G cycles after its change, so a
  // later first op means a stop froze the gap.
  size_t frozen_gaps = 0;
  const std::vector<MarginChange>& changes = tb.margin_changes(a);
  const std::vector<PinOp> pins = march_test_ops(tb, a);
  for (size_t k = 1; k + 1 < changes.size(); ++k) {
    const auto next = std::find_if(pins.begin(), pins.end(), [&](const PinOp& op) {
      return op.cycle > changes[k].cycle;
    });
    if (next != pins.end() && next->cycle > changes[k].cycle + run.sweep.gap) ++frozen_gaps;
  }
  ctx.check(frozen_gaps > 0, "no stop froze a step gap of inst %d (%zu stops)", a, stops.size());
  ctx.note("%zu stops, %zu step gaps frozen", stops.size(), frozen_gaps);
  check_functional_after(tb, ctx);
}
