// ============================================================================
// tests_wait.cpp : wait for release with lanes arriving apart
// ============================================================================
#include <algorithm>

#include "sched_util.h"

namespace {

constexpr int kCtrl  = 1;
constexpr int kGroup = 3;

struct WaitTracker {
  Tb&      tb;
  TestCtx& ctx;
  int      inst_a;
  int      inst_b;
  std::vector<uint64_t> paused_cycles;

  uint64_t ops_a() const { return count_test_ops(tb, inst_a, 0, kSchedNever); }
  uint64_t ops_b() const { return count_test_ops(tb, inst_b, 0, kSchedNever); }
  bool paused() const { return (tb.paused() >> kCtrl) & 1u; }

  // outputs read after a tick belong to the cycle before tb.cycle()
  void tick() {
    tb.tick();
    if (paused()) paused_cycles.push_back(tb.cycle() - 1);
  }

  // ticks until `until` holds, false on timeout
  template <typename Pred>
  bool run(Pred until, uint64_t max_cycles) {
    const uint64_t limit = tb.cycle() + max_cycles;
    while (!until()) {
      if (tb.cycle() >= limit) return false;
      tick();
    }
    return true;
  }

  uint64_t release(bool* err) {
    tb.apb_start(true, SMB_CMD, SMB_CMD_RELEASE(kCtrl));
    while (tb.apb_busy()) tick();
    *err = tb.apb_last_err();
    return tb.apb_last_ready_cycle() - 1;
  }
};

}  // namespace

// ============================================================================
// Wait for release, shape A and shape B in one group
// ============================================================================
SMB_TEST(wait_release_lanes, CFG_REDUCED) {
  const int inst_a = tb.first_of(Shape::A);
  const int inst_b = tb.first_of(Shape::B);

  RunConfig config(tb.num_inst());
  config.row_bits[SMB_SHAPE_A] = 5;
  config.row_bits[SMB_SHAPE_B] = 1;
  config.add_group(kGroup, kCtrl, SMB_PROG_USER);
  config.add_member(inst_a, kGroup, 3);
  config.add_member(inst_b, kGroup, 4);
  program_run(tb, ctx, config);

  // up (w0), WAIT, up (r0), END
  const uint32_t program[] = {
      SMB_UC_ELEMENT(SMB_ORDER_COL_FAST, SMB_DIR_UP, 1, SMB_OP_W0),
      SMB_UC_WAIT_INSTR,
      SMB_UC_ELEMENT(SMB_ORDER_COL_FAST, SMB_DIR_UP, 1, SMB_OP_R0),
      SMB_UC_END_INSTR,
  };
  for (int k = 0; k < 4; ++k) apb_write_ok(tb, ctx, SMB_UCODE(kCtrl, k), program[k], "UCODE");

  const uint64_t spare_a = spare_pass_words(SMB_SHAPE_A);
  const uint64_t spare_b = spare_pass_words(SMB_SHAPE_B);
  const uint64_t main_a  = main_pass_words(SMB_SHAPE_A, config.row_bits[SMB_SHAPE_A]);
  const uint64_t main_b  = main_pass_words(SMB_SHAPE_B, config.row_bits[SMB_SHAPE_B]);

  tb.clear_monitors();
  WaitTracker track{tb, ctx, inst_a, inst_b, {}};
  bool err = false;
  const uint64_t invoke = cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");

  // spare pass wait: both lanes arrive a few cycles apart
  if (!ctx.check(track.run([&] { return track.paused(); }, 4000),
                 "mbist_paused[%d] never rose for the spare pass wait", kCtrl)) {
    return;
  }
  for (int k = 0; k < 4; ++k) track.tick();
  ctx.check(track.ops_a() == spare_a && track.ops_b() == spare_b,
            "paused with %llu ops at A and %llu at B, expected %llu and %llu",
            static_cast<unsigned long long>(track.ops_a()),
            static_cast<unsigned long long>(track.ops_b()),
            static_cast<unsigned long long>(spare_a), static_cast<unsigned long long>(spare_b));
  const uint64_t arrive_1 = std::min(last_test_op(tb, inst_a), last_test_op(tb, inst_b)) + 1;
  const uint64_t start    = first_test_op(tb, inst_a);
  ctx.check(start == first_test_op(tb, inst_b), "lanes A and B start in different cycles");

  // paused shows in both status registers
  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check(status & SMB_ST_PAUSED(kCtrl), "STATUS.PAUSED clear while paused: 0x%08x", status);
  const uint32_t ctrl_status = apb_read_ok(tb, ctx, SMB_CTRL_STATUS(kCtrl), "controller STATUS");
  ctx.check((ctrl_status & SMB_CST_PAUSED) && SMB_CST_GROUP(ctrl_status) == kGroup,
            "controller STATUS 0x%08x while paused in group %d", ctrl_status, kGroup);
  for (int k = 0; k < 8; ++k) track.tick();

  bool release_err = false;
  const uint64_t release_1 = track.release(&release_err);
  ctx.check(!release_err, "RELEASE refused while mbist_paused[%d] was high", kCtrl);
  track.run([&] { return tb.cycle() > release_1 + 12; }, 100);
  const uint64_t resume_a = first_test_op(tb, inst_a, release_1);
  const uint64_t resume_b = first_test_op(tb, inst_b, release_1);
  ctx.check(resume_a <= release_1 + kSchedReleaseMax && resume_b <= release_1 + kSchedReleaseMax,
            "first ops after the release at cycles %llu (A) and %llu (B), release edge %llu",
            static_cast<unsigned long long>(resume_a), static_cast<unsigned long long>(resume_b),
            static_cast<unsigned long long>(release_1));

  // main pass: lane B waits long before lane A
  const uint64_t b_at_wait = 2 * spare_b + main_b;
  const uint64_t a_at_wait = 2 * spare_a + main_a;
  ctx.check(track.run([&] { return track.ops_b() >= b_at_wait; }, 4000),
            "lane B never reached the main pass wait");
  const uint64_t arrive_2 = last_test_op(tb, inst_b) + 1;
  for (int k = 0; k < 20; ++k) {
    track.tick();
    ctx.check(!track.paused(), "mbist_paused[%d] high in cycle %llu while lane A runs", kCtrl,
              static_cast<unsigned long long>(tb.cycle() - 1));
  }
  ctx.check(track.ops_a() < a_at_wait, "lane A reached the wait too early for the test");

  track.release(&release_err);
  ctx.check(release_err, "RELEASE accepted while only lane B waits");
  const uint64_t refused_at = tb.cycle();

  if (!ctx.check(track.run([&] { return track.paused(); }, 8000),
                 "mbist_paused[%d] never rose for the main pass wait", kCtrl)) {
    return;
  }
  for (int k = 0; k < 4; ++k) track.tick();
  ctx.check(track.ops_a() == a_at_wait && track.ops_b() == b_at_wait,
            "paused with %llu ops at A and %llu at B, expected %llu and %llu",
            static_cast<unsigned long long>(track.ops_a()),
            static_cast<unsigned long long>(track.ops_b()),
            static_cast<unsigned long long>(a_at_wait), static_cast<unsigned long long>(b_at_wait));
  ctx.check(count_test_ops(tb, inst_b, refused_at, kSchedNever) == 0,
            "lane B moved on after the refused release");
  for (int k = 0; k < 6; ++k) track.tick();

  const uint64_t release_2 = track.release(&release_err);
  ctx.check(!release_err, "RELEASE refused with both lanes waiting");

  // finish
  ctx.check(track.run([&] { return tb.done(); }, 8000), "run did not finish after the release");
  const uint64_t resume_a2 = first_test_op(tb, inst_a, release_2);
  const uint64_t resume_b2 = first_test_op(tb, inst_b, release_2);
  ctx.check(resume_a2 <= release_2 + kSchedReleaseMax && resume_b2 <= release_2 + kSchedReleaseMax,
            "first ops after the second release at cycles %llu (A) and %llu (B), edge %llu",
            static_cast<unsigned long long>(resume_a2), static_cast<unsigned long long>(resume_b2),
            static_cast<unsigned long long>(release_2));
  for (int k = 0; k < 8; ++k) track.tick();

  ctx.check(track.ops_a() == 2 * (spare_a + main_a) && track.ops_b() == 2 * (spare_b + main_b),
            "run ended with %llu ops at A and %llu at B, expected %llu and %llu",
            static_cast<unsigned long long>(track.ops_a()),
            static_cast<unsigned long long>(track.ops_b()),
            static_cast<unsigned long long>(2 * (spare_a + main_a)),
            static_cast<unsigned long long>(2 * (spare_b + main_b)));

  // nothing at the pins while paused
  uint64_t busy_cycles = 0, first_busy = kSchedNever, rise = kSchedNever;
  for (size_t k = 0; k < track.paused_cycles.size(); ++k) {
    const uint64_t cycle = track.paused_cycles[k];
    if (count_test_ops(tb, inst_a, cycle, cycle) + count_test_ops(tb, inst_b, cycle, cycle) == 0) {
      continue;
    }
    if (first_busy == kSchedNever) {
      first_busy = cycle;
      rise = cycle;
      for (size_t j = k; j > 0 && track.paused_cycles[j - 1] + 1 == track.paused_cycles[j]; --j) {
        rise = track.paused_cycles[j - 1];
      }
    }
    ++busy_cycles;
  }
  ctx.check(busy_cycles == 0,
            "test ops at the pins in %llu cycles with mbist_paused[%d] high, first in cycle %llu, "
            "paused rose in cycle %llu, ops up to then %llu (A) and %llu (B)",
            static_cast<unsigned long long>(busy_cycles), kCtrl,
            static_cast<unsigned long long>(first_busy), static_cast<unsigned long long>(rise),
            static_cast<unsigned long long>(first_busy == kSchedNever ? 0 : count_test_ops(tb, inst_a, 0, first_busy)),
            static_cast<unsigned long long>(first_busy == kSchedNever ? 0 : count_test_ops(tb, inst_b, 0, first_busy)));

  // clean finish
  const uint32_t final_status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((final_status & SMB_ST_DONE) &&
                !(final_status & (SMB_ST_FAIL | SMB_ST_ABORTED | SMB_ST_BUSY)) && !tb.fail(),
            "STATUS 0x%08x after the run", final_status);
  ctx.check(tb.dyn_fail_cycles(inst_a).empty() && tb.dyn_fail_cycles(inst_b).empty(),
            "dynamic fails in a fault-free run");
  ctx.check((apb_read_ok(tb, ctx, SMB_GROUP_DONE, "GROUP_DONE") >> kGroup) & 1u,
            "GROUP_DONE[%d] clear", kGroup);

  // bound: Cmax + 8 + 8F + W, the wait itself costs nothing in Cmax
  const uint64_t cost_a = (spare_a + spare_a + 1) + (main_a + main_a + 1);
  const uint64_t cost_b = (spare_b + spare_b + 1) + (main_b + main_b + 1);
  const uint64_t cmax   = std::max(cost_a, cost_b);
  const uint64_t executed = 2 * 2 * 4;
  const uint64_t waits = (release_1 - arrive_1 + kSchedReleaseMax) +
                         (release_2 - arrive_2 + kSchedReleaseMax);
  const uint64_t bound = cmax + kSchedDoneDelay + executed * kSchedFetchStall + waits;
  ctx.check(tb.done_rise_cycle() - start <= bound,
            "group took %llu cycles from s to done, bound %llu",
            static_cast<unsigned long long>(tb.done_rise_cycle() - start),
            static_cast<unsigned long long>(bound));
  ctx.check(start <= invoke + tb.num_inst() + kSchedStartMax,
            "group started %llu cycles after the invoke edge",
            static_cast<unsigned long long>(start - invoke));
}
