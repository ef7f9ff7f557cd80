// ============================================================================
// tests_retention.cpp : retention faults exposed by a timed pause
// ============================================================================
#include "march_util.h"

namespace {

constexpr int kChecker = 1;
constexpr int kRowBits = 2;

// up (w0), PAUSE, up (r0), END over a checkerboard
std::vector<uint32_t> retention_program(uint32_t pause) {
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")), encode_pause(pause),
          encode_element(AddrOrder::ColumnFast, false, parse_ops("r0")), encode_end()};
}

Fault retention_cell(int prow, int pcol, uint64_t hold) {
  Fault fault;
  fault.kind        = Fault::Retention;
  fault.prow        = prow;
  fault.pcol        = pcol;
  fault.value       = 0;
  fault.hold_cycles = hold;
  return fault;
}

}  // namespace

// ============================================================================
// Short and long pause against one decaying cell
// ============================================================================
// Every word is read N + PAUSE cycles after its write, so a cell that decays
// after N + 50 idle cycles passes a pause of 10 and fails a pause of 100. Two
// neighbouring rows carry the fault so that one of them holds a physical one
// under the checkerboard.
SMB_TEST(retention_fault_pause, CFG_REDUCED) {
  const std::vector<int> members = march_members_of(tb, Shape::A);
  const int first = members.at(0);
  const int second = members.at(1);
  const int words = 1 << (kRowBits + 3);
  const uint64_t hold = static_cast<uint64_t>(words) + 50;

  const uint32_t pauses[2] = {10, 100};
  for (int k = 0; k < 2; ++k) {
    for (int inst : members) tb.mem(inst).clear_faults();
    tb.mem(first).add_fault(retention_cell(1, 0, hold));
    tb.mem(second).add_fault(retention_cell(2, 0, hold));

    MarchGroup plan = march_group(k, 3 + k, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = retention_program(pauses[k]);
    plan.bg_kind[0] = kChecker;

    MarchRun run;
    run.plan = plan;
    if (!march_run(tb, ctx, run)) return;
    MarchChecks checks;
    checks.gaps = false;
    checks.march = false;
    march_check(tb, ctx, run, checks);

    const bool failed = run.result.at(first).inst_fail() || run.result.at(second).inst_fail();
    const uint32_t seen = apb_read_ok(tb, ctx, reg::INST_FAIL_LO);
    const uint32_t faulty = (1u << first) | (1u << second);
    if (k == 0) {
      ctx.check(!failed && (seen & faulty) == 0, "PAUSE %u: retention fault reported, INST_FAIL 0x%x",
                pauses[k], seen);
    } else {
      ctx.check(failed && (seen & faulty) != 0, "PAUSE %u: retention fault missed, INST_FAIL 0x%x",
                pauses[k], seen);
    }
    if (ctx.failures()) {
      ctx.note("PAUSE %u", pauses[k]);
      return;
    }
  }
}
