// ============================================================================
// tests_lock.cpp : register lock and CMD refusal rules
// ============================================================================
#include "sched_util.h"

namespace {

struct Probe {
  uint16_t    addr;
  uint32_t    value;
  const char* name;
  bool        readable_in_run;
};

// One long March C+ group on controller 0, so every probe lands in the run.
RunConfig long_run(const Tb& tb) {
  RunConfig config(tb.num_inst());
  config.row_bits[0] = 6;
  config.budget      = 50;
  config.add_group(0, 0);
  config.add_member(tb.first_of(Shape::A), 0, 10);
  return config;
}

bool status_busy(Tb& tb, TestCtx& ctx) {
  return (apb_read_ok(tb, ctx, SMB_STATUS, "STATUS") & SMB_ST_BUSY) != 0;
}

}  // namespace

// ============================================================================
// Locked registers during a run
// ============================================================================
SMB_TEST(lock_refusals, CFG_REDUCED) {
  const RunConfig config = long_run(tb);
  program_run(tb, ctx, config);

  const uint32_t topo_b = apb_read_ok(tb, ctx, SMB_TOPO(SMB_SHAPE_B), "TOPO[B]");
  const std::vector<Probe> probes = {
      {SMB_BUDGET,                0x1234,                              "BUDGET",        true},
      {SMB_GROUP_ENABLE,          0x00F0,                              "GROUP_ENABLE",  true},
      {SMB_GROUP_CFG(5),          SMB_GCFG(2, SMB_PROG_ROM_READ),      "GROUP_CFG[5]",  true},
      {SMB_INST_CFG(1),           SMB_ICFG(9, 77),                     "INST_CFG[1]",   true},
      {SMB_BG_COUNT(2),           5,                                   "BG_COUNT[2]",   true},
      {SMB_LFSR_SEED(1),          0xDEADBEEF,                          "LFSR_SEED[1]",  true},
      {SMB_BG_LIST(3),            0x00043210,                          "BG_LIST[3]",    true},
      {SMB_TOPO(SMB_SHAPE_B),     (topo_b & ~0xFu) | 5u,               "TOPO[B]",       true},
      {SMB_EXP_SIG_LO(1),         0x89ABCDEF,                          "EXP_SIG_LO[1]", true},
      {SMB_EXP_SIG_HI(0),         0x01234567,                          "EXP_SIG_HI[0]", true},
      {SMB_UCODE(1, 7),           0x12345678,                          "UCODE[1][7]",   false},
  };

  // every probe is writable while idle, so a later refusal comes from the lock
  std::vector<uint32_t> before(probes.size());
  for (size_t k = 0; k < probes.size(); ++k) {
    const Probe& probe = probes[k];
    before[k] = apb_read_ok(tb, ctx, probe.addr, probe.name);
    apb_write_ok(tb, ctx, probe.addr, probe.value, probe.name);
    const uint32_t back = apb_read_ok(tb, ctx, probe.addr, probe.name);
    ctx.check(back == probe.value, "%s reads 0x%08x after writing 0x%08x while idle", probe.name,
              back, probe.value);
    apb_write_ok(tb, ctx, probe.addr, before[k], probe.name);
  }

  // invoke, then a locked write as the very next transfer
  tb.clear_monitors();
  bool err = false;
  const uint64_t invoke = cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");
  write_edge(tb, SMB_BUDGET, 0x4321, &err);
  ctx.check(err, "BUDGET write right after the invoke accepted");
  ctx.check(tb.busy(), "mbist_busy low after the invoke");

  // locked writes
  for (size_t k = 0; k < probes.size(); ++k) {
    const Probe& probe = probes[k];
    tb.apb_write(probe.addr, probe.value, &err);
    ctx.check(err, "write of locked %s during the run accepted", probe.name);
    if (probe.readable_in_run) {
      const uint32_t value = apb_read_ok(tb, ctx, probe.addr, probe.name);
      ctx.check(value == before[k], "%s reads 0x%08x during the run, programmed 0x%08x",
                probe.name, value, before[k]);
    }
  }

  // microcode read belongs to the lanes
  const uint32_t ucode = tb.apb_read(SMB_UCODE(1, 7), &err);
  ctx.check(err && ucode == 0, "microcode read during the run: PSLVERR %d, PRDATA 0x%08x", err,
            ucode);
  tb.apb_read(SMB_UCODE(0, 0), &err);
  ctx.check(err, "microcode read of the running controller accepted");

  // HOLD and CMD stay writable
  apb_write_ok(tb, ctx, SMB_HOLD, 0x8, "HOLD");
  ctx.check(apb_read_ok(tb, ctx, SMB_HOLD, "HOLD") == 0x8, "HOLD did not take 0x8 during the run");
  apb_write_ok(tb, ctx, SMB_HOLD, 0x0, "HOLD");
  apb_write_ok(tb, ctx, SMB_CMD, 0x0, "CMD");

  // second invoke
  tb.apb_write(SMB_CMD, SMB_CMD_INVOKE, &err);
  ctx.check(err, "INVOKE while busy accepted");
  ctx.check(status_busy(tb, ctx) && tb.busy(),
            "run ended before the probes finished, the lock was not exercised");

  // run to done
  RunMonitor monitor(tb, ctx, config.budget);
  ctx.check(monitor.run_until_done(100000), "run did not finish");
  monitor.run_cycles(8);
  RunExpect expect;
  expect.invoke_edge = invoke;
  check_built_in_run(tb, ctx, config, monitor, expect);
  ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_DONE, "GROUP_DONE") == 0x1, "GROUP_DONE is not group 0");

  // nothing changed
  for (size_t k = 0; k < probes.size(); ++k) {
    const uint32_t value = apb_read_ok(tb, ctx, probes[k].addr, probes[k].name);
    ctx.check(value == before[k], "%s reads 0x%08x after the run, programmed 0x%08x",
              probes[k].name, value, before[k]);
  }
  ctx.check(apb_read_ok(tb, ctx, SMB_BUDGET, "BUDGET") == config.budget,
            "BUDGET changed by the write after the invoke");

  // the lock drops with done
  apb_write_ok(tb, ctx, SMB_BUDGET, 0x4321, "BUDGET after done");
  apb_write_ok(tb, ctx, SMB_BUDGET, config.budget, "BUDGET after done");
}

// ============================================================================
// CMD refusal rules
// ============================================================================
SMB_TEST(lock_cmd_refusals, CFG_REDUCED) {
  const RunConfig config = long_run(tb);
  program_run(tb, ctx, config);
  tb.clear_monitors();
  const int inst = tb.first_of(Shape::A);
  bool err = false;

  // idle
  tb.apb_write(SMB_CMD, SMB_CMD_INVOKE | SMB_CMD_ABORT, &err);
  ctx.check(err, "INVOKE with ABORT accepted while idle");
  tb.tick(40);
  ctx.check(!tb.busy() && !tb.done(), "INVOKE with ABORT started a run");
  ctx.check(first_test_op(tb, inst) == kSchedNever, "INVOKE with ABORT put test ops at the pins");
  for (int c = 0; c < kSchedCtrls; ++c) {
    tb.apb_write(SMB_CMD, SMB_CMD_RELEASE(c), &err);
    ctx.check(err, "RELEASE of idle controller %d accepted", c);
    tb.apb_write(SMB_CMD, SMB_CMD_RESUME(c), &err);
    ctx.check(err, "RESUME of controller %d accepted while idle", c);
  }
  tb.apb_write(SMB_CMD, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT while idle refused, it has no effect instead");
  const uint32_t idle_status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check(!(idle_status & (SMB_ST_BUSY | SMB_ST_DONE | SMB_ST_ABORTED)),
            "ABORT while idle changed STATUS to 0x%08x", idle_status);
  ctx.check(apb_read_ok(tb, ctx, SMB_CMD, "CMD") == 0, "CMD does not read 0");

  // running
  tb.clear_monitors();
  const uint64_t invoke = cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");
  tb.apb_write(SMB_CMD, SMB_CMD_INVOKE | SMB_CMD_ABORT, &err);
  ctx.check(err, "INVOKE with ABORT accepted during the run");
  tb.apb_write(SMB_CMD, SMB_CMD_RELEASE(0), &err);
  ctx.check(err, "RELEASE of running, unpaused controller 0 accepted");
  tb.apb_write(SMB_CMD, SMB_CMD_RELEASE(2), &err);
  ctx.check(err, "RELEASE of idle controller 2 accepted during the run");
  tb.apb_write(SMB_CMD, SMB_CMD_RESUME(0), &err);
  ctx.check(err, "RESUME of controller 0 accepted during the run");
  tb.apb_write(SMB_CMD, SMB_CMD_RESUME(0) | SMB_CMD_ABORT, &err);
  ctx.check(err, "ABORT with RESUME accepted");
  tb.apb_write(SMB_CMD, SMB_CMD_RELEASE(0) | SMB_CMD_ABORT, &err);
  ctx.check(err, "ABORT with a refused RELEASE accepted");
  ctx.check(status_busy(tb, ctx), "run ended before the probes finished");

  // the refused writes had no effect
  RunMonitor monitor(tb, ctx, config.budget);
  ctx.check(monitor.run_until_done(100000), "run did not finish");
  monitor.run_cycles(8);
  RunExpect expect;
  expect.invoke_edge = invoke;
  check_built_in_run(tb, ctx, config, monitor, expect);
  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((status & SMB_ST_DONE) && !(status & SMB_ST_ABORTED),
            "refused ABORT combinations aborted the run: STATUS 0x%08x", status);
  ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED") == 0, "GROUP_ABORTED set");
  const uint64_t ops = count_test_ops(tb, inst, 0, kSchedNever);
  const uint64_t cost = march_cp_lane_cost(SMB_SHAPE_A, config.row_bits[0], 1);
  const uint64_t expected_ops = 14 * (main_pass_words(SMB_SHAPE_A, config.row_bits[0]) +
                                      spare_pass_words(SMB_SHAPE_A));
  ctx.check(ops == expected_ops, "instance %d saw %llu test ops, March C+ gives %llu (cost %llu)",
            inst, static_cast<unsigned long long>(ops),
            static_cast<unsigned long long>(expected_ops), static_cast<unsigned long long>(cost));

  // ABORT after done leaves DONE as it is
  tb.apb_write(SMB_CMD, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT after done refused");
  const uint32_t after = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((after & SMB_ST_DONE) && !(after & SMB_ST_ABORTED),
            "ABORT after done changed STATUS to 0x%08x", after);
}
