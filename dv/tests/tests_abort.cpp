// ============================================================================
// tests_abort.cpp : abort of running, queued and held groups
// ============================================================================
#include <algorithm>

#include "sched_util.h"

namespace {

constexpr uint64_t kAbortQuiet = 3;
constexpr uint64_t kAbortMax   = 16;

uint64_t all_instances(const Tb& tb) { return (1ull << tb.num_inst()) - 1; }

// Ticks until mbist_done, then checks the abort timing at the pins.
void check_abort_timing(Tb& tb, TestCtx& ctx, uint64_t edge) {
  while (!tb.done() && tb.cycle() < edge + 4 * kAbortMax) tb.tick();
  ctx.check(tb.done(), "mbist_done not high %llu cycles after the abort edge %llu",
            static_cast<unsigned long long>(tb.cycle() - edge),
            static_cast<unsigned long long>(edge));
  ctx.check(tb.done_rise_cycle() > edge && tb.done_rise_cycle() <= edge + kAbortMax,
            "mbist_done rose in cycle %llu, abort edge %llu",
            static_cast<unsigned long long>(tb.done_rise_cycle()),
            static_cast<unsigned long long>(edge));
  tb.tick(40);
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const uint64_t late = first_test_op(tb, inst, edge + kAbortQuiet);
    ctx.check(late == kSchedNever, "instance %d: test op in cycle %llu, abort edge %llu", inst,
              static_cast<unsigned long long>(late), static_cast<unsigned long long>(edge));
  }
}

void check_abort_status(Tb& tb, TestCtx& ctx, uint32_t aborted, uint32_t done, uint32_t started) {
  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((status & SMB_ST_DONE) && (status & SMB_ST_ABORTED) &&
                !(status & (SMB_ST_BUSY | SMB_ST_FAIL)) && !tb.busy() && !tb.fail(),
            "STATUS 0x%08x after the abort, expected DONE and ABORTED", status);
  const uint32_t group_aborted = apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(group_aborted == aborted, "GROUP_ABORTED %s, expected %s",
            mask_text(group_aborted).c_str(), mask_text(aborted).c_str());
  const uint32_t group_done = apb_read_ok(tb, ctx, SMB_GROUP_DONE, "GROUP_DONE");
  ctx.check((group_done & done) == done, "GROUP_DONE %s misses %s", mask_text(group_done).c_str(),
            mask_text(done).c_str());
  const uint32_t group_started = apb_read_ok(tb, ctx, SMB_GROUP_STARTED, "GROUP_STARTED");
  ctx.check(group_started == started, "GROUP_STARTED %s, expected %s",
            mask_text(group_started).c_str(), mask_text(started).c_str());
}

// Every collar is back on its functional path.
void check_functional_restored(Tb& tb, TestCtx& ctx) {
  const uint64_t from = tb.cycle();
  const uint64_t mismatches = tb.func_mismatches();
  tb.func_traffic(all_instances(tb), 0.5);
  tb.tick(400);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the abort",
            static_cast<unsigned long long>(tb.func_mismatches() - mismatches));
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    ctx.check(count_func_ops(tb, inst, from) > 0,
              "instance %d: no functional op at the pins after the abort", inst);
    ctx.check(first_test_op(tb, inst, from) == kSchedNever,
              "instance %d: test op during functional traffic after the abort", inst);
  }
}

// A short clean run after the abort clears ABORTED.
void check_next_run(Tb& tb, TestCtx& ctx) {
  RunConfig config(tb.num_inst());
  config.add_group(9, 2);
  config.add_member(tb.first_of(Shape::C), 9, 1);
  RunMonitor monitor(tb, ctx, config.budget);
  run_built_in(tb, ctx, config, monitor);
}

}  // namespace

// ============================================================================
// Abort with two controllers running and groups queued
// ============================================================================
SMB_TEST(abort_concurrent, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);

  RunConfig config(tb.num_inst());
  config.row_bits[SMB_SHAPE_A] = 3;
  config.budget = 30;
  config.add_group(0, 0);
  config.add_member(a + 0, 0, 10);
  config.add_member(b + 0, 0, 2);
  config.add_group(1, 1);
  config.add_member(a + 1, 1, 10);
  config.add_member(c + 0, 1, 3);
  config.add_group(2, 0);
  config.add_member(a + 2, 2, 5);
  config.add_group(3, 2);
  config.add_member(a + 3, 3, 15);
  config.add_group(4, 3, SMB_PROG_ROM_READ);
  config.add_member(d + 0, 4, 5);
  program_run(tb, ctx, config);

  tb.clear_monitors();
  bool err = false;
  cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");

  // groups 0 and 1 well under way, group 4 done, 2 and 3 queued
  RunMonitor monitor(tb, ctx, config.budget);
  monitor.set_polls({SMB_GROUP_DONE, SMB_ACTIVE_WEIGHT});
  auto ready = [&] {
    const uint64_t first_0 = first_test_op(tb, a + 0);
    const uint64_t first_1 = first_test_op(tb, a + 1);
    if (first_0 == kSchedNever || first_1 == kSchedNever) return false;
    if (tb.cycle() < std::max(first_0, first_1) + 150) return false;
    for (const Poll& poll : monitor.polls()) {
      if (poll.addr == SMB_GROUP_DONE && ((poll.value >> 4) & 1u)) return true;
    }
    return false;
  };
  while (!ready() && tb.cycle() < 20000 && !tb.done()) monitor.step();
  monitor.finish_poll();
  ctx.check(ready() && !tb.done(), "run never reached two running groups with group 4 done");

  const uint64_t edge = cmd_write(tb, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused during the run");
  check_abort_timing(tb, ctx, edge);
  check_abort_status(tb, ctx, 0x000F, 1u << 4, (1u << 0) | (1u << 1) | (1u << 4));
  for (int inst : {a + 2, a + 3}) {
    ctx.check(first_test_op(tb, inst) == kSchedNever, "queued instance %d saw a test op", inst);
  }
  check_pin_budget(tb, ctx, config, kSchedDoneDelay);

  check_functional_restored(tb, ctx);
  check_next_run(tb, ctx);
}

// ============================================================================
// Abort with controllers held by pin and by HOLD
// ============================================================================
SMB_TEST(abort_while_held, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);

  RunConfig config(tb.num_inst());
  config.row_bits[SMB_SHAPE_A] = 4;
  config.row_bits[SMB_SHAPE_B] = 4;
  config.row_bits[SMB_SHAPE_C] = 5;
  config.add_group(0, 0);
  config.add_member(a, 0, 1);
  config.add_group(1, 1);
  config.add_member(b, 1, 1);
  config.add_group(2, 2);
  config.add_member(c, 2, 1);
  program_run(tb, ctx, config);

  tb.clear_monitors();
  bool err = false;
  cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");
  while (tb.cycle() < 20000 &&
         (first_test_op(tb, a) == kSchedNever || first_test_op(tb, b) == kSchedNever ||
          first_test_op(tb, c) == kSchedNever)) {
    tb.tick();
  }
  tb.tick(100);

  // controller 0 by pin, controller 1 by HOLD
  const uint64_t pin_high = tb.cycle();
  tb.set_hold(0, true);
  const uint64_t soft_edge = write_edge(tb, SMB_HOLD, 0x2, &err);
  ctx.check(!err, "HOLD write refused during the run");
  tb.tick(10);
  const uint64_t held_a = first_test_op(tb, a, pin_high + 2);
  const uint64_t held_b = first_test_op(tb, b, soft_edge + 2);
  ctx.check(held_a == kSchedNever, "instance %d: op in cycle %llu, hold pin high from cycle %llu",
            a, static_cast<unsigned long long>(held_a), static_cast<unsigned long long>(pin_high));
  ctx.check(held_b == kSchedNever, "instance %d: op in cycle %llu, HOLD written at edge %llu", b,
            static_cast<unsigned long long>(held_b), static_cast<unsigned long long>(soft_edge));
  ctx.check(first_test_op(tb, c, tb.cycle() - 5) != kSchedNever,
            "controller 2 stopped although it is not held");
  ctx.check(!tb.done(), "run ended before the abort");

  const uint64_t edge = cmd_write(tb, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused during the run");
  check_abort_timing(tb, ctx, edge);
  check_abort_status(tb, ctx, 0x0007, 0, 0x0007);

  // the discarded operations never come back
  tb.set_hold(0, false);
  apb_write_ok(tb, ctx, SMB_HOLD, 0x0, "HOLD");
  tb.tick(100);
  for (int inst : {a, b, c}) {
    const uint64_t late = first_test_op(tb, inst, edge + kAbortQuiet);
    ctx.check(late == kSchedNever, "instance %d: test op in cycle %llu after the hold dropped",
              inst, static_cast<unsigned long long>(late));
  }

  check_functional_restored(tb, ctx);
  check_next_run(tb, ctx);
}

// ============================================================================
// Invoke and abort at reset release
// ============================================================================
// An invoke at the reset release is held for the boot load, and an abort
// cancels it before repair_ready rises, so no group ever starts.
SMB_TEST(sched_invoke_at_reset_release, CFG_REDUCED) {
  tb.set_rst_n(false);
  tb.tick(4);
  tb.set_apb_expect_waits(-1);
  tb.apb_start(true, SMB_CMD, SMB_CMD_INVOKE);
  tb.tick();
  const uint64_t pin_high = tb.cycle();
  tb.set_rst_n(true);

  // The transfer completes at the reset release, while the boot load of the
  // blank fuse array still runs, so the invoke is held.
  const uint64_t limit = tb.cycle() + 200;
  while (tb.apb_busy() && tb.cycle() < limit) tb.tick();
  const bool invoke_err = tb.apb_last_err();
  tb.set_apb_expect_waits(0);
  ctx.check(!tb.apb_busy(), "APB transfer across reset release never completed");
  ctx.check(!invoke_err, "INVOKE at reset release refused");
  const uint32_t held = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((held & SMB_ST_INVOKE_PENDING) && !(held & SMB_ST_REPAIR_READY) && !tb.repair_ready(),
            "STATUS 0x%08x during the boot load, expected INVOKE_PENDING without REPAIR_READY", held);

  // abort cancels the held invoke before the load finishes
  bool abort_err = false;
  const uint64_t edge = cmd_write(tb, SMB_CMD_ABORT, &abort_err);
  ctx.check(!abort_err, "ABORT refused");
  while (!tb.done() && tb.cycle() < edge + 4 * kAbortMax) tb.tick();
  ctx.check(tb.done_rise_cycle() > pin_high && tb.done_rise_cycle() <= edge + kAbortMax,
            "mbist_done rose in cycle %llu, abort edge %llu",
            static_cast<unsigned long long>(tb.done_rise_cycle()),
            static_cast<unsigned long long>(edge));
  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check(!(status & SMB_ST_INVOKE_PENDING) && (status & SMB_ST_DONE) && (status & SMB_ST_ABORTED) &&
                !(status & SMB_ST_BUSY),
            "STATUS 0x%08x after the abort of a held invoke", status);

  // boot load bound of section 21.3 for a blank array (one word read)
  const uint64_t chain = uint64_t(tb.num_of(Shape::A)) * 38 + uint64_t(tb.num_of(Shape::B)) * 28;
  const uint64_t bound = 32 + uint64_t(tb.fuse().latency() + 4) + chain +
                         uint64_t(tb.num_of(Shape::A) + tb.num_of(Shape::B)) + 16;
  while (!tb.repair_ready() && tb.cycle() < pin_high + 3 + bound + 8) tb.tick();
  ctx.check(tb.repair_ready() && tb.cycle() - 1 <= pin_high + 3 + bound,
            "repair_ready by cycle %llu, rst_n high from cycle %llu, bound %llu",
            static_cast<unsigned long long>(tb.cycle() - 1), static_cast<unsigned long long>(pin_high),
            static_cast<unsigned long long>(bound));
  tb.tick(20);
  ctx.check(!tb.busy(), "the cancelled invoke started a run when repair_ready rose");
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    ctx.check(first_test_op(tb, inst) == kSchedNever, "instance %d saw a test op", inst);
  }
}
