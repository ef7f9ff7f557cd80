// ============================================================================
// tests_stream.cpp : bitmap stream against the log model
// ============================================================================
#include <random>
#include <vector>

#include "log_util.h"

namespace {

LogRun read_run(Tb& tb, int ctrl, const std::vector<int>& members, LogMode mode, int diag, int reads,
                int row_bits) {
  MarchGroup group = march_group(ctrl, 6, members, row_bits);
  group.prog = SMB_PROG_USER;
  group.ucode = log_read_program(reads);
  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = mode;
  run.plan.diag_inst = diag;
  return run;
}

void wait_empty(Tb& tb, TestCtx& ctx) {
  for (int k = 0; k < 4000; ++k) {
    if (SMB_LST_COUNT(log_status(tb, ctx)) == 0 && !tb.bitmap().valid()) return;
    tb.tick(10);
  }
  ctx.fail("the log did not empty");
}

Fault column_fault(int col, int col2) {
  Fault fault;
  fault.kind = Fault::ColDecode;
  fault.col = col;
  fault.col2 = col2;
  return fault;
}

}  // namespace

// ============================================================================
// Fail on every cycle
// ============================================================================
SMB_TEST(stream_every_cycle_backpressure, CFG_REDUCED) {
  log_every_cycle(tb, ctx, LogMode::Stream, 0, true);
}

SMB_TEST(stream_every_cycle_stops, CFG_REDUCED) { log_every_cycle(tb, ctx, LogMode::Stream, 7, true); }

// ============================================================================
// Column fault under backpressure
// ============================================================================
SMB_TEST(stream_column_fault_backpressure, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 3);
  MarchGroup group = march_group(0, 0, {0, 1}, 3);
  tb.mem(1).add_fault(column_fault(2, 5));
  tb.mem(0).add_fault(column_fault(6, 1));

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Stream;
  run.plan.diag_inst = 1;
  tb.bitmap().random_ready(0.5, random(), 0.01, 20, 200);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  if (!ctx.check(tb.run_until_done(200000), "no mbist_done")) return;
  wait_empty(tb, ctx);

  const LogExpect expect = log_expect(tb, ctx, run);
  const size_t matched = log_check_records(ctx, "stream", sink_records(tb), expect.outcome.logged);
  log_check_dyn_fail(tb, ctx, expect);
  ctx.check(expect.outcome.logged.size() > static_cast<size_t>(kLogDepth),
            "only %zu diagnosis fails, the log never fills", expect.outcome.logged.size());
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == expect.outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(expect.outcome.overflow));

  bool err = false;
  tb.apb_write(SMB_LOG_CMD, SMB_LOG_CMD_POP, &err);
  ctx.check(err, "POP accepted in stream mode");
  ctx.note("%zu records checked, %llu counted, %llu stall cycles", matched,
           as_ull(expect.outcome.overflow), as_ull(tb.bitmap().stall_cycles()));
}

// ============================================================================
// Layout
// ============================================================================
SMB_TEST(stream_beats_equal_entry_words, CFG_REDUCED) {
  const int diag = 1;
  LogRun stop = read_run(tb, 2, {diag}, LogMode::Stop, diag, 1, 1);
  log_stick_io(tb, diag, stop.plan.groups[0], 40);

  // stop mode, read through ENTRY
  log_program(tb, ctx, stop.plan);
  log_invoke(tb, ctx, stop);
  std::vector<RecordBeats> entries;
  for (int k = 0; k < 2000 && !(tb.done() && tb.done_rise_cycle() > stop.invoke_edge); ++k) {
    log_drain(tb, ctx, entries);
    tb.tick(4);
  }
  log_drain(tb, ctx, entries);
  const LogExpect stop_expect = log_expect(tb, ctx, stop);
  log_check_records(ctx, "log", entries, stop_expect.outcome.logged);

  // same run streamed
  LogRun stream = stop;
  stream.plan.mode = LogMode::Stream;
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_STREAM, "LOG_MODE");
  log_invoke(tb, ctx, stream);
  if (!ctx.check(tb.run_until_done(20000), "no mbist_done in stream mode")) return;
  wait_empty(tb, ctx);
  const std::vector<RecordBeats> beats = sink_records(tb);
  const LogExpect stream_expect = log_expect(tb, ctx, stream);
  log_check_records(ctx, "stream", beats, stream_expect.outcome.logged);

  ctx.check(!entries.empty() && beats.size() == entries.size(), "%zu stream records, %zu ENTRY records",
            beats.size(), entries.size());
  for (size_t k = 0; k < beats.size() && k < entries.size(); ++k) {
    const RecordWords words = beats_to_words(beats[k]);
    const RecordWords read = beats_to_words(entries[k]);
    if (!ctx.check(words == read, "record %zu: beats %s, ENTRY words %s", k, beats_text(beats[k]).c_str(),
                   beats_text(entries[k]).c_str()))
      break;
  }
  for (const BitmapSink::Beat& beat : tb.bitmap().beats())
    if (!ctx.check(beat.cycle > stream.invoke_edge, "beat in cycle %llu before the invoke", as_ull(beat.cycle)))
      break;
}

// ============================================================================
// Reset
// ============================================================================
SMB_TEST(stream_reset_mid_record, CFG_REDUCED) {
  const int diag = 3;
  LogRun run = read_run(tb, 1, {diag}, LogMode::Stream, diag, 8, 2);
  log_stick_io(tb, diag, run.plan.groups[0], 17);
  tb.bitmap().hold_ready(false);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  // records waiting, then one beat taken
  for (int k = 0; k < 4000 && SMB_LST_COUNT(log_status(tb, ctx)) < 4; ++k) tb.tick(4);
  ctx.check(tb.bitmap().valid(), "m_bitmap_tvalid low with records in the log");
  const uint32_t held = SMB_LST_COUNT(log_status(tb, ctx));
  bool err = false;
  tb.apb_write(SMB_LOG_CMD, SMB_LOG_CMD_POP, &err);
  ctx.check(err, "POP accepted in stream mode");
  ctx.check(SMB_LST_COUNT(log_status(tb, ctx)) >= held, "a refused POP removed a record");
  tb.bitmap().hold_ready(true);
  tb.tick();
  tb.bitmap().hold_ready(false);
  tb.tick(5);
  ctx.check(tb.bitmap().beats().size() == 1, "%zu beats taken in one ready cycle",
            tb.bitmap().beats().size());

  // rst_n pulse, POP with its access phase in the first cycle after reset
  tb.set_rst_n(false);
  tb.tick(6);
  tb.set_rst_n(true);
  tb.tick();
  tb.apb_start(true, SMB_LOG_CMD, SMB_LOG_CMD_POP);
  for (int k = 0; k < 20 && tb.apb_busy(); ++k) tb.tick();
  ctx.check(!tb.apb_busy() && tb.apb_last_err(), "POP of the emptied log after reset not refused");

  tb.bitmap().hold_ready(true);
  tb.tick(50);
  ctx.check(tb.bitmap().cut_records() == 1 && tb.bitmap().records().empty(),
            "%llu records cut, %zu whole records after reset", as_ull(tb.bitmap().cut_records()),
            tb.bitmap().records().size());
  ctx.check(tb.bitmap().beats().size() == 1, "%zu beats after reset", tb.bitmap().beats().size());
  ctx.check(log_status(tb, ctx) == SMB_LST_EMPTY, "LOG_STATUS not empty after reset");
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0, "OVERFLOW kept over reset");
  for (int k = 0; k < 6; ++k)
    ctx.check(apb_read_ok(tb, ctx, SMB_LOG_ENTRY(k), "ENTRY") == 0, "ENTRY%d kept over reset", k);
}

// ============================================================================
// Buffer over clear, invoke and mode write
// ============================================================================
namespace {

enum class BufferEvent { Clear, Invoke, ModeWrite };

// Beats 0 and 1 of the first record are taken, then tready stays low over
// the event until the run is over.
void buffer_kept(Tb& tb, TestCtx& ctx, BufferEvent event) {
  const int diag = 1;
  LogRun run = read_run(tb, 2, {diag}, LogMode::Stream, diag, 1, 1);
  run.plan.groups[0].ucode = log_write_read_program(1);
  log_stick_io(tb, diag, run.plan.groups[0], 40, 4);
  tb.bitmap().hold_ready(false);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  for (int k = 0; k < 4000 && !tb.bitmap().valid(); ++k) tb.tick();
  if (!ctx.check(tb.bitmap().valid(), "no record in the stream buffer")) return;
  tb.bitmap().hold_ready(true);
  tb.tick(2);
  tb.bitmap().hold_ready(false);
  tb.tick();
  ctx.check(tb.bitmap().beats().size() == 2, "%zu beats taken in two ready cycles",
            tb.bitmap().beats().size());
  if (!ctx.check(tb.run_until_done(20000), "no mbist_done")) return;
  tb.tick(10);

  const LogExpect expect = log_expect(tb, ctx, run);
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  if (!ctx.check(logged.size() >= 3 && logged.size() < static_cast<size_t>(kLogDepth),
                 "model logs %zu records of %zu fails, %zu reads", logged.size(), expect.fails.size(),
                 expect.op_cycles.at(diag).size()))
    return;
  ctx.check(SMB_LST_COUNT(log_status(tb, ctx)) == logged.size() - 1,
            "LOG_STATUS count %u with one record in the buffer, model logs %zu",
            SMB_LST_COUNT(log_status(tb, ctx)), logged.size());

  std::vector<LogRecord> want = stream_sent(logged, 1);
  LogRun second = run;
  switch (event) {
    case BufferEvent::Clear:
      apb_write_ok(tb, ctx, SMB_LOG_CMD, SMB_LOG_CMD_CLEAR, "CLEAR");
      ctx.check(log_status(tb, ctx) == SMB_LST_EMPTY, "LOG_STATUS 0x%08x after CLEAR", log_status(tb, ctx));
      break;
    case BufferEvent::Invoke: {
      log_invoke(tb, ctx, second, false);
      if (!ctx.check(tb.run_until_done(20000), "no mbist_done in the second run")) return;
      tb.tick(10);
      const LogExpect again = log_expect(tb, ctx, second);
      want.insert(want.end(), again.outcome.logged.begin(), again.outcome.logged.end());
      break;
    }
    case BufferEvent::ModeWrite:
      apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
      break;
  }

  // still stalled on beat 2
  tb.tick(20);
  ctx.check(tb.bitmap().valid() && tb.bitmap().beats().size() == 2,
            "tvalid %d with %zu beats taken after the event", tb.bitmap().valid() ? 1 : 0,
            tb.bitmap().beats().size());

  // in count mode the log keeps its records and only the buffer drains
  tb.bitmap().hold_ready(true);
  if (event == BufferEvent::ModeWrite)
    tb.tick(20);
  else
    wait_empty(tb, ctx);
  tb.tick(20);
  log_check_records(ctx, "stream", sink_records(tb), want);
  ctx.check(!tb.bitmap().valid() && tb.bitmap().cut_records() == 0, "tvalid %d, %llu records cut",
            tb.bitmap().valid() ? 1 : 0, as_ull(tb.bitmap().cut_records()));

  if (event == BufferEvent::ModeWrite) {
    // count mode keeps the rest of the log for register reads
    std::vector<RecordBeats> drained;
    log_drain(tb, ctx, drained);
    const std::vector<LogRecord> rest(logged.begin() + 1, logged.end());
    log_check_records(ctx, "log", drained, rest);
  } else {
    ctx.check(log_status(tb, ctx) == SMB_LST_EMPTY, "LOG_STATUS 0x%08x at the end", log_status(tb, ctx));
  }
  ctx.note("%zu records in the first run, %zu streamed", logged.size(), tb.bitmap().records().size());
}

}  // namespace

SMB_TEST(stream_buffer_kept_over_clear, CFG_REDUCED) { buffer_kept(tb, ctx, BufferEvent::Clear); }

SMB_TEST(stream_buffer_kept_over_invoke, CFG_REDUCED) { buffer_kept(tb, ctx, BufferEvent::Invoke); }

SMB_TEST(stream_buffer_kept_over_mode_write, CFG_REDUCED) {
  buffer_kept(tb, ctx, BufferEvent::ModeWrite);
}
