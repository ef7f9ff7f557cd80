// ============================================================================
// tests_log.cpp : fail tree, diagnostic log, stop and resume
// ============================================================================
#include <algorithm>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vsmb_top.h"
#include "log_util.h"

namespace {

// instances failing on every read of an eight-read element
LogRun stuck_run(Tb& tb, int ctrl, int group_number, const std::vector<int>& members, LogMode mode,
                 int diag, int stop_count) {
  MarchGroup group = march_group(ctrl, group_number, members, 2);
  group.prog = SMB_PROG_USER;
  group.ucode = log_read_program(8);
  for (int inst : members) log_stick_io(tb, inst, group, 7 + inst);
  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = mode;
  run.plan.diag_inst = diag;
  run.plan.stop_count = stop_count;
  return run;
}

template <class Ready>
bool wait_for(Tb& tb, TestCtx& ctx, const char* what, uint64_t max_cycles, Ready&& ready) {
  for (uint64_t k = 0; k < max_cycles; ++k) {
    if (ready()) return true;
    tb.tick();
  }
  ctx.fail("%s not seen within %llu cycles", what, as_ull(max_cycles));
  return false;
}

// polls LOG_STATUS until the log holds a full count
bool wait_log_full(Tb& tb, TestCtx& ctx) {
  for (int k = 0; k < 2000; ++k) {
    if (SMB_LST_COUNT(log_status(tb, ctx)) == kLogDepth) return true;
    tb.tick(4);
  }
  ctx.fail("the log never filled");
  return false;
}

size_t test_ops(const Tb& tb, int inst) { return march_test_ops(tb, inst).size(); }

void drain_until_done(Tb& tb, TestCtx& ctx, const LogRun& run, std::vector<RecordBeats>& drained) {
  for (int k = 0; k < 4000 && !(tb.done() && tb.done_rise_cycle() > run.invoke_edge); ++k) {
    log_drain(tb, ctx, drained);
    tb.tick(8);
  }
  ctx.check(tb.done(), "no mbist_done while draining the log");
  log_drain(tb, ctx, drained);
}

void check_overflow(Tb& tb, TestCtx& ctx, const LogExpect& expect) {
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == expect.outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(expect.outcome.overflow));
}

}  // namespace

// ============================================================================
// Fail on every cycle
// ============================================================================
SMB_TEST(log_stop_every_cycle, CFG_REDUCED) { log_every_cycle(tb, ctx, LogMode::Stop, 5, false); }

SMB_TEST(log_stop_every_cycle_one, CFG_REDUCED) { log_every_cycle(tb, ctx, LogMode::Stop, 1, false); }

SMB_TEST(log_stop_every_cycle_past_depth, CFG_REDUCED) {
  log_every_cycle(tb, ctx, LogMode::Stop, 45, false);
}

// ============================================================================
// Count mode
// ============================================================================
SMB_TEST(log_count_same_cycle, CFG_REDUCED) {
  const int b0 = tb.first_of(Shape::B);
  const int c0 = tb.first_of(Shape::C);
  MarchGroup first = march_group(0, 2, {1, 3, b0}, 2);
  MarchGroup second = march_group(2, 5, {0, 2, b0 + 1, c0}, 2);
  for (MarchGroup* group : {&first, &second}) {
    group->prog = SMB_PROG_USER;
    group->ucode = log_read_program(4);
    for (int inst : group->members) log_stick_io(tb, inst, *group, 11 + 3 * inst);
  }

  LogRun run;
  run.plan.groups = {first, second};
  run.plan.mode = LogMode::Count;
  run.plan.diag_inst = 9;
  run.plan.stop_count = 3;
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  if (!ctx.check(tb.run_until_done(20000), "no mbist_done")) return;
  tb.tick(20);

  const LogExpect expect = log_expect(tb, ctx, run);
  log_check_dyn_fail(tb, ctx, expect);
  ctx.check(expect.outcome.logged.size() == static_cast<size_t>(kLogDepth),
            "model logs %zu records", expect.outcome.logged.size());

  // fails shared by cycles, so the tree really picks
  std::vector<uint64_t> cycles;
  for (const LogRecord& fail : expect.fails) cycles.push_back(fail.cycle);
  std::sort(cycles.begin(), cycles.end());
  size_t shared = 0;
  for (size_t k = 1; k < cycles.size(); ++k) shared += cycles[k] == cycles[k - 1];
  ctx.check(shared > 0, "no two fails in one cycle");

  const uint32_t status = log_status(tb, ctx);
  ctx.check(SMB_LST_COUNT(status) == kLogDepth && (status & SMB_LST_FULL) && !(status & SMB_LST_EMPTY) &&
                (status & 0xFF000u) == 0,
            "LOG_STATUS 0x%08x with a full log in count mode", status);
  check_overflow(tb, ctx, expect);
  ctx.check(expect.outcome.logged.size() + expect.outcome.overflow == expect.fails.size(),
            "model loses fails");

  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  const size_t matched = log_check_records(ctx, "log", drained, expect.outcome.logged);

  // count mode never holds a controller, so done keeps the exact count
  uint64_t end = 0;
  for (const auto& entry : expect.groups) end = std::max(end, entry.second.end_cycle);
  ctx.check(tb.done_rise_cycle() == end + kDoneDelay, "mbist_done in cycle %llu, expected %llu",
            as_ull(tb.done_rise_cycle()), as_ull(end + kDoneDelay));
  ctx.check(tb.bitmap().valid_cycles() == 0, "m_bitmap_tvalid high in count mode");
  ctx.note("%zu fails, %zu logged and checked, %llu counted, %zu fails sharing a cycle",
           expect.fails.size(), matched, as_ull(expect.outcome.overflow), shared);
}

// ============================================================================
// Credits
// ============================================================================
SMB_TEST(log_stop_credit_hold, CFG_REDUCED) {
  const int ctrl = 2;
  LogRun run = stuck_run(tb, ctrl, 7, {0, 3}, LogMode::Stop, 0, 0);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  if (!wait_log_full(tb, ctx)) return;
  tb.tick(30);
  const uint32_t status = log_status(tb, ctx);
  ctx.check((status & SMB_LST_HOLD(ctrl)) && (status & SMB_LST_FULL) && !(status & SMB_LST_STOPPED(ctrl)),
            "LOG_STATUS 0x%08x with a full log", status);
  const uint32_t ctrl_status = apb_read_ok(tb, ctx, SMB_CTRL_STATUS(ctrl), "controller STATUS");
  ctx.check((ctrl_status & SMB_CST_FROZEN) && (ctrl_status & SMB_CST_BUSY),
            "controller STATUS 0x%08x with a full log", ctrl_status);
  const size_t ops = test_ops(tb, 0);
  tb.tick(300);
  ctx.check(test_ops(tb, 0) == ops, "%zu ops at the pins while the log is full", test_ops(tb, 0) - ops);
  ctx.check(!tb.done(), "done while the log is full");

  std::vector<RecordBeats> drained;
  drain_until_done(tb, ctx, run, drained);

  const LogExpect expect = log_expect(tb, ctx, run);
  log_check_records(ctx, "log", drained, expect.outcome.logged);
  log_check_dyn_fail(tb, ctx, expect);
  check_overflow(tb, ctx, expect);
  size_t diag_counted = 0;
  for (const LogRecord& record : expect.outcome.counted) diag_counted += record.inst == 0;
  ctx.check(diag_counted == 0 && expect.outcome.counted.size() == expect.lanes.at(3).fails.size(),
            "model counts %zu diagnosis fails", diag_counted);
  ctx.note("%zu records, %zu counted", drained.size(), expect.outcome.counted.size());
}

SMB_TEST(log_hold_during_credit_stall, CFG_REDUCED) {
  const int ctrl = 3;
  LogRun run = stuck_run(tb, ctrl, 1, {2, 1}, LogMode::Stop, 2, 0);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  if (!wait_log_full(tb, ctx)) return;
  tb.tick(20);
  const size_t ops = test_ops(tb, 2);

  // hold pin on, then room in the log
  tb.set_hold(ctrl, true);
  tb.tick(6);
  std::vector<RecordBeats> drained;
  for (int k = 0; k < 10; ++k) {
    drained.push_back(log_read_entry(tb, ctx));
    log_pop(tb, ctx);
  }
  tb.tick(60);
  const uint32_t status = log_status(tb, ctx);
  ctx.check(!(status & SMB_LST_HOLD(ctrl)), "LOG_STATUS 0x%08x: log hold with free entries", status);
  ctx.check(test_ops(tb, 2) == ops, "%zu ops at the pins while held", test_ops(tb, 2) - ops);

  // hold off in cycle r, next op in r + 2
  const uint64_t release = tb.cycle();
  tb.set_hold(ctrl, false);
  if (!wait_for(tb, ctx, "op after the hold", 40, [&] { return test_ops(tb, 2) > ops; })) return;
  const uint64_t next = march_test_ops(tb, 2)[ops].cycle;
  ctx.check(next == release + kHoldToPins, "first op after the hold in cycle %llu, hold low from %llu",
            as_ull(next), as_ull(release));

  drain_until_done(tb, ctx, run, drained);
  const LogExpect expect = log_expect(tb, ctx, run);
  log_check_records(ctx, "log", drained, expect.outcome.logged);
  check_overflow(tb, ctx, expect);
}

// ============================================================================
// Abort
// ============================================================================
SMB_TEST(log_abort_while_stopped, CFG_REDUCED) {
  const int ctrl = 1;
  LogRun run = stuck_run(tb, ctrl, 4, {1, 2}, LogMode::Stop, 1, 3);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  if (!wait_for(tb, ctx, "stop", 4000, [&] { return ((tb.paused() >> ctrl) & 1u) != 0; })) return;
  tb.tick(10);

  const uint32_t before = log_status(tb, ctx);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  bool err = false;
  const uint64_t edge = log_write_edge(tb, SMB_CMD, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused");
  if (!ctx.check(tb.run_until_done(40), "no mbist_done after the abort")) return;
  ctx.check(tb.done_rise_cycle() <= edge + 16, "mbist_done in cycle %llu, abort edge %llu",
            as_ull(tb.done_rise_cycle()), as_ull(edge));
  tb.tick(4);

  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((status & (SMB_ST_DONE | SMB_ST_ABORTED | SMB_ST_BUSY)) == (SMB_ST_DONE | SMB_ST_ABORTED),
            "STATUS 0x%08x after the abort", status);
  const uint32_t after = log_status(tb, ctx);
  ctx.check(SMB_LST_COUNT(after) == SMB_LST_COUNT(before) && !(after & SMB_LST_STOPPED(ctrl)) &&
                !((tb.paused() >> ctrl) & 1u),
            "LOG_STATUS 0x%08x after the abort, 0x%08x before", after, before);
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == overflow, "OVERFLOW changed by the abort");
  for (int inst : {1, 2})
    for (const PinOp& op : march_test_ops(tb, inst))
      if (!ctx.check(op.cycle <= edge + 3, "inst %d: op in cycle %llu after the abort edge %llu", inst,
                     as_ull(op.cycle), as_ull(edge)))
        break;

  run.partial = true;
  const LogExpect expect = log_expect(tb, ctx, run);
  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  log_check_records(ctx, "log", drained, expect.outcome.logged);
  ctx.check(overflow == expect.outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(expect.outcome.overflow));
}

// ============================================================================
// Register rules
// ============================================================================
SMB_TEST(log_register_refusals, CFG_REDUCED) {
  bool err = false;
  auto refused = [&](uint16_t addr, uint32_t value, const char* what) {
    tb.apb_write(addr, value, &err);
    ctx.check(err, "%s accepted", what);
  };

  // idle
  const uint32_t status = log_status(tb, ctx);
  ctx.check(status == SMB_LST_EMPTY, "LOG_STATUS 0x%08x after reset", status);
  ctx.check(apb_read_ok(tb, ctx, SMB_LOG_CMD, "LOG_CMD") == 0, "LOG_CMD does not read 0");
  for (int k = 0; k < 6; ++k)
    ctx.check(apb_read_ok(tb, ctx, SMB_LOG_ENTRY(k), "ENTRY") == 0, "ENTRY%d not zero when empty", k);
  refused(SMB_LOG_CMD, SMB_LOG_CMD_POP, "POP of an empty log");
  apb_write_ok(tb, ctx, SMB_LOG_CMD, SMB_LOG_CMD_CLEAR, "CLEAR");
  refused(SMB_LOG_MODE, 3, "LOG_MODE 3");
  ctx.check(apb_read_ok(tb, ctx, SMB_LOG_MODE) == 0, "LOG_MODE changed by a refused write");
  refused(SMB_DIAG_INST, static_cast<uint32_t>(tb.num_inst()), "DIAG_INST NUM_INST");
  refused(SMB_DIAG_INST, 63, "DIAG_INST 63");
  apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(tb.num_inst() - 1), "DIAG_INST");
  ctx.check(apb_read_ok(tb, ctx, SMB_DIAG_INST) == static_cast<uint32_t>(tb.num_inst() - 1),
            "DIAG_INST does not read back");
  apb_write_ok(tb, ctx, SMB_STOP_COUNT, 0xFFFF, "STOP_COUNT");
  ctx.check(apb_read_ok(tb, ctx, SMB_STOP_COUNT) == 0xFFFF, "STOP_COUNT does not read back");
  for (int c = 0; c < NUM_CTRL; ++c) refused(SMB_CMD, SMB_CMD_RESUME(c), "RESUME while idle");
  refused(SMB_LOG_STATUS, 0, "write of LOG_STATUS");
  refused(SMB_OVERFLOW, 0, "write of OVERFLOW");
  refused(SMB_LOG_ENTRY(0), 0, "write of ENTRY0");
  refused(SMB_SIG_LO(0), 0, "write of SIG_LO");

  // during a run
  LogRun run = stuck_run(tb, 0, 0, {3}, LogMode::Stop, 3, 0);
  run.plan.groups[0].prog = SMB_PROG_MARCH_CP;
  run.plan.groups[0].topo[0].row_bits = 6;
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  tb.tick(40);
  ctx.check(tb.busy(), "run not busy");
  refused(SMB_LOG_MODE, 2, "LOG_MODE during a run");
  refused(SMB_DIAG_INST, 1, "DIAG_INST during a run");
  refused(SMB_STOP_COUNT, 9, "STOP_COUNT during a run");
  refused(SMB_EXP_SIG_LO(0), 1, "EXP_SIG_LO during a run");
  refused(SMB_EXP_SIG_HI(1), 1, "EXP_SIG_HI during a run");
  refused(SMB_LOG_CMD, SMB_LOG_CMD_CLEAR, "CLEAR while BUSY");
  refused(SMB_CMD, SMB_CMD_RESUME(0), "RESUME of a running controller that is not stopped");
  ctx.check(apb_read_ok(tb, ctx, SMB_LOG_MODE) == 1 && apb_read_ok(tb, ctx, SMB_DIAG_INST) == 3 &&
                apb_read_ok(tb, ctx, SMB_STOP_COUNT) == 0 && apb_read_ok(tb, ctx, SMB_EXP_SIG_LO(0)) == 0,
            "a refused write changed a log register");
  ctx.check(tb.busy(), "run ended before the refusals were done");
  apb_write_ok(tb, ctx, SMB_CMD, SMB_CMD_ABORT, "ABORT");
  ctx.check(tb.run_until_done(40), "no done after the abort");
}

// ============================================================================
// Done waits for the log
// ============================================================================
namespace {

// The command port grants an access two cycles before PREADY, and a write
// acts at the edge that ends the grant cycle.
uint64_t grant_cycle(const Tb& tb) { return tb.apb_last_ready_cycle() - 2; }

// Starts an APB access so that it is granted in cycle `target`, with `lead`
// the cycles from apb_start to the grant. Returns the grant cycle.
uint64_t land_access(Tb& tb, bool write, uint16_t addr, uint32_t data, uint64_t target, uint64_t lead,
                     bool* err) {
  while (tb.cycle() + lead < target) tb.tick();
  tb.apb_start(write, addr, data);
  while (tb.apb_busy()) tb.tick();
  *err = tb.apb_last_err();
  return grant_cycle(tb);
}

}  // namespace

// Both ROMs fail their signature in cycle e + 4, the latest fail of a run.
// One is logged and the other counted.
SMB_TEST(log_invoke_as_done_rises, CFG_REDUCED) {
  const int first = tb.first_of(Shape::D);
  MarchGroup group = march_group(3, 9, {first, first + 1}, 3);
  group.prog = SMB_PROG_ROM_READ;
  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Count;
  log_program(tb, ctx, run.plan);

  // APB lead, from a write that changes nothing
  const uint64_t start = tb.cycle();
  tb.apb_start(true, SMB_DIAG_INST, 0);
  while (tb.apb_busy()) tb.tick();
  const uint64_t lead = grant_cycle(tb) - start;

  // reference run: done delay from the invoke, and the exact count
  log_invoke(tb, ctx, run);
  if (!ctx.check(tb.run_until_done(20000), "no mbist_done")) return;
  const uint64_t delay = tb.done_rise_cycle() - run.invoke_edge;
  const LogExpect expect = log_expect(tb, ctx, run);
  const LogOutcome& outcome = expect.outcome;
  if (!ctx.check(outcome.logged.size() == 1 && outcome.overflow == 1, "model logs %zu and counts %llu",
                 outcome.logged.size(), as_ull(outcome.overflow)))
    return;
  const uint64_t end = expect.groups.at(9).end_cycle;
  ctx.check(tb.done_rise_cycle() == end + kDoneDelay, "mbist_done in cycle %llu, expected %llu",
            as_ull(tb.done_rise_cycle()), as_ull(end + kDoneDelay));
  log_check_dyn_fail(tb, ctx, expect);
  tb.tick(10);

  // LOG_STATUS and OVERFLOW read in the cycle DONE rises
  bool err = false;
  for (uint16_t addr : {static_cast<uint16_t>(SMB_LOG_STATUS), static_cast<uint16_t>(SMB_OVERFLOW)}) {
    log_invoke(tb, ctx, run);
    const uint64_t done = run.invoke_edge + delay;
    const uint64_t grant = land_access(tb, false, addr, 0, done, lead, &err);
    const uint32_t value = tb.apb_last_rdata();
    if (!ctx.check(!err && grant == done, "read of 0x%03x granted in cycle %llu, DONE rises in %llu",
                   addr, as_ull(grant), as_ull(done)))
      return;
    if (addr == SMB_LOG_STATUS)
      ctx.check(SMB_LST_COUNT(value) == outcome.logged.size(), "LOG_STATUS 0x%08x as DONE rises", value);
    else
      ctx.check(value == outcome.overflow, "OVERFLOW %u as DONE rises, model %llu", value,
                as_ull(outcome.overflow));
    if (!ctx.check(tb.run_until_done(100), "no mbist_done")) return;
    ctx.check(tb.done_rise_cycle() == done, "mbist_done in cycle %llu, expected %llu",
              as_ull(tb.done_rise_cycle()), as_ull(done));
    tb.tick(10);
  }

  // an invoke one cycle early is refused, one in the cycle DONE rises acts
  log_invoke(tb, ctx, run);
  uint64_t done = run.invoke_edge + delay;
  uint64_t grant = land_access(tb, true, SMB_CMD, SMB_CMD_INVOKE, done - 1, lead, &err);
  ctx.check(err && grant == done - 1, "invoke granted in cycle %llu, DONE rises in %llu, refused %d",
            as_ull(grant), as_ull(done), err ? 1 : 0);
  if (!ctx.check(tb.run_until_done(100), "no mbist_done")) return;
  tb.tick(10);

  log_invoke(tb, ctx, run);
  done = run.invoke_edge + delay;
  while (tb.cycle() + lead < done) tb.tick();
  tb.clear_monitors();
  grant = land_access(tb, true, SMB_CMD, SMB_CMD_INVOKE, done, lead, &err);
  if (!ctx.check(!err && grant == done, "invoke granted in cycle %llu, DONE rises in %llu, refused %d",
                 as_ull(grant), as_ull(done), err ? 1 : 0))
    return;
  LogRun second = run;
  second.invoke_edge = grant + 1;
  if (!ctx.check(tb.run_until_done(20000), "no mbist_done in the second run")) return;
  tb.tick(10);

  // only the second run's fails
  const LogExpect again = log_expect(tb, ctx, second);
  log_check_dyn_fail(tb, ctx, again);
  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  log_check_records(ctx, "log", drained, again.outcome.logged);
  check_overflow(tb, ctx, again);
  ctx.note("done %llu cycles after the invoke, APB lead %llu", as_ull(delay), as_ull(lead));
}

// ============================================================================
// Resume as soon as it is accepted
// ============================================================================
namespace {

// mbist_paused of one controller, per cycle
class PausedTrace : public PinAgent {
 public:
  explicit PausedTrace(int ctrl) : ctrl_(ctrl) {}
  void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }
  void sample(const Vsmb_top& top, uint64_t cycle) override;
  bool high(uint64_t cycle) const { return high_.count(cycle) != 0; }
  const std::vector<uint64_t>& rises() const { return rises_; }

 private:
  int ctrl_;
  bool last_ = false;
  std::set<uint64_t> high_;
  std::vector<uint64_t> rises_;
};

}  // namespace

void PausedTrace::sample(const Vsmb_top& top, uint64_t cycle) {
  const bool paused = ((top.mbist_paused >> ctrl_) & 1u) != 0;
  if (paused) high_.insert(cycle);
  if (paused && !last_) rises_.push_back(cycle);
  last_ = paused;
}

// STOP_COUNT 1 with a fail on every read. RESUME is written back to back, so
// it is accepted within one transfer of STOPPED. Reads that passed the
// freeze before the stop must not count towards the next stop.
SMB_TEST(log_resume_first_accepted, CFG_REDUCED) {
  const int ctrl = 1;
  const int diag = 1;
  MarchGroup group = march_group(ctrl, 4, {diag}, 1);
  group.prog = SMB_PROG_USER;
  group.ucode = log_write_read_program(2);
  log_stick_io(tb, diag, group, 7 + diag, 6);
  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Stop;
  run.plan.diag_inst = diag;
  run.plan.stop_count = 1;
  auto trace = std::make_shared<PausedTrace>(ctrl);
  tb.add_agent(trace);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  std::vector<uint64_t> resumes;
  size_t refused = 0;
  for (int k = 0; k < 4000 && !(tb.done() && tb.done_rise_cycle() > run.invoke_edge); ++k) {
    tb.apb_start(true, SMB_CMD, SMB_CMD_RESUME(ctrl));
    while (tb.apb_busy()) tb.tick();
    const uint64_t grant = grant_cycle(tb);
    if (tb.apb_last_err()) {
      ++refused;
      if (!ctx.check(!trace->high(grant), "RESUME refused in cycle %llu with mbist_paused set",
                     as_ull(grant)))
        return;
    } else {
      resumes.push_back(grant);
      if (!ctx.check(trace->high(grant), "RESUME accepted in cycle %llu with mbist_paused clear",
                     as_ull(grant)))
        return;
    }
  }
  if (!ctx.check(tb.done(), "no mbist_done")) return;
  tb.tick(10);

  const LogExpect expect = log_expect(tb, ctx, run);
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  if (!ctx.check(logged.size() < static_cast<size_t>(kLogDepth) && logged.size() == expect.fails.size(),
                 "model logs %zu records of %zu fails", logged.size(), expect.fails.size()))
    return;
  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  log_check_records(ctx, "log", drained, logged);

  // stops against the model, given the accepted RESUME edges
  const std::vector<size_t> stops = stop_records(logged, 1, resumes);
  const std::vector<uint64_t>& rises = trace->rises();
  ctx.check(rises.size() == stops.size() && resumes.size() == stops.size(),
            "%zu stops and %zu resumes, model stops %zu times", rises.size(), resumes.size(), stops.size());
  for (size_t j = 0; j < stops.size() && j < rises.size(); ++j) {
    const LogRecord& record = logged[stops[j]];
    ctx.check(rises[j] >= record.cycle + kLogLatencyMax,
              "stop %zu: mbist_paused in cycle %llu, stopping fail in the log in %llu", j, as_ull(rises[j]),
              as_ull(record.cycle + kLogLatencyMax));
    if (j > 0)
      ctx.check(record.read_cycle > resumes[j - 1],
                "stop %zu: stopping read in cycle %llu, issued before the RESUME of cycle %llu", j,
                as_ull(record.read_cycle), as_ull(resumes[j - 1]));
  }
  ctx.check(stops.size() >= 2, "only %zu stops", stops.size());
  check_overflow(tb, ctx, expect);
  ctx.note("%zu records, %zu stops, %zu RESUME refused", logged.size(), stops.size(), refused);
}
