// ============================================================================
// tests_two_port_log.cpp : two-port runs with log, hold, pause and abort
// ============================================================================
#include <algorithm>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vsmb_top.h"
#include "log_util.h"

namespace {

// ============================================================================
// Program and tags
// ============================================================================
constexpr int      kRowBits    = 2;        // 16 words on shape C
constexpr uint64_t kAbortQuiet = 3;
constexpr uint64_t kAbortMax   = 16;

// PROG 3, word by word
const std::vector<uint32_t> kTwoPortWords = {
    0x00000001u, 0x0060000Cu, 0x00700006u, 0x0260000Cu, 0x02700006u, 0x0460000Cu,
    0x04700006u, 0x0660000Cu, 0x06700006u, 0x02000000u, 0x80000000u};

struct Element {
  bool element = false;
  bool end     = false;
  int  order   = 0;
  bool down    = false;
  int  nops    = 1;
  bool conc    = false;
  bool write[8] = {};
};

Element decode_word(uint32_t word) {
  Element e;
  const uint32_t kind = word >> 29;
  e.element = kind == 0;
  e.end = kind >= 4;
  e.order = static_cast<int>((word >> 26) & 3u);
  e.down = ((word >> 25) & 1u) != 0;
  e.nops = static_cast<int>((word >> 22) & 7u) + 1;
  e.conc = ((word >> 21) & 1u) != 0;
  for (int k = 0; k < e.nops; ++k) e.write[k] = ((word >> (2 * k)) & 1u) != 0;
  return e;
}

uint32_t step_address(int order, const Topo& topo, uint32_t k) {
  const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
  if (order == 1) return ((k & ((1u << topo.row_bits) - 1)) << topo.col_bits) | (k >> topo.row_bits);
  if (order == 2) return (k & 1u) ? words - 1 - (k >> 1) : (k >> 1);
  return k;
}

struct ReadTag {
  int      instr;
  int      op;
  uint32_t addr;
};

// Every read of one register file pass in issue order, plain and concurrent.
// Holds for programs without LOOP and WAIT.
std::vector<ReadTag> pass_reads(const std::vector<uint32_t>& program, const Topo& topo) {
  std::vector<ReadTag> tags;
  const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
  for (size_t pc = 0; pc < program.size(); ++pc) {
    const Element e = decode_word(program[pc]);
    if (e.end) break;
    if (!e.element) continue;
    auto address = [&](uint32_t k) { return step_address(e.order, topo, e.down ? words - 1 - k : k); };
    for (uint32_t k = 0; k < words; ++k)
      for (int j = 0; j < e.nops; ++j) {
        if (!e.write[j])
          tags.push_back({static_cast<int>(pc), j, address(k)});
        else if (e.conc && k + 1 < words)
          tags.push_back({static_cast<int>(pc), j, address(k + 1)});
      }
  }
  return tags;
}

// tags of the records of one instance, as seen, against the program
void check_tags(TestCtx& ctx, const std::vector<RecordBeats>& seen, int inst, int ctrl,
                const std::vector<ReadTag>& tags) {
  size_t k = 0;
  for (const RecordBeats& beats : seen) {
    const LogRecord record = decode_beats(beats);
    if (record.inst != inst) continue;
    if (k >= tags.size()) {
      ctx.fail("inst %d: record %zu (%s) past the %zu reads of the program", inst, k,
               record_text(record).c_str(), tags.size());
      return;
    }
    const ReadTag& want = tags[k];
    if (record.ctrl != ctrl || record.pass != 1 || record.bg != 0 || record.instr != want.instr ||
        record.op != want.op || record.addr != want.addr) {
      ctx.fail("inst %d record %zu: %s, the program reads instr %d op %d @%u here", inst, k,
               record_text(record).c_str(), want.instr, want.op, want.addr);
      return;
    }
    ++k;
  }
  ctx.check(k == tags.size(), "inst %d: %zu records, the program has %zu failing reads", inst, k,
            tags.size());
}

// ============================================================================
// Groups and faults
// ============================================================================
MarchGroup two_port_group(int ctrl, int group, const std::vector<int>& members, int row_bits) {
  MarchGroup plan = march_group(ctrl, group, members, row_bits);
  plan.prog = reg::PROG_TWO_PORT;
  // programmed, but the two-port program runs solid whatever they hold
  plan.bg_count = 3;
  plan.bg_kind[0] = SMB_BG_CHECKER;
  plan.bg_kind[1] = SMB_BG_LFSR;
  plan.bg_kind[2] = SMB_BG_ROW_STRIPE;
  plan.seed = 0x2F6B1C93u;
  return plan;
}

uint32_t conc_element(AddrOrder order, bool down, const char* ops, bool cpol) {
  return encode_element(order, down, parse_ops(ops), false, true, cpol);
}

// One cell at physical 0 and one at physical 1 in every word of every pass,
// so that every read fails whichever value it expects.
void stick_every_word(Tb& tb, int inst, const MarchGroup& plan, uint32_t salt) {
  MacroModel& mem = tb.mem(inst);
  const Shape shape = mem.shape();
  const uint32_t width = static_cast<uint32_t>(mem.data_w());
  for (const PassGeom& pass : lane_passes(shape, plan.topo[static_cast<int>(shape)]))
    for (uint32_t addr = 0; addr < pass.words; ++addr) {
      const uint32_t low = (salt + 5 * addr) % width;
      const uint32_t high = (low + 1 + addr % 7) % width;
      mem.add_fault(stuck_at_fault(mem, addr, pass.spare, static_cast<int>(low), 0));
      mem.add_fault(stuck_at_fault(mem, addr, pass.spare, static_cast<int>(high), 1));
    }
}

// concurrent reads of a lane's fails: op names a write of the element
size_t concurrent_fails(const LaneResult& lane, const std::vector<uint32_t>& program) {
  size_t count = 0;
  for (const ModelFail& fail : lane.fails) {
    if (fail.instr < 0 || static_cast<size_t>(fail.instr) >= program.size()) continue;
    const Element e = decode_word(program[static_cast<size_t>(fail.instr)]);
    count += e.element && fail.op < e.nops && e.write[fail.op];
  }
  return count;
}

std::vector<ModelOp> visible_ops(Shape shape, const LaneResult& lane) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : lane.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

// test op cycles of several instances, sorted and merged
std::vector<uint64_t> member_op_cycles(const Tb& tb, const std::vector<int>& members) {
  std::set<uint64_t> cycles;
  for (int inst : members)
    for (const PinOp& op : march_test_ops(tb, inst)) cycles.insert(op.cycle);
  return std::vector<uint64_t>(cycles.begin(), cycles.end());
}

bool pair_at(const Tb& tb, int inst, uint64_t cycle) {
  bool read = false;
  bool write = false;
  for (const PinOp& op : march_test_ops(tb, inst)) {
    if (op.cycle != cycle) continue;
    read |= !op.we;
    write |= op.we;
  }
  return read && write;
}

bool op_at(const Tb& tb, int inst, uint64_t cycle) {
  for (const PinOp& op : march_test_ops(tb, inst))
    if (op.cycle == cycle) return true;
  return false;
}

// ============================================================================
// Stops and resumes
// ============================================================================
class PausedRises : public PinAgent {
 public:
  explicit PausedRises(int ctrl) : ctrl_(ctrl) {}
  void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }
  void sample(const Vsmb_top& top, uint64_t cycle) override {
    const bool high = ((top.mbist_paused >> ctrl_) & 1u) != 0;
    if (high && !last_) rises.push_back(cycle);
    last_ = high;
  }
  std::vector<uint64_t> rises;

 private:
  int  ctrl_;
  bool last_ = false;
};

struct StopEvent {
  uint64_t paused;          // first cycle of mbist_paused
  size_t   taken;           // records out of the log before the resume
  uint64_t resume_edge;
};

void wait_stream_empty(Tb& tb, TestCtx& ctx) {
  for (int guard = 0; guard < 4000; ++guard) {
    if (SMB_LST_COUNT(log_status(tb, ctx)) == 0 && !tb.bitmap().valid()) return;
    tb.tick(10);
  }
  ctx.fail("the stream did not empty the log");
}

bool paused(const Tb& tb, int ctrl) { return ((tb.paused() >> ctrl) & 1u) != 0; }

// Runs to mbist_done. The log is emptied at every stop and, in stop mode,
// whenever a credit hold shows, and every stop is resumed.
bool run_with_stops(Tb& tb, TestCtx& ctx, const LogRun& run, int ctrl, const PausedRises& monitor,
                    std::vector<RecordBeats>& drained, std::vector<StopEvent>& stops) {
  const bool stream = run.plan.mode == LogMode::Stream;
  const uint64_t watchdog = tb.cycle() + 400000;
  while (!(tb.done() && tb.done_rise_cycle() > run.invoke_edge)) {
    if (tb.cycle() > watchdog) {
      ctx.fail("no mbist_done within 400000 cycles, %zu stops", stops.size());
      return false;
    }
    if (!paused(tb, ctrl)) {
      if (!stream && tb.cycle() % 128 == 0 && (log_status(tb, ctx) & SMB_LST_HOLD(ctrl)) != 0)
        log_drain(tb, ctx, drained);
      tb.tick();
      continue;
    }

    StopEvent stop;
    stop.paused = monitor.rises.empty() ? tb.cycle() - 1 : monitor.rises.back();
    ctx.check((log_status(tb, ctx) & SMB_LST_STOPPED(ctrl)) != 0,
              "mbist_paused[%d] without LOG_STATUS.STOPPED", ctrl);
    if (stream)
      wait_stream_empty(tb, ctx);
    else
      log_drain(tb, ctx, drained);
    stop.taken = stream ? tb.bitmap().records().size() : drained.size();
    bool err = false;
    stop.resume_edge = log_write_edge(tb, SMB_CMD, SMB_CMD_RESUME(ctrl), &err);
    if (!ctx.check(!err, "RESUME refused at stop %zu", stops.size())) return false;
    stops.push_back(stop);
    for (int k = 0; k < 8 && paused(tb, ctrl); ++k) tb.tick();
    if (!ctx.check(!paused(tb, ctrl), "mbist_paused[%d] still set after RESUME", ctrl)) return false;
  }
  if (stream)
    wait_stream_empty(tb, ctx);
  else
    log_drain(tb, ctx, drained);
  return true;
}

// `logged` holds the diagnosis records in order, `cycles` the test op cycles
// of every member of the owning controller.
void check_stops(TestCtx& ctx, const std::vector<StopEvent>& stops, const std::vector<LogRecord>& logged,
                 const std::vector<uint64_t>& cycles, int stop_count) {
  size_t first = 0;
  for (size_t j = 0; j < stops.size(); ++j) {
    const StopEvent& stop = stops[j];
    const size_t nth = first + static_cast<size_t>(stop_count) - 1;
    if (!ctx.check(nth < logged.size() && stop.taken > nth,
                   "stop %zu with %zu records since the last resume, STOP_COUNT %d", j,
                   stop.taken - first, stop_count))
      return;

    // quiet from shortly after the stopping read until the resume
    const uint64_t read = logged[nth].read_cycle;
    const uint64_t quiet = std::min(stop.paused, read + kFailDelay + kLogLatencyMax + kHoldToPins + 1);
    auto next = std::lower_bound(cycles.begin(), cycles.end(), quiet);
    if (next != cycles.end()) {
      if (!ctx.check(*next > stop.resume_edge,
                     "stop %zu: op in cycle %llu, stopping read in cycle %llu, resume edge %llu", j,
                     as_ull(*next), as_ull(read), as_ull(stop.resume_edge)))
        return;
      ctx.check(*next <= stop.resume_edge + kResumeMax,
                "stop %zu: first op after the resume edge %llu in cycle %llu", j,
                as_ull(stop.resume_edge), as_ull(*next));
    }

    // every fail of the stopped stretch is in the log before mbist_paused
    ctx.check(stop.paused > logged[stop.taken - 1].cycle,
              "stop %zu: mbist_paused in cycle %llu, record %zu reached the fail tree in %llu", j,
              as_ull(stop.paused), stop.taken - 1, as_ull(logged[stop.taken - 1].cycle));
    if (stop.taken < logged.size())
      ctx.check(logged[stop.taken].read_cycle > stop.resume_edge,
                "stop %zu: record %zu of a read in cycle %llu arrived after the resume edge %llu", j,
                stop.taken, as_ull(logged[stop.taken].read_cycle), as_ull(stop.resume_edge));
    first = stop.taken;
  }
  ctx.check(first + static_cast<size_t>(stop_count) > logged.size(),
            "no stop after record %zu, but %zu more records were logged", first,
            logged.size() - first);
}

// ============================================================================
// Fail on every cycle
// ============================================================================
// The diagnosis instance and the other register file fail on every read,
// plain and concurrent, and a shape A member fails on every read too, so the
// other fails are all counted.
void every_cycle(Tb& tb, TestCtx& ctx, LogMode mode, int stop_count) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 21);
  const int ctrl = 1;
  const int diag = tb.first_of(Shape::C);
  const int other = diag + 1;
  const int sram = tb.first_of(Shape::A) + 1;
  const bool stream = mode == LogMode::Stream;

  ctx.check(two_port_program() == kTwoPortWords, "two_port_program() differs from the PROG 3 words");

  MarchGroup group = two_port_group(ctrl, 3, {sram, diag, other}, kRowBits);
  for (int inst : group.members) stick_every_word(tb, inst, group, static_cast<uint32_t>(3 * inst + 1));

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = mode;
  run.plan.diag_inst = diag;
  run.plan.stop_count = stop_count;
  if (stream) tb.bitmap().random_ready(0.4, random(), 0.02, 40, 400);
  auto monitor = std::make_shared<PausedRises>(ctrl);
  tb.add_agent(monitor);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  std::vector<RecordBeats> drained;
  std::vector<StopEvent> stops;
  if (!run_with_stops(tb, ctx, run, ctrl, *monitor, drained, stops)) return;

  // records against the model and against the program
  const LogExpect expect = log_expect(tb, ctx, run);
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  const std::vector<RecordBeats> seen = stream ? sink_records(tb) : drained;
  const size_t matched = log_check_records(ctx, stream ? "stream" : "log", seen, logged);
  check_tags(ctx, seen, diag, ctrl, pass_reads(kTwoPortWords, group.topo[SMB_SHAPE_C]));
  log_check_dyn_fail(tb, ctx, expect);

  // every diagnosis fail logged, every other fail counted
  size_t diag_fails = 0;
  for (const LogRecord& fail : expect.fails) diag_fails += fail.inst == diag;
  ctx.check(diag_fails == expect.lanes.at(diag).fails.size() && logged.size() == diag_fails,
            "model logs %zu of %zu diagnosis fails", logged.size(), diag_fails);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == expect.fails.size() - diag_fails && overflow == expect.outcome.overflow,
            "OVERFLOW %u, other fails %zu, model %llu", overflow, expect.fails.size() - diag_fails,
            as_ull(expect.outcome.overflow));
  ctx.check(concurrent_fails(expect.lanes.at(diag), kTwoPortWords) > 0,
            "no concurrent read fails on the diagnosis instance");

  const uint32_t status = log_status(tb, ctx);
  ctx.check(SMB_LST_COUNT(status) == 0 && (status & SMB_LST_EMPTY) && !(status & SMB_LST_STOPPED(ctrl)),
            "LOG_STATUS 0x%08x after the run", status);
  if (!stream)
    ctx.check(tb.bitmap().valid_cycles() == 0, "m_bitmap_tvalid high in %llu cycles in stop mode",
              as_ull(tb.bitmap().valid_cycles()));

  if (stop_count > 0) {
    check_stops(ctx, stops, logged, member_op_cycles(tb, group.members), stop_count);
    ctx.check(!stops.empty(), "no stop in the run");
  } else {
    ctx.check(stops.empty() && monitor->rises.empty(), "%zu stops with STOP_COUNT 0", stops.size());
  }
  ctx.note("%zu of %zu records checked, %llu counted, %zu stops, %llu stream stall cycles", matched,
           logged.size(), as_ull(expect.outcome.overflow), stops.size(),
           as_ull(tb.bitmap().stall_cycles()));
}

// ============================================================================
// Hold
// ============================================================================
struct HoldWindow {
  uint64_t from;            // hold high in [from, until)
  uint64_t until;
};

void add_frozen(MarchRun& run, const HoldWindow& window) {
  for (uint64_t cycle = window.from + kHoldToPins; cycle < window.until + kHoldToPins; ++cycle)
    run.frozen.push_back(cycle - run.s);
}

void check_window(Tb& tb, TestCtx& ctx, const MarchRun& run, const HoldWindow& window, int probe) {
  for (int inst : run.plan.members)
    for (const PinOp& op : march_test_ops(tb, inst))
      if (op.cycle >= window.from + kHoldToPins && op.cycle < window.until + kHoldToPins) {
        ctx.fail("inst %d: op in cycle %llu, hold high from %llu to %llu", inst, as_ull(op.cycle),
                 as_ull(window.from), as_ull(window.until - 1));
        return;
      }
  ctx.check(op_at(tb, probe, window.from + 1), "inst %d: no op completes in h+1 = %llu", probe,
            as_ull(window.from + 1));
  ctx.check(op_at(tb, probe, window.until + kHoldToPins), "inst %d: no op in r+2 = %llu", probe,
            as_ull(window.until + kHoldToPins));
}

// unfrozen offset of the nth op of an element that matches `want`
template <class Match>
uint64_t nth_offset(const LaneResult& lane, int instr, size_t nth, Match&& want) {
  size_t seen = 0;
  for (const ModelOp& op : lane.ops) {
    if (op.pass != 1 || op.instr != instr || !want(op)) continue;
    if (seen++ == nth) return op.offset;
  }
  return ~0ull;
}

uint64_t pair_offset(const LaneResult& lane, int instr, size_t nth) {
  return nth_offset(lane, instr, nth, [](const ModelOp& op) { return op.concurrent; });
}

uint64_t plain_read_offset(const LaneResult& lane, int instr, size_t nth) {
  return nth_offset(lane, instr, nth, [](const ModelOp& op) { return !op.we && !op.concurrent; });
}

uint64_t last_offset(const LaneResult& lane, int instr) {
  uint64_t last = ~0ull;
  for (const ModelOp& op : lane.ops)
    if (op.pass == 1 && op.instr == instr) last = op.offset;
  return last;
}

// A word-line interaction on the first register file and a bit-line one on
// the second, plus a few stuck cells, so that plain and concurrent reads fail.
void hold_faults(Tb& tb, const MarchGroup& plan, std::mt19937_64& random) {
  const int c0 = tb.first_of(Shape::C);
  MacroModel& first = tb.mem(c0);
  MacroModel& second = tb.mem(c0 + 1);
  first.add_fault(port_interaction_fault(first, 9, 40, false, false, 1));
  second.add_fault(port_interaction_fault(second, 14, 7, true, false, 1));
  const PassGeom main = lane_passes(Shape::C, plan.topo[SMB_SHAPE_C]).back();
  for (int k = 0; k < 3; ++k)
    first.add_fault(stuck_at_fault(first, static_cast<uint32_t>(random() % main.words), false,
                                   static_cast<int>(random() % first.data_w()),
                                   static_cast<int>(random() & 1)));
}

// An unheld run of the same group, for comparison with the held one
struct Reference {
  uint64_t s = 0;
  uint64_t done = 0;
  uint32_t inst_fail = 0;
  std::map<int, std::vector<PinOp>> ops;
  std::map<int, std::vector<uint64_t>> dyn_fail;
};

// The macros are put back as they were, so the held run starts from the same cells.
bool reference_run(Tb& tb, TestCtx& ctx, const MarchGroup& plan, Reference& ref) {
  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return false;
  march_check(tb, ctx, run);
  ref.s = run.s;
  ref.done = tb.done_rise_cycle();
  ref.inst_fail = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
  for (int inst : plan.members) {
    ref.ops[inst] = march_test_ops(tb, inst);
    ref.dyn_fail[inst] = tb.dyn_fail_cycles(inst);
    tb.mem(inst) = run.before.at(inst);
  }
  return true;
}

// pin offset, relative to s, of an op at `offset` in an unheld run
uint64_t held_offset(uint64_t offset, const std::vector<uint64_t>& frozen) {
  for (uint64_t cycle : frozen)
    if (cycle <= offset) ++offset;
  return offset;
}

void compare_reference(Tb& tb, TestCtx& ctx, const MarchRun& run, const Reference& ref) {
  std::vector<uint64_t> frozen = run.frozen;
  std::sort(frozen.begin(), frozen.end());
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const Bits mask = Bits::ones(shape_macro_width(shape));
    const std::vector<PinOp> seen = march_test_ops(tb, inst);
    const std::vector<PinOp>& want = ref.ops.at(inst);
    if (!ctx.check(seen.size() == want.size(), "inst %d: %zu ops held, %zu unheld", inst, seen.size(),
                   want.size()))
      continue;
    for (size_t k = 0; k < seen.size(); ++k) {
      const uint64_t cycle = run.s + held_offset(want[k].cycle - ref.s, frozen);
      const bool data = want[k].we || shape == Shape::A || shape == Shape::B;
      const bool same = seen[k].cycle == cycle && seen[k].we == want[k].we &&
                        seen[k].spare == want[k].spare && seen[k].addr == want[k].addr &&
                        (!data || (seen[k].wdata & mask) == (want[k].wdata & mask));
      if (!same) {
        ctx.fail("inst %d op %zu: %s @%u in cycle %llu, unheld run gives %s @%u in cycle %llu", inst, k,
                 seen[k].we ? "w" : "r", seen[k].addr, as_ull(seen[k].cycle), want[k].we ? "w" : "r",
                 want[k].addr, as_ull(cycle));
        break;
      }
    }
    std::vector<uint64_t> dyn;
    for (uint64_t cycle : ref.dyn_fail.at(inst))
      dyn.push_back(run.s + held_offset(cycle - kFailDelay - ref.s, frozen) + kFailDelay);
    ctx.check(tb.dyn_fail_cycles(inst) == dyn, "inst %d dyn_fail cycles %s, unheld run shifted %s", inst,
              march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(), march_cycles_text(dyn).c_str());
  }
  ctx.check(tb.done_rise_cycle() - run.s == ref.done - ref.s + frozen.size(),
            "mbist_done %llu cycles after s, unheld %llu plus %zu frozen",
            as_ull(tb.done_rise_cycle() - run.s), as_ull(ref.done - ref.s), frozen.size());
  const uint32_t inst_fail = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
  ctx.check(inst_fail == ref.inst_fail, "INST_FAIL_LO 0x%08x, unheld 0x%08x", inst_fail, ref.inst_fail);
}

void check_hold_run(Tb& tb, TestCtx& ctx, const MarchRun& run, const Reference& ref) {
  MarchChecks checks;
  checks.gaps = false;
  march_check(tb, ctx, run, checks);
  compare_reference(tb, ctx, run, ref);
  size_t concurrent = 0;
  for (const auto& entry : run.result) concurrent += concurrent_fails(entry.second, kTwoPortWords);
  ctx.check(concurrent > 0, "model has no concurrent read fail");
}

// ============================================================================
// Retention pause
// ============================================================================
// up (w0), up (r0, w1||rn0), PAUSE, up row-fast (w0||rn1), PAUSE,
// down row-fast (r0, w1||rn0), down (r1), END
std::vector<uint32_t> pause_program(uint32_t first, uint32_t second) {
  const AddrOrder col = AddrOrder::ColumnFast;
  const AddrOrder row = AddrOrder::RowFast;
  return {encode_element(col, false, parse_ops("w0")),
          conc_element(col, false, "r0,w1", false),
          encode_pause(first),
          conc_element(row, false, "w0", true),
          encode_pause(second),
          conc_element(row, true, "r0,w1", false),
          encode_element(col, true, parse_ops("r1")),
          encode_end()};
}

constexpr int      kPauseFirst   = 2;      // instruction index of each pause
constexpr int      kPauseSecond  = 4;
constexpr uint32_t kDecayWord    = 4;      // second word of the row-fast order
constexpr int      kDecayBit     = 17;

struct PauseTrial {
  uint32_t first;
  uint32_t second;
  uint64_t hold_at;         // cycles into the first pause, 0 for none
  uint64_t hold_length;
};

// idle cycles across each pause, with the frozen cycles inside it
void check_pause_gaps(Tb& tb, TestCtx& ctx, const MarchRun& run, const PauseTrial& trial) {
  std::set<uint64_t> frozen;
  for (uint64_t offset : run.frozen) frozen.insert(run.s + offset);
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    const std::vector<ModelOp> model = visible_ops(shape, run.result.at(inst));
    if (!ctx.check(pins.size() == model.size(), "inst %d: %zu ops at the pins, model %zu", inst,
                   pins.size(), model.size()))
      continue;
    int gaps = 0;
    for (size_t k = 1; k < pins.size(); ++k) {
      const ModelOp& last = model[k - 1];
      const ModelOp& next = model[k];
      if (last.pass != next.pass || last.instr == next.instr) continue;
      if (next.instr != kPauseFirst + 1 && next.instr != kPauseSecond + 1) continue;
      const uint64_t pause = next.instr == kPauseFirst + 1 ? trial.first : trial.second;
      const uint64_t held = static_cast<uint64_t>(std::distance(
          frozen.upper_bound(pins[k - 1].cycle), frozen.lower_bound(pins[k].cycle)));
      const uint64_t idle = pins[k].cycle - pins[k - 1].cycle - 1;
      ++gaps;
      ctx.check(idle == pause + held, "inst %d: %llu idle cycles before cycle %llu, PAUSE %llu and %llu frozen",
                inst, as_ull(idle), as_ull(pins[k].cycle), as_ull(pause), as_ull(held));
      if (shape == Shape::C && next.instr == kPauseFirst + 1)
        ctx.check(k + 1 < pins.size() && next.concurrent && pins[k + 1].we && pins[k + 1].cycle == pins[k].cycle,
                  "inst %d: first op after the pause in cycle %llu is not a concurrent pair", inst,
                  as_ull(pins[k].cycle));
      if (shape == Shape::C && trial.hold_length > 0 && next.instr == kPauseFirst + 1)
        ctx.check(held == trial.hold_length, "inst %d: %llu of %llu frozen cycles inside the pause", inst,
                  as_ull(held), as_ull(trial.hold_length));
    }
    const int passes = static_cast<int>(lane_passes(shape, run.plan.topo[static_cast<int>(shape)]).size());
    ctx.check(gaps == 2 * passes, "inst %d: %d pause gaps, expected %d", inst, gaps, 2 * passes);
  }
}

bool has_fail(const LaneResult& lane, int instr, int op, uint32_t addr) {
  for (const ModelFail& fail : lane.fails)
    if (fail.pass == 1 && fail.instr == instr && fail.op == op && fail.addr == addr) return true;
  return false;
}

// ============================================================================
// Abort
// ============================================================================
uint64_t first_test_op_from(const Tb& tb, int inst, uint64_t from) {
  for (const PinOp& op : tb.pin_ops(inst))
    if (!op.func && op.cycle >= from) return op.cycle;
  return ~0ull;
}

uint64_t func_ops_from(const Tb& tb, int inst, uint64_t from) {
  uint64_t count = 0;
  for (const PinOp& op : tb.pin_ops(inst)) count += op.func && op.cycle >= from;
  return count;
}

}  // namespace

// ============================================================================
// Fail on every cycle
// ============================================================================
SMB_TEST(two_port_stop_every_cycle, CFG_REDUCED) { every_cycle(tb, ctx, LogMode::Stop, 5); }

SMB_TEST(two_port_stop_every_cycle_past_depth, CFG_REDUCED) { every_cycle(tb, ctx, LogMode::Stop, 45); }

SMB_TEST(two_port_stream_every_cycle, CFG_REDUCED) { every_cycle(tb, ctx, LogMode::Stream, 0); }

SMB_TEST(two_port_stream_every_cycle_stops, CFG_REDUCED) { every_cycle(tb, ctx, LogMode::Stream, 7); }

// ============================================================================
// Concurrent reads alone
// ============================================================================
// up (w0), up (w1||rn0): the only reads are concurrent. Two words read 1, so
// two concurrent reads fail, and STOP_COUNT 1 must stop on the first.
SMB_TEST(two_port_stop_concurrent_only, CFG_REDUCED) {
  const int ctrl = 2;
  const int diag = tb.first_of(Shape::C);
  MarchGroup group = march_group(ctrl, 5, {diag}, kRowBits);
  group.prog = reg::PROG_USER;
  group.ucode = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                 conc_element(AddrOrder::ColumnFast, false, "w1", false), encode_end()};
  MacroModel& mem = tb.mem(diag);
  mem.add_fault(stuck_pin_fault(mem, 2, 9, 1));
  mem.add_fault(stuck_pin_fault(mem, 13, 100, 1));

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Stop;
  run.plan.diag_inst = diag;
  run.plan.stop_count = 1;
  auto monitor = std::make_shared<PausedRises>(ctrl);
  tb.add_agent(monitor);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  // the first stop, before anything is popped
  for (int k = 0; k < 2000 && !paused(tb, ctrl) && !tb.done(); ++k) tb.tick();
  if (!ctx.check(paused(tb, ctrl), "no stop on a concurrent read fail with STOP_COUNT 1")) return;
  const uint32_t status = log_status(tb, ctx);
  ctx.check((status & SMB_LST_STOPPED(ctrl)) && SMB_LST_COUNT(status) >= 1,
            "LOG_STATUS 0x%08x at the first stop", status);
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0, "OVERFLOW not zero at the first stop");

  std::vector<RecordBeats> drained;
  std::vector<StopEvent> stops;
  if (!run_with_stops(tb, ctx, run, ctrl, *monitor, drained, stops)) return;

  const LogExpect expect = log_expect(tb, ctx, run);
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  const LaneResult& lane = expect.lanes.at(diag);
  ctx.check(lane.fails.size() == 2 && concurrent_fails(lane, group.ucode) == 2,
            "model has %zu fails, %zu of them concurrent", lane.fails.size(),
            concurrent_fails(lane, group.ucode));
  log_check_records(ctx, "log", drained, logged);
  log_check_dyn_fail(tb, ctx, expect);
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0 && expect.outcome.overflow == 0,
            "fails counted in OVERFLOW");
  check_stops(ctx, stops, logged, member_op_cycles(tb, group.members), 1);
  ctx.check(!stops.empty(), "no stop in the run");
  ctx.note("%zu records, %zu stops", drained.size(), stops.size());
}

// The same element over 64 words with every concurrent read failing, in stop
// mode without STOP_COUNT: the log fills from concurrent reads alone, so the
// credits must hold issue and nothing may overflow.
SMB_TEST(two_port_credit_concurrent_only, CFG_REDUCED) {
  const int ctrl = 0;
  const int diag = tb.first_of(Shape::C) + 1;
  MarchGroup group = march_group(ctrl, 11, {diag}, 4);
  group.prog = reg::PROG_USER;
  group.ucode = {encode_element(AddrOrder::RowFast, false, parse_ops("w0")),
                 conc_element(AddrOrder::RowFast, false, "w1", false), encode_end()};
  MacroModel& mem = tb.mem(diag);
  const uint32_t words = lane_passes(Shape::C, group.topo[SMB_SHAPE_C]).back().words;
  for (uint32_t addr = 0; addr < words; ++addr)
    mem.add_fault(stuck_pin_fault(mem, addr, static_cast<int>((11 * addr) % 128), 1));

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = LogMode::Stop;
  run.plan.diag_inst = diag;
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  // full log, issue held
  bool full = false;
  for (int k = 0; k < 2000 && !full && !tb.done(); ++k) {
    full = SMB_LST_COUNT(log_status(tb, ctx)) == kLogDepth;
    if (!full) tb.tick(4);
  }
  if (!ctx.check(full, "the log never filled")) return;
  tb.tick(30);
  const uint32_t status = log_status(tb, ctx);
  ctx.check((status & SMB_LST_HOLD(ctrl)) && (status & SMB_LST_FULL) && !(status & SMB_LST_STOPPED(ctrl)),
            "LOG_STATUS 0x%08x with a full log", status);
  const size_t ops = march_test_ops(tb, diag).size();
  tb.tick(300);
  ctx.check(march_test_ops(tb, diag).size() == ops, "%zu ops at the pins while the log is full",
            march_test_ops(tb, diag).size() - ops);
  ctx.check(!tb.done(), "done while the log is full");
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0, "OVERFLOW not zero with a full log");

  std::vector<RecordBeats> drained;
  for (int k = 0; k < 4000 && !(tb.done() && tb.done_rise_cycle() > run.invoke_edge); ++k) {
    log_drain(tb, ctx, drained);
    tb.tick(8);
  }
  ctx.check(tb.done(), "no mbist_done while draining the log");
  log_drain(tb, ctx, drained);

  const LogExpect expect = log_expect(tb, ctx, run);
  const LaneResult& lane = expect.lanes.at(diag);
  ctx.check(lane.fails.size() == words - 1 && concurrent_fails(lane, group.ucode) == words - 1,
            "model has %zu fails, %zu of them concurrent, over %u words", lane.fails.size(),
            concurrent_fails(lane, group.ucode), words);
  log_check_records(ctx, "log", drained, expect.outcome.logged);
  check_tags(ctx, drained, diag, ctrl, pass_reads(group.ucode, group.topo[SMB_SHAPE_C]));
  log_check_dyn_fail(tb, ctx, expect);
  ctx.check(apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW") == 0, "fails counted in OVERFLOW");
  ctx.note("%zu records", drained.size());
}

// ============================================================================
// Count mode
// ============================================================================
// Two PROG 3 groups on two controllers, most members failing on every read.
SMB_TEST(two_port_count_instances, CFG_REDUCED) {
  const int a0 = tb.first_of(Shape::A);
  const int b0 = tb.first_of(Shape::B);
  const int c0 = tb.first_of(Shape::C);
  MarchGroup first = two_port_group(0, 2, {a0, a0 + 1, b0, c0}, kRowBits);
  MarchGroup second = two_port_group(2, 6, {a0 + 2, b0 + 1, c0 + 1}, kRowBits);
  for (int inst : {a0 + 1, b0, c0, a0 + 2, c0 + 1}) stick_every_word(tb, inst, first, 7 * inst + 2);
  tb.mem(c0).add_fault(port_interaction_fault(tb.mem(c0), 9, 40, false, false, 1));

  LogRun run;
  run.plan.groups = {first, second};
  run.plan.mode = LogMode::Count;
  run.plan.diag_inst = c0 + 1;
  run.plan.stop_count = 2;
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);
  if (!ctx.check(tb.run_until_done(40000), "no mbist_done")) return;
  tb.tick(20);

  const LogExpect expect = log_expect(tb, ctx, run);
  log_check_dyn_fail(tb, ctx, expect);

  // log plus overflow against the model's fail total
  const uint32_t status = log_status(tb, ctx);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(SMB_LST_COUNT(status) + static_cast<uint64_t>(overflow) == expect.fails.size(),
            "%u records and OVERFLOW %u, model has %zu fails", SMB_LST_COUNT(status), overflow,
            expect.fails.size());
  ctx.check(SMB_LST_COUNT(status) == expect.outcome.logged.size() && overflow == expect.outcome.overflow,
            "%u records and OVERFLOW %u, model logs %zu and counts %llu", SMB_LST_COUNT(status), overflow,
            expect.outcome.logged.size(), as_ull(expect.outcome.overflow));
  ctx.check(SMB_LST_COUNT(status) == kLogDepth && (status & SMB_LST_FULL) && (status & 0xFF000u) == 0,
            "LOG_STATUS 0x%08x in count mode", status);

  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  const size_t matched = log_check_records(ctx, "log", drained, expect.outcome.logged);

  // fails that share a cycle, so the tree really picks
  std::vector<uint64_t> cycles;
  for (const LogRecord& fail : expect.fails) cycles.push_back(fail.cycle);
  std::sort(cycles.begin(), cycles.end());
  size_t shared = 0;
  for (size_t k = 1; k < cycles.size(); ++k) shared += cycles[k] == cycles[k - 1];
  ctx.check(shared > 0, "no two fails in one cycle");
  ctx.check(concurrent_fails(expect.lanes.at(c0), kTwoPortWords) > 0 &&
                concurrent_fails(expect.lanes.at(c0 + 1), kTwoPortWords) > 0,
            "no concurrent read fail on the register files");

  // fail registers
  uint64_t inst_fail = 0;
  bool ra_work = false;
  for (const auto& entry : expect.lanes) {
    if (entry.second.inst_fail()) inst_fail |= 1ull << entry.first;
    ra_work |= ra_final_work(tb.shape_of(entry.first), entry.second);
  }
  const uint32_t seen_fail = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
  ctx.check(seen_fail == static_cast<uint32_t>(inst_fail), "INST_FAIL_LO 0x%08x, model 0x%08x", seen_fail,
            static_cast<uint32_t>(inst_fail));

  // count mode never holds, so done follows the last lane
  uint64_t end = 0;
  for (const auto& entry : expect.groups) end = std::max(end, entry.second.end_cycle);
  const uint64_t latest = end + kDoneDelay + (ra_work ? kRaFinalMax : 0);
  ctx.check(tb.done_rise_cycle() >= end + kDoneDelay && tb.done_rise_cycle() <= latest,
            "mbist_done in cycle %llu, expected %llu to %llu", as_ull(tb.done_rise_cycle()),
            as_ull(end + kDoneDelay), as_ull(latest));
  ctx.note("%zu fails, %zu logged and checked, %llu counted, %zu fails sharing a cycle",
           expect.fails.size(), matched, as_ull(expect.outcome.overflow), shared);
}

// ============================================================================
// Hold
// ============================================================================
// mbist_hold around concurrent pairs: the pair completes at h+1, the pair is
// the first op held back, a one-cycle hold on a plain read, and the last
// lone write of an element at h+1.
SMB_TEST(two_port_hold_phases, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x2545F4914F6CDD1Dull + 5);
  const int ctrl = 2;
  const int c0 = tb.first_of(Shape::C);
  MarchGroup plan = two_port_group(ctrl, 9, {tb.first_of(Shape::A), c0, c0 + 1}, kRowBits);
  hold_faults(tb, plan, random);

  Reference ref;
  if (!reference_run(tb, ctx, plan, ref)) return;

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  struct Phase {
    uint64_t target;        // unfrozen offset of the op at h + lead
    uint64_t lead;
    uint64_t length;
    bool     pair_before;   // concurrent pair at h+1
    bool     pair_after;    // concurrent pair at r+2
  };
  const LaneResult& lane = run.lane.at(SMB_SHAPE_C);
  const Phase phases[4] = {
      {pair_offset(lane, 1, 5), 1, 1 + random() % 30, true, false},
      {pair_offset(lane, 5, 9), 2, 1 + random() % 30, false, true},
      {plain_read_offset(lane, 6, 3), 1, 1, false, true},
      {last_offset(lane, 8), 1, 1 + random() % 30, false, false},
  };

  std::vector<HoldWindow> windows;
  uint64_t shift = 0;
  for (const Phase& phase : phases) {
    if (!ctx.check(phase.target != ~0ull, "no op for a hold phase in the model")) return;
    const uint64_t from = run.s + phase.target + shift - phase.lead;
    windows.push_back({from, from + phase.length});
    shift += phase.length;
  }
  for (const HoldWindow& window : windows) {
    if (!ctx.check(tb.cycle() <= window.from, "hold window at %llu already past", as_ull(window.from)))
      return;
    tb.tick(static_cast<int>(window.from - tb.cycle()));
    tb.set_hold(ctrl, true);
    tb.tick(static_cast<int>(window.until - window.from));
    tb.set_hold(ctrl, false);
    add_frozen(run, window);
  }

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  for (size_t k = 0; k < windows.size(); ++k) {
    check_window(tb, ctx, run, windows[k], c0);
    if (phases[k].pair_before)
      ctx.check(pair_at(tb, c0, windows[k].from + 1), "hold %zu: no concurrent pair at h+1 = %llu", k,
                as_ull(windows[k].from + 1));
    if (phases[k].pair_after)
      ctx.check(pair_at(tb, c0, windows[k].until + kHoldToPins), "hold %zu: no concurrent pair at r+2 = %llu",
                k, as_ull(windows[k].until + kHoldToPins));
  }
  check_hold_run(tb, ctx, run, ref);
  ctx.check(run.frozen.size() == shift, "frozen %zu cycles, held %llu", run.frozen.size(), as_ull(shift));
}

// HOLD written inside two concurrent elements
SMB_TEST(two_port_software_hold, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 9);
  const int ctrl = 3;
  const int c0 = tb.first_of(Shape::C);
  MarchGroup plan = two_port_group(ctrl, 13, {c0, c0 + 1, tb.first_of(Shape::D)}, kRowBits);
  hold_faults(tb, plan, random);

  Reference ref;
  if (!reference_run(tb, ctx, plan, ref)) return;

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const LaneResult& lane = run.lane.at(SMB_SHAPE_C);
  const uint64_t targets[2] = {pair_offset(lane, 3, 4), pair_offset(lane, 7, 10)};
  const uint64_t lengths[2] = {7, 20 + random() % 20};
  std::vector<HoldWindow> windows;
  uint64_t shift = 0;
  for (int k = 0; k < 2; ++k) {
    const uint64_t at = run.s + targets[k] + shift;
    if (!ctx.check(targets[k] != ~0ull && tb.cycle() + 3 <= at, "HOLD target %d unusable", k)) return;
    tb.tick(static_cast<int>(at - 3 - tb.cycle()));
    bool err = false;
    const uint64_t set = log_write_edge(tb, SMB_HOLD, 1u << ctrl, &err);
    ctx.check(!err, "HOLD write refused");
    tb.tick(static_cast<int>(lengths[k]));
    const uint64_t clear = log_write_edge(tb, SMB_HOLD, 0, &err);
    ctx.check(!err, "HOLD clear refused");
    windows.push_back({set, clear});
    add_frozen(run, windows.back());
    shift += clear - set;
  }

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  for (const HoldWindow& window : windows) check_window(tb, ctx, run, window, c0);
  check_hold_run(tb, ctx, run, ref);
  ctx.note("HOLD windows of %llu and %llu cycles", as_ull(windows[0].until - windows[0].from),
           as_ull(windows[1].until - windows[1].from));
}

// ============================================================================
// Retention pause
// ============================================================================
// A cell of the word read right after the first pause decays after a fixed
// time, so a short pause passes and a long one fails that concurrent read.
// The second register file has a bit-line interaction hit by the element
// after the first pause. The last trial freezes the lanes inside the pause.
SMB_TEST(two_port_pause_concurrent, CFG_REDUCED) {
  const int a0 = tb.first_of(Shape::A);
  const int c0 = tb.first_of(Shape::C);
  const std::vector<int> members = {a0, c0, c0 + 1};
  const PauseTrial trials[3] = {{10, 1, 0, 0}, {200, 3, 0, 0}, {100, 8, 30, 25}};

  // decay time from the last write of the word to its concurrent read, short pause
  uint64_t decay = 0;
  {
    MarchGroup plan = march_group(0, 0, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = pause_program(trials[0].first, trials[0].second);
    const LaneResult lane = run_lane(march_lane_cfg(plan, Shape::C), nullptr);
    uint64_t written = ~0ull;
    uint64_t read = ~0ull;
    for (const ModelOp& op : lane.ops) {
      if (op.addr != kDecayWord) continue;
      if (op.we && op.instr == 1) written = op.offset;
      if (op.concurrent && op.instr == kPauseFirst + 1 && read == ~0ull) read = op.offset;
    }
    if (!ctx.check(written != ~0ull && read != ~0ull && read > written, "no write and read of word %u",
                   kDecayWord))
      return;
    decay = read - written + 50;
  }

  for (int k = 0; k < 3; ++k) {
    const PauseTrial& trial = trials[k];
    const int ctrl = k;
    MarchGroup plan = march_group(ctrl, 4 + k, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = pause_program(trial.first, trial.second);

    for (int inst : members) tb.mem(inst).clear_faults();
    MacroModel& first = tb.mem(c0);
    Fault decaying;
    decaying.kind = Fault::Retention;
    decaying.prow = first.prow_of(kDecayWord, false);
    decaying.pcol = first.pcol_of(kDecayWord, kDecayBit);
    decaying.value = static_cast<int>(first.inverted(decaying.prow, decaying.pcol));
    decaying.hold_cycles = decay;
    first.add_fault(decaying);
    MacroModel& second = tb.mem(c0 + 1);
    second.add_fault(port_interaction_fault(second, 9, 22, true, false, 0));
    second.add_fault(stuck_pin_fault(second, 6, 3, 1));

    MarchRun run;
    run.plan = plan;
    march_program(tb, ctx, plan);
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;
    if (trial.hold_length > 0) {
      uint64_t pause_start = ~0ull;
      for (const ModelStep& step : run.lane.at(SMB_SHAPE_C).steps)
        if (step.kind == InstrKind::Pause && step.instr == kPauseFirst) {
          pause_start = step.start;
          break;
        }
      const HoldWindow window = {run.s + pause_start + trial.hold_at,
                                 run.s + pause_start + trial.hold_at + trial.hold_length};
      if (!ctx.check(pause_start != ~0ull && tb.cycle() <= window.from, "no pause to hold in")) return;
      tb.tick(static_cast<int>(window.from - tb.cycle()));
      tb.set_hold(ctrl, true);
      tb.tick(static_cast<int>(trial.hold_length));
      tb.set_hold(ctrl, false);
      add_frozen(run, window);
    }
    if (!march_finish(tb, ctx, run, march_watchdog(run))) return;

    MarchChecks checks;
    checks.gaps = trial.hold_length == 0;
    march_check(tb, ctx, run, checks);
    check_pause_gaps(tb, ctx, run, trial);

    // the decayed word fails its concurrent read only after a long pause
    const bool decayed = has_fail(run.result.at(c0), kPauseFirst + 1, 0, kDecayWord);
    ctx.check(decayed == (k > 0), "PAUSE %u: model %s the decayed word", trial.first,
              decayed ? "fails" : "passes");
    ctx.check(has_fail(run.result.at(c0 + 1), kPauseFirst + 1, 0, 9),
              "model misses the bit-line interaction after the pause");
    if (ctx.failures()) {
      ctx.note("PAUSE %u then %u, %llu frozen", trial.first, trial.second, as_ull(trial.hold_length));
      return;
    }
  }
}

// ============================================================================
// Abort
// ============================================================================
SMB_TEST(two_port_abort_concurrent, CFG_REDUCED) {
  const int ctrl = 3;
  const int a0 = tb.first_of(Shape::A);
  const int c0 = tb.first_of(Shape::C);
  MarchGroup plan = two_port_group(ctrl, 8, {a0, c0, c0 + 1}, 4);
  const int row_fast_up = 6;

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);

  // APB lead from the start of a write to the edge it acts at
  const uint64_t start = tb.cycle();
  bool err = false;
  const uint64_t probe = log_write_edge(tb, SMB_DIAG_INST, 0, &err);
  const uint64_t lead = probe - start;

  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  // abort in the middle of the up row-fast element with rn1
  const LaneResult& lane = run.lane.at(SMB_SHAPE_C);
  const uint64_t target = run.s + pair_offset(lane, row_fast_up, 30);
  if (!ctx.check(pair_offset(lane, row_fast_up, 30) != ~0ull && tb.cycle() + lead <= target,
                 "abort target unusable"))
    return;
  while (tb.cycle() + lead < target) tb.tick();
  const uint64_t edge = log_write_edge(tb, SMB_CMD, SMB_CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused");
  while (!tb.done() && tb.cycle() < edge + 4 * kAbortMax) tb.tick();
  ctx.check(tb.done_rise_cycle() > edge && tb.done_rise_cycle() <= edge + kAbortMax,
            "mbist_done in cycle %llu, abort edge %llu", as_ull(tb.done_rise_cycle()), as_ull(edge));
  tb.tick(40);

  // a prefix of the program, in a concurrent element at the edge, then nothing
  const std::vector<ModelOp> model = visible_ops(Shape::C, lane);
  const std::vector<PinOp> pins = march_test_ops(tb, c0);
  ctx.check(!pins.empty() && pins.size() < model.size(), "%zu ops at the pins of %zu", pins.size(),
            model.size());
  int edge_instr = -1;
  for (size_t k = 0; k < pins.size() && k < model.size(); ++k) {
    const ModelOp& want = model[k];
    if (pins[k].cycle != run.s + want.offset || pins[k].we != want.we || pins[k].addr != want.addr) {
      ctx.fail("inst %d op %zu: %s @%u in cycle %llu, model %s @%u in cycle %llu", c0, k,
               pins[k].we ? "w" : "r", pins[k].addr, as_ull(pins[k].cycle), want.we ? "w" : "r",
               want.addr, as_ull(run.s + want.offset));
      break;
    }
    if (pins[k].cycle < edge) edge_instr = want.instr;
  }
  ctx.check(edge_instr == row_fast_up && pair_at(tb, c0, edge - 2) != pair_at(tb, c0, edge - 1),
            "abort edge %llu not inside a concurrent element (instr %d)", as_ull(edge), edge_instr);
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const uint64_t late = first_test_op_from(tb, inst, edge + kAbortQuiet);
    ctx.check(late == ~0ull, "inst %d: test op in cycle %llu, abort edge %llu", inst, as_ull(late),
              as_ull(edge));
  }

  const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  ctx.check((status & (SMB_ST_DONE | SMB_ST_ABORTED | SMB_ST_BUSY | SMB_ST_FAIL)) ==
                (SMB_ST_DONE | SMB_ST_ABORTED) && !tb.busy(),
            "STATUS 0x%08x after the abort", status);
  const uint32_t aborted = apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(aborted == (1u << plan.group), "GROUP_ABORTED 0x%04x", aborted);

  // functional path on every instance
  const uint64_t from = tb.cycle();
  const uint64_t mismatches = tb.func_mismatches();
  tb.func_traffic((1ull << tb.num_inst()) - 1, 0.5);
  tb.tick(400);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the abort",
            as_ull(tb.func_mismatches() - mismatches));
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    ctx.check(func_ops_from(tb, inst, from) > 0, "inst %d: no functional op after the abort", inst);
    ctx.check(first_test_op_from(tb, inst, from) == ~0ull, "inst %d: test op during functional traffic",
              inst);
  }

  // a clean run afterwards
  MarchRun next;
  next.plan = two_port_group(0, 10, {c0 + 1}, 1);
  if (!march_run(tb, ctx, next)) return;
  march_check(tb, ctx, next);
  ctx.check(!(apb_read_ok(tb, ctx, SMB_STATUS, "STATUS") & SMB_ST_ABORTED), "ABORTED kept by the next run");
}
