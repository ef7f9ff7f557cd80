// ============================================================================
// tests_hold.cpp : hold pin and retention pause timing at the pins
// ============================================================================
#include <algorithm>
#include <random>
#include <vector>

#include "march_util.h"

namespace {

std::vector<int> all_instances(const Tb& tb) {
  std::vector<int> list;
  for (int inst = 0; inst < tb.num_inst(); ++inst) list.push_back(inst);
  return list;
}

// hold pin high in cycles [from, until)
struct HoldWindow {
  uint64_t from;
  uint64_t until;
};

void drive_hold(Tb& tb, TestCtx& ctx, int ctrl, const HoldWindow& window) {
  if (!ctx.check(tb.cycle() <= window.from, "hold window at %llu is already past (cycle %llu)",
                 static_cast<unsigned long long>(window.from),
                 static_cast<unsigned long long>(tb.cycle())))
    return;
  tb.tick(static_cast<int>(window.from - tb.cycle()));
  tb.set_hold(ctrl, true);
  tb.tick(static_cast<int>(window.until - window.from));
  tb.set_hold(ctrl, false);
}

// A hold high in cycle h freezes the pins from h+2, and a hold low from r lets
// the next op through at r+2.
void add_frozen(MarchRun& run, const HoldWindow& window) {
  for (uint64_t cycle = window.from + 2; cycle < window.until + 2; ++cycle)
    run.frozen.push_back(cycle - run.s);
}

void stick_cells(Tb& tb, const std::vector<int>& members, std::mt19937_64& random,
                 const MarchGroup& plan) {
  for (int inst : members) {
    MacroModel& mem = tb.mem(inst);
    mem.clear_faults();
    if (tb.shape_of(inst) == Shape::D) continue;
    const PassGeom main = lane_passes(mem.shape(), plan.topo[static_cast<int>(mem.shape())]).back();
    Fault fault;
    fault.kind = Fault::StuckAt;
    const uint32_t addr = static_cast<uint32_t>(random() % main.words);
    fault.prow = mem.prow_of(addr, false);
    fault.pcol = mem.pcol_of(addr, static_cast<int>(random() % mem.data_w()));
    fault.value = static_cast<int>(random() & 1);
    mem.add_fault(fault);
  }
}

// explicit pin checks around one hold window
void check_window(Tb& tb, TestCtx& ctx, const std::vector<int>& members, const HoldWindow& window,
                  int probe, bool op_before, bool next_at_release) {
  for (int inst : members) {
    for (const PinOp& op : march_test_ops(tb, inst))
      if (op.cycle >= window.from + 2 && op.cycle <= window.until + 1) {
        ctx.fail("inst %d: op at cycle %llu while held (hold %llu..%llu)", inst,
                 static_cast<unsigned long long>(op.cycle),
                 static_cast<unsigned long long>(window.from),
                 static_cast<unsigned long long>(window.until - 1));
        return;
      }
  }
  bool before = false;
  bool after = false;
  for (const PinOp& op : march_test_ops(tb, probe)) {
    before |= op.cycle == window.from + 1;
    after |= op.cycle == window.until + 2;
  }
  if (op_before)
    ctx.check(before, "inst %d: no op completes in cycle h+1 = %llu", probe,
              static_cast<unsigned long long>(window.from + 1));
  if (next_at_release)
    ctx.check(after, "inst %d: no op at r+2 = %llu", probe,
              static_cast<unsigned long long>(window.until + 2));
}

// offset of the op of lane `shape` that matches the tags, unfrozen
uint64_t op_offset(const MarchRun& run, Shape shape, int pass, int bg, int instr, bool last,
                   uint32_t nth) {
  const LaneResult& lane = run.lane.at(static_cast<int>(shape));
  uint64_t found = ~0ull;
  uint32_t seen = 0;
  for (const ModelOp& op : lane.ops) {
    if (op.pass != pass || op.instr != instr || op.bg != bg) continue;
    found = op.offset;
    if (!last && seen++ == nth) break;
  }
  return found;
}

std::vector<uint32_t> pause_program(uint32_t cycles) {
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0,r0")),
          encode_pause(cycles),
          encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1,r1")),
          encode_pause(cycles),
          encode_element(AddrOrder::ColumnFast, true, parse_ops("r1,w0,r0")),
          encode_end()};
}

// idle cycles at the pins between the last op of `before` and the first of `after`
void check_pause_gaps(Tb& tb, TestCtx& ctx, const MarchRun& run, uint64_t expected) {
  for (int inst : run.plan.members) {
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    std::vector<ModelOp> model;
    for (const ModelOp& op : run.result.at(inst).ops)
      if (op_visible(tb.shape_of(inst), op)) model.push_back(op);
    if (pins.size() != model.size()) continue;
    int gaps = 0;
    for (size_t k = 1; k < pins.size(); ++k) {
      if (model[k].pass != model[k - 1].pass || model[k].instr == model[k - 1].instr) continue;
      const uint64_t idle = pins[k].cycle - pins[k - 1].cycle - 1;
      ++gaps;
      ctx.check(idle == expected, "inst %d: %llu idle cycles across the pause before cycle %llu, "
                "expected %llu", inst, static_cast<unsigned long long>(idle),
                static_cast<unsigned long long>(pins[k].cycle),
                static_cast<unsigned long long>(expected));
    }
    const Shape shape = tb.shape_of(inst);
    const int passes =
        static_cast<int>(lane_passes(shape, run.plan.topo[static_cast<int>(shape)]).size());
    ctx.check(gaps == 2 * passes, "inst %d: %d pause gaps seen", inst, gaps);
  }
}

}  // namespace

// ============================================================================
// Hold
// ============================================================================
SMB_TEST(hold_boundary_and_mid_element, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 6364136223846793005ull + 1);
  const std::vector<int> members = all_instances(tb);
  const int ctrl = 2;
  MarchGroup plan = march_group(ctrl, 6, members, 3);
  plan.bg_count = 2;
  plan.bg_kind[0] = 0;
  plan.bg_kind[1] = 1;
  stick_cells(tb, members, random, plan);

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  // spare-to-main step, end of M1 and the middle of M3, on the shape A lane
  const int probe = tb.first_of(Shape::A);
  const uint64_t spare_end = op_offset(run, Shape::A, 0, 1, 5, true, 0);
  const uint64_t m1_end = op_offset(run, Shape::A, 1, 0, 1, true, 0);
  const uint64_t m3_mid = op_offset(run, Shape::A, 1, 0, 3, false, 37);
  const uint64_t targets[3] = {spare_end, m1_end, m3_mid};
  const bool next_at_release[3] = {false, true, true};

  std::vector<HoldWindow> windows;
  uint64_t shift = 0;
  for (int k = 0; k < 3; ++k) {
    const uint64_t last_op = run.s + targets[k] + shift;
    const uint64_t length = 1 + random() % 40;
    windows.push_back({last_op - 1, last_op - 1 + length});
    shift += length;
  }

  // a hold on another controller must change nothing
  tb.set_hold((ctrl + 1) % 4, true);
  for (const HoldWindow& window : windows) {
    drive_hold(tb, ctx, ctrl, window);
    add_frozen(run, window);
  }
  tb.set_hold((ctrl + 1) % 4, false);

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  for (int k = 0; k < 3; ++k)
    check_window(tb, ctx, members, windows[k], probe, true, next_at_release[k]);
  MarchChecks checks;
  checks.gaps = false;
  checks.march = false;
  march_check(tb, ctx, run, checks);
  ctx.check(run.frozen.size() == shift, "frozen %zu cycles, held %llu", run.frozen.size(),
            static_cast<unsigned long long>(shift));
}

SMB_TEST(hold_random_windows, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 7);
  for (int trial = 0; trial < 3; ++trial) {
    const Shape shapes[3] = {Shape::A, Shape::B, Shape::C};
    std::vector<int> members = march_members_of(tb, shapes[trial]);
    for (int inst : march_members_of(tb, Shape::D)) members.push_back(inst);
    const int ctrl = trial;
    MarchGroup plan = march_group(ctrl, 10 + trial, members, 3);
    plan.bg_count = 1 + trial;
    plan.bg_kind[0] = 4;
    plan.bg_kind[1] = 2;
    plan.bg_kind[2] = 3;
    plan.seed = static_cast<uint32_t>(random());
    stick_cells(tb, members, random, plan);

    MarchRun run;
    run.plan = plan;
    march_program(tb, ctx, plan);
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;

    // windows start at random points, released after random delays
    std::vector<HoldWindow> windows;
    uint64_t at = tb.cycle() + random() % 50;
    const uint64_t stop = run.s + run.cmax - 60;
    while (at < stop && windows.size() < 6) {
      const uint64_t length = 1 + random() % 30;
      windows.push_back({at, at + length});
      at += length + 1 + random() % (run.cmax / 4);
    }
    for (const HoldWindow& window : windows) {
      drive_hold(tb, ctx, ctrl, window);
      add_frozen(run, window);
    }

    if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
    for (const HoldWindow& window : windows)
      check_window(tb, ctx, members, window, members[0], false, false);
    MarchChecks checks;
    checks.gaps = false;
    checks.march = false;
    march_check(tb, ctx, run, checks);
    if (ctx.failures()) {
      ctx.note("trial %d: %zu hold windows, first at %llu", trial, windows.size(),
               static_cast<unsigned long long>(windows.empty() ? 0 : windows[0].from));
      return;
    }
  }
}

// ============================================================================
// Retention pause
// ============================================================================
SMB_TEST(retention_pause, CFG_REDUCED) {
  const uint32_t lengths[3] = {1, 2, 100};
  for (int k = 0; k < 3; ++k) {
    const std::vector<int> members = all_instances(tb);
    MarchGroup plan = march_group(k, 2 * k + 1, members, 3);
    plan.prog = reg::PROG_USER;
    plan.ucode = pause_program(lengths[k]);
    for (int inst : members) tb.mem(inst).clear_faults();

    MarchRun run;
    run.plan = plan;
    if (!march_run(tb, ctx, run)) return;
    MarchChecks checks;
    checks.gaps = false;
    checks.march = false;
    march_check(tb, ctx, run, checks);
    check_pause_gaps(tb, ctx, run, lengths[k]);
    if (ctx.failures()) {
      ctx.note("PAUSE %u", lengths[k]);
      return;
    }
  }
}

SMB_TEST(retention_pause_with_hold, CFG_REDUCED) {
  // a freeze inside a pause lengthens it by the frozen cycles
  const std::vector<int> members = all_instances(tb);
  const int ctrl = 1;
  MarchGroup plan = march_group(ctrl, 12, members, 3);
  plan.prog = reg::PROG_USER;
  plan.ucode = pause_program(100);
  for (int inst : members) tb.mem(inst).clear_faults();

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  // first pause of the main pass on the shape A lane
  const LaneResult& lane = run.lane.at(static_cast<int>(Shape::A));
  uint64_t pause_start = 0;
  for (const ModelStep& step : lane.steps)
    if (step.pass == 1 && step.kind == InstrKind::Pause) {
      pause_start = step.start;
      break;
    }
  const HoldWindow window = {run.s + pause_start + 30, run.s + pause_start + 55};
  drive_hold(tb, ctx, ctrl, window);
  add_frozen(run, window);

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  MarchChecks checks;
  checks.gaps = false;
  checks.march = false;
  march_check(tb, ctx, run, checks);

  const std::vector<PinOp> pins = march_test_ops(tb, tb.first_of(Shape::A));
  uint64_t longest = 0;
  for (size_t k = 1; k < pins.size(); ++k)
    longest = std::max(longest, pins[k].cycle - pins[k - 1].cycle - 1);
  ctx.check(longest == 125, "longest idle stretch on shape A is %llu, expected 100 + 25",
            static_cast<unsigned long long>(longest));
}

SMB_TEST(retention_pause_fail_edge, CFG_REDUCED) {
  // the last op before each pause is r0 of the last word, which stuck-at-1
  // cells fail (solid background is physical zero)
  const uint32_t lengths[2] = {1, 100};
  for (int k = 0; k < 2; ++k) {
    const std::vector<int> members = all_instances(tb);
    MarchGroup plan = march_group(3 - k, 4 + k, members, 3);
    plan.prog = reg::PROG_USER;
    plan.ucode = pause_program(lengths[k]);

    for (int inst : members) {
      MacroModel& mem = tb.mem(inst);
      mem.clear_faults();
      const Shape shape = tb.shape_of(inst);
      if (shape == Shape::D) continue;
      const int local = inst - tb.first_of(shape);
      const std::vector<PassGeom> passes = lane_passes(shape, plan.topo[static_cast<int>(shape)]);
      const PassGeom& pass = (shape == Shape::A && local >= 2) ? passes.front() : passes.back();
      Fault fault;
      fault.kind = Fault::StuckAt;
      fault.prow = mem.prow_of(pass.words - 1, pass.spare);
      fault.pcol = mem.pcol_of(pass.words - 1, (7 * inst) % mem.data_w());
      fault.value = (local & 1) ? 0 : 1;
      mem.add_fault(fault);
    }

    MarchRun run;
    run.plan = plan;
    if (!march_run(tb, ctx, run)) return;
    MarchChecks checks;
    checks.gaps = false;
    checks.march = false;
    march_check(tb, ctx, run, checks);
    check_pause_gaps(tb, ctx, run, lengths[k]);

    // the stuck-at-1 members fail on the cycle before the pause starts
    for (int inst : members) {
      const Shape shape = tb.shape_of(inst);
      if (shape == Shape::D || ((inst - tb.first_of(shape)) & 1)) continue;
      const LaneResult& result = run.result.at(inst);
      bool edge = false;
      for (const ModelFail& fail : result.fails) {
        if (fail.instr != 0 || fail.op != 1) continue;
        for (const ModelStep& step : result.steps)
          edge |= step.kind == InstrKind::Pause && step.pass == fail.pass &&
                  step.start == fail.offset + 1;
      }
      ctx.check(edge, "inst %d: model has no fail on the cycle before a pause", inst);
    }
    if (ctx.failures()) {
      ctx.note("PAUSE %u", lengths[k]);
      return;
    }
  }
}
