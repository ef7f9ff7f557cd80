// ============================================================================
// tests_log_diag_shapes.cpp : diagnosis of a shape B and a shape C instance
// ============================================================================
#include <vector>

#include "log_util.h"

namespace {

constexpr int kCtrl = 1;
constexpr int kGroup = 3;
constexpr int kRowBits = 2;
constexpr int kReads = 4;
constexpr uint32_t kDiagWords = 2;
constexpr uint32_t kOtherWords = 1;

// Stop mode without a stop count, with the diagnosis instance and one other
// member failing. The records, OVERFLOW and dyn_fail must equal the model.
void diagnose(Tb& tb, TestCtx& ctx, int diag) {
  const int a0 = tb.first_of(Shape::A);
  const int b0 = tb.first_of(Shape::B);
  const int c0 = tb.first_of(Shape::C);
  MarchGroup group = march_group(kCtrl, kGroup, {a0, b0, c0}, kRowBits);
  group.prog = SMB_PROG_USER;
  group.ucode = log_read_program(kReads);
  log_stick_io(tb, diag, group, 5, kDiagWords);
  log_stick_io(tb, a0, group, 2, kOtherWords);

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Stop;
  run.plan.diag_inst = diag;
  run.plan.stop_count = 0;
  log_program(tb, ctx, run.plan);
  ctx.check(apb_read_ok(tb, ctx, SMB_DIAG_INST, "DIAG_INST") == static_cast<uint32_t>(diag),
            "DIAG_INST does not read back %d", diag);
  log_invoke(tb, ctx, run);

  // a full log holds the controller until records are popped
  std::vector<RecordBeats> drained;
  const uint64_t watchdog = tb.cycle() + 100000;
  while (!(tb.done() && tb.done_rise_cycle() > run.invoke_edge)) {
    if (tb.cycle() > watchdog) {
      ctx.fail("no mbist_done, STATUS 0x%08x, LOG_STATUS 0x%08x", apb_read_ok(tb, ctx, SMB_STATUS, "STATUS"),
               log_status(tb, ctx));
      return;
    }
    if (tb.cycle() % 256 == 0 && (log_status(tb, ctx) & SMB_LST_HOLD(kCtrl)) != 0) log_drain(tb, ctx, drained);
    tb.tick();
  }
  tb.tick(20);
  log_drain(tb, ctx, drained);

  const LogExpect expect = log_expect(tb, ctx, run);
  log_check_dyn_fail(tb, ctx, expect);
  ctx.check(!expect.outcome.logged.empty(), "the model logs no record of instance %d", diag);
  const size_t matched = log_check_records(ctx, "log", drained, expect.outcome.logged);

  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == expect.outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(expect.outcome.overflow));
  const uint32_t status = log_status(tb, ctx);
  ctx.check(SMB_LST_COUNT(status) == 0 && (status & SMB_LST_EMPTY), "LOG_STATUS 0x%08x after the drain", status);
  ctx.check(tb.bitmap().valid_cycles() == 0, "m_bitmap_tvalid high in stop mode");
  ctx.note("instance %d: %zu fails, %zu records checked, %llu counted", diag, expect.fails.size(), matched,
           as_ull(expect.outcome.overflow));
}

}  // namespace

SMB_TEST(log_diag_shape_b, CFG_REDUCED) { diagnose(tb, ctx, tb.first_of(Shape::B)); }

SMB_TEST(log_diag_shape_c, CFG_REDUCED) { diagnose(tb, ctx, tb.first_of(Shape::C)); }
