// ============================================================================
// log_util.cpp : log, stream and ROM signature runs against the log model
// ============================================================================
#include "log_util.h"

#include <algorithm>
#include <memory>
#include <random>
#include <set>

#include "Vsmb_top.h"

namespace {

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};

std::vector<ModelOp> visible_ops(Shape shape, const LaneResult& lane) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : lane.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

std::string op_text(bool we, bool spare, uint32_t addr) {
  return std::string(we ? "w" : "r") + (spare ? " spare" : "") + " @" + std::to_string(addr);
}

// the pins must show the program's ops in order, none lost or repeated
bool check_sequence(Tb& tb, TestCtx& ctx, int inst, const std::vector<ModelOp>& model,
                    const std::vector<PinOp>& pins, bool partial) {
  const Shape shape = tb.shape_of(inst);
  const Bits mask = Bits::ones(shape_macro_width(shape));
  const bool data_seen = shape == Shape::A || shape == Shape::B;
  const size_t count = std::min(model.size(), pins.size());
  for (size_t k = 0; k < count; ++k) {
    const ModelOp& want = model[k];
    const PinOp& seen = pins[k];
    bool same = seen.we == want.we && seen.spare == want.spare && seen.addr == want.addr;
    if (same && data_seen && (seen.wdata & mask) != want.data) same = false;
    if (!same) {
      ctx.fail("inst %d op %zu (pass %d bg %d instr %d op %d): program has %s, pins show %s in "
               "cycle %llu", inst, k, want.pass, want.bg, want.instr, want.op,
               op_text(want.we, want.spare, want.addr).c_str(),
               op_text(seen.we, seen.spare, seen.addr).c_str(), as_ull(seen.cycle));
      return false;
    }
  }
  if (partial && pins.size() <= model.size()) return true;
  return ctx.check(model.size() == pins.size(), "inst %d: %zu test ops at the pins, program has %zu",
                   inst, pins.size(), model.size());
}

}  // namespace

// ============================================================================
// Run description
// ============================================================================
void log_stick_io(Tb& tb, int inst, const MarchGroup& group, int io, uint32_t words) {
  const Shape shape = tb.shape_of(inst);
  const Topo& topo = group.topo[static_cast<int>(shape)];
  MacroModel& mem = tb.mem(inst);
  const uint32_t lfsr = lfsr_seed_value(group.seed);
  for (const PassGeom& pass : lane_passes(shape, topo)) {
    for (uint32_t addr = 0; addr < std::min(pass.words, words); ++addr) {
      const bool expected = pin_word(shape, topo, pass, addr, group.bg_kind[0], lfsr, false).get(io);
      Fault fault;
      fault.kind = Fault::StuckAt;
      fault.prow = mem.prow_of(addr, pass.spare);
      fault.pcol = mem.pcol_of(addr, io);
      fault.value = (!expected) ^ mem.inverted(fault.prow, fault.pcol);
      mem.add_fault(fault);
    }
  }
}

std::vector<uint32_t> log_read_program(int reads) {
  std::string ops = "r0";
  for (int k = 1; k < reads; ++k) ops += ",r0";
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops(ops)), encode_end()};
}

std::vector<uint32_t> log_write_read_program(int reads) {
  std::vector<uint32_t> words = log_read_program(reads);
  words.insert(words.begin(), encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")));
  return words;
}

void log_program(Tb& tb, TestCtx& ctx, const LogPlan& plan) {
  const MarchGroup& first = plan.groups.front();
  for (Shape shape : kShapes)
    apb_write_ok(tb, ctx, SMB_TOPO(static_cast<int>(shape)),
                 reg::topo_value(first.topo[static_cast<int>(shape)]), "TOPO");

  std::map<int, int> group_of;
  uint32_t enable = 0;
  for (const MarchGroup& group : plan.groups) {
    for (int inst : group.members) group_of[inst] = group.group;
    enable |= 1u << group.group;
  }
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    auto found = group_of.find(inst);
    apb_write_ok(tb, ctx, SMB_INST_CFG(inst),
                 found == group_of.end() ? 0u : SMB_ICFG(found->second, 1), "INST_CFG");
  }

  for (const MarchGroup& group : plan.groups) {
    apb_write_ok(tb, ctx, SMB_GROUP_CFG(group.group), SMB_GCFG(group.ctrl, group.prog), "GROUP_CFG");
    uint32_t bg_list = 0;
    for (int k = 0; k < kMaxBg; ++k) bg_list |= SMB_BG_ENTRY(k, group.bg_kind[k]);
    apb_write_ok(tb, ctx, SMB_BG_COUNT(group.ctrl), static_cast<uint32_t>(group.bg_count), "BG_COUNT");
    apb_write_ok(tb, ctx, SMB_LFSR_SEED(group.ctrl), group.seed, "LFSR_SEED");
    apb_write_ok(tb, ctx, SMB_BG_LIST(group.ctrl), bg_list, "BG_LIST");
    if (group.prog == SMB_PROG_USER) {
      std::vector<uint32_t> words = group.ucode;
      words.resize(kUcodeDepth, 0u);
      for (int k = 0; k < kUcodeDepth; ++k)
        apb_write_ok(tb, ctx, SMB_UCODE(group.ctrl, k), words[k], "UCODE");
    }
  }
  apb_write_ok(tb, ctx, SMB_GROUP_ENABLE, enable, "GROUP_ENABLE");

  apb_write_ok(tb, ctx, SMB_LOG_MODE, static_cast<uint32_t>(plan.mode), "LOG_MODE");
  apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(plan.diag_inst), "DIAG_INST");
  apb_write_ok(tb, ctx, SMB_STOP_COUNT, static_cast<uint32_t>(plan.stop_count), "STOP_COUNT");
  for (const auto& entry : plan.exp_sig) {
    const int rom = entry.first - tb.first_of(Shape::D);
    apb_write_ok(tb, ctx, SMB_EXP_SIG_LO(rom), static_cast<uint32_t>(entry.second), "EXP_SIG_LO");
    apb_write_ok(tb, ctx, SMB_EXP_SIG_HI(rom), static_cast<uint32_t>(entry.second >> 32), "EXP_SIG_HI");
  }
}

void log_invoke(Tb& tb, TestCtx& ctx, LogRun& run, bool clear_sink) {
  run.before.clear();
  for (const MarchGroup& group : run.plan.groups)
    for (int inst : group.members) run.before.emplace(inst, tb.mem(inst));
  tb.clear_monitors();
  if (clear_sink) tb.bitmap().clear();
  bool err = false;
  run.invoke_edge = log_write_edge(tb, SMB_CMD, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "invoke refused");
}

// ============================================================================
// Expected results
// ============================================================================
LogExpect log_expect(Tb& tb, TestCtx& ctx, const LogRun& run) {
  LogExpect expect;
  std::vector<std::pair<int, int>> roms;     // instance, group index

  for (size_t g = 0; g < run.plan.groups.size(); ++g) {
    const MarchGroup& group = run.plan.groups[g];
    LogGroupResult& result = expect.groups[group.group];

    // s from the first op at the pins of any member
    uint64_t s = ~0ull;
    for (int inst : group.members) {
      const std::vector<ModelOp> model =
          visible_ops(tb.shape_of(inst), run_lane(march_lane_cfg(group, tb.shape_of(inst)), nullptr));
      const std::vector<PinOp> pins = march_test_ops(tb, inst);
      if (model.empty() || pins.empty() || pins.front().cycle < model.front().offset) continue;
      s = std::min(s, pins.front().cycle - model.front().offset);
    }
    if (!ctx.check(s != ~0ull, "group %d: no test op at the pins", group.group)) {
      expect.ok = false;
      continue;
    }
    result.s = s;
    result.started = true;

    for (int inst : group.members) {
      const Shape shape = tb.shape_of(inst);
      LaneCfg cfg = march_lane_cfg(group, shape);
      cfg.base_cycle = s;
      MacroModel mem = run.before.at(inst);
      const LaneResult lane = run_lane(cfg, &mem);
      const std::vector<ModelOp> model = visible_ops(shape, lane);
      const std::vector<PinOp> pins = march_test_ops(tb, inst);
      if (!check_sequence(tb, ctx, inst, model, pins, run.partial)) expect.ok = false;

      std::vector<uint64_t> cycles;
      for (const PinOp& op : pins) cycles.push_back(op.cycle);
      expect.op_cycles[inst] = cycles;
      expect.lanes[inst] = lane;

      // end cycle from the last op at the pins, so earlier freezes are included
      uint64_t end = s + lane.end_offset;
      if (!model.empty() && !pins.empty() && pins.size() == model.size())
        end = pins.back().cycle + (lane.end_offset - model.back().offset);
      result.end_cycle = std::max(result.end_cycle, end);

      // an aborted run logs only the reads that reached the pins
      LaneResult placed = lane;
      if (run.partial) {
        std::set<uint64_t> reached;
        for (size_t k = 0; k < model.size() && k < pins.size(); ++k) reached.insert(model[k].offset);
        placed.fails.clear();
        for (const ModelFail& fail : lane.fails)
          if (reached.count(fail.offset)) placed.fails.push_back(fail);
      }
      std::string why;
      if (!place_fails(inst, group.ctrl, shape, placed, cycles, expect.fails, &why)) {
        ctx.fail("%s", why.c_str());
        expect.ok = false;
      }
      if (shape == Shape::D) {
        MacroModel rom = run.before.at(inst);
        expect.signature[inst] = misr_signature(rom_reads(lane, rom, cycles, s));
        roms.push_back({inst, static_cast<int>(g)});
      }
    }
  }

  // signature compare once every lane of the group has ended
  for (const auto& entry : roms) {
    const MarchGroup& group = run.plan.groups[entry.second];
    const auto found = run.plan.exp_sig.find(entry.first);
    const uint64_t exp_sig = found == run.plan.exp_sig.end() ? 0 : found->second;
    const uint64_t sig = expect.signature.at(entry.first);
    if (sig != exp_sig && !run.partial)
      expect.fails.push_back(signature_record(entry.first, group.ctrl, sig, exp_sig,
                                              expect.groups.at(group.group).end_cycle));
  }

  LogConfig cfg;
  cfg.mode = run.plan.mode;
  cfg.diag_inst = run.plan.diag_inst;
  expect.outcome = fail_tree(expect.fails, cfg);
  return expect;
}

void log_check_dyn_fail(Tb& tb, TestCtx& ctx, const LogExpect& expect) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    std::vector<uint64_t> expected;
    for (const LogRecord& fail : expect.fails)
      if (fail.inst == inst) expected.push_back(fail.cycle);
    std::sort(expected.begin(), expected.end());
    const std::vector<uint64_t>& seen = tb.dyn_fail_cycles(inst);
    ctx.check(seen == expected, "inst %d dyn_fail cycles %s, model %s", inst,
              march_cycles_text(seen).c_str(), march_cycles_text(expected).c_str());
  }
}

// ============================================================================
// Register access
// ============================================================================
// The write acts at the edge before the cycle of PREADY.
uint64_t log_write_edge(Tb& tb, uint16_t addr, uint32_t value, bool* err) {
  tb.apb_write(addr, value, err);
  return tb.apb_last_ready_cycle() - 1;
}

RecordBeats log_read_entry(Tb& tb, TestCtx& ctx) {
  RecordWords words;
  for (int k = 0; k < 6; ++k) words[k] = apb_read_ok(tb, ctx, SMB_LOG_ENTRY(k), "ENTRY");
  RecordBeats beats;
  for (int k = 0; k < 3; ++k)
    beats[k] = words[2 * k] | (static_cast<uint64_t>(words[2 * k + 1]) << 32);
  return beats;
}

bool log_pop(Tb& tb, TestCtx& ctx) {
  bool err = false;
  tb.apb_write(SMB_LOG_CMD, SMB_LOG_CMD_POP, &err);
  return ctx.check(!err, "POP refused");
}

uint32_t log_status(Tb& tb, TestCtx& ctx) { return apb_read_ok(tb, ctx, SMB_LOG_STATUS, "LOG_STATUS"); }

// A running diagnosis instance refills the log while it is drained, so the
// guard is far above the records of any run here.
void log_drain(Tb& tb, TestCtx& ctx, std::vector<RecordBeats>& out) {
  constexpr int kGuard = 8192;
  for (int guard = 0; guard < kGuard; ++guard) {
    if (SMB_LST_COUNT(log_status(tb, ctx)) == 0) return;
    out.push_back(log_read_entry(tb, ctx));
    if (!log_pop(tb, ctx)) return;
  }
  ctx.fail("log not empty after %d pops", kGuard);
}

// ============================================================================
// Checks
// ============================================================================
size_t log_check_records(TestCtx& ctx, const char* what, const std::vector<RecordBeats>& seen,
                         const std::vector<LogRecord>& expected) {
  const size_t count = std::min(seen.size(), expected.size());
  for (size_t k = 0; k < count; ++k) {
    const RecordBeats want = record_beats(expected[k]);
    if (seen[k] != want) {
      ctx.fail("%s record %zu: seen %s (%s), model %s (%s), read in cycle %llu", what, k,
               beats_text(seen[k]).c_str(), record_text(decode_beats(seen[k])).c_str(),
               beats_text(want).c_str(), record_text(expected[k]).c_str(),
               as_ull(expected[k].read_cycle));
      return k;
    }
  }
  ctx.check(seen.size() == expected.size(), "%s: %zu records, model %zu", what, seen.size(),
            expected.size());
  return count;
}

std::vector<RecordBeats> sink_records(const Tb& tb) {
  std::vector<RecordBeats> out;
  for (const BitmapSink::Record& record : tb.bitmap().records())
    out.push_back(record.beats);
  return out;
}

void log_check_count_mode(Tb& tb, TestCtx& ctx, const std::vector<LogRecord>& fails,
                          const char* what) {
  LogConfig cfg;
  cfg.mode = LogMode::Count;
  const LogOutcome outcome = fail_tree(fails, cfg);

  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == outcome.overflow, "%s: OVERFLOW %u, model %llu", what, overflow,
            as_ull(outcome.overflow));
  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  log_check_records(ctx, what, drained, outcome.logged);
}

// ============================================================================
// Fail on every cycle
// ============================================================================
namespace {

// first cycle of every mbist_paused pulse, per controller
class PausedMonitor : public PinAgent {
 public:
  void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }
  void sample(const Vsmb_top& top, uint64_t cycle) override {
    const unsigned paused = top.mbist_paused & 0xFu;
    for (int c = 0; c < NUM_CTRL; ++c)
      if (((paused >> c) & 1u) && !((last_ >> c) & 1u)) rises[c].push_back(cycle);
    last_ = paused;
  }
  std::vector<uint64_t> rises[NUM_CTRL];

 private:
  unsigned last_ = 0;
};

struct StopEvent {
  uint64_t paused_cycle;            // first cycle mbist_paused was seen
  size_t   logged;                  // records taken out of the log before the resume
  uint64_t resume_edge;
};

// waits until the stream has taken every record of the log
void wait_stream_empty(Tb& tb, TestCtx& ctx) {
  for (int guard = 0; guard < 2000; ++guard) {
    if (SMB_LST_COUNT(log_status(tb, ctx)) == 0 && !tb.bitmap().valid()) return;
    tb.tick(10);
  }
  ctx.fail("the stream did not empty the log");
}

void check_stops(Tb& tb, TestCtx& ctx, int ctrl, int stop_count, const std::vector<StopEvent>& stops,
                 const LogExpect& expect, int diag) {
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  const std::vector<uint64_t>& cycles = expect.op_cycles.at(diag);
  size_t first = 0;
  for (size_t j = 0; j < stops.size(); ++j) {
    const StopEvent& stop = stops[j];
    const size_t nth = stop_index(first, stop_count);
    if (!ctx.check(nth < logged.size(), "stop %zu with %zu records since the last resume, STOP_COUNT %d",
                   j, logged.size() - first, stop_count))
      return;
    const uint64_t read = logged[nth].read_cycle;
    ctx.check(stop.logged > nth, "stop %zu after %zu records, the stopping fail is record %zu", j,
              stop.logged, nth);

    // no op from the stop until the resume, then the next op within the bound
    const uint64_t quiet_from =
        std::min(stop.paused_cycle, read + kFailDelay + kLogLatencyMax + kHoldToPins + 1);
    size_t next = 0;
    while (next < cycles.size() && cycles[next] < quiet_from) ++next;

    // mbist_paused only once the fail of the last read before the stop is logged
    const uint64_t last = next > 0 ? cycles[next - 1] : read;
    const uint64_t logged_by = std::max(last, read) + kFailDelay + kLogLatencyMax;
    ctx.check(stop.paused_cycle >= logged_by && stop.paused_cycle <= logged_by + 3,
              "stop %zu: mbist_paused[%d] in cycle %llu, stopping read in cycle %llu, last read "
              "before the stop in cycle %llu", j, ctrl, as_ull(stop.paused_cycle), as_ull(read),
              as_ull(last));
    if (next < cycles.size()) {
      if (!ctx.check(cycles[next] > stop.resume_edge,
                     "stop %zu: op %zu at the pins in cycle %llu, stopped from %llu, resumed at edge %llu",
                     j, next, as_ull(cycles[next]), as_ull(quiet_from), as_ull(stop.resume_edge)))
        return;
      ctx.check(cycles[next] <= stop.resume_edge + kResumeMax,
                "stop %zu: first op after the resume edge %llu in cycle %llu", j,
                as_ull(stop.resume_edge), as_ull(cycles[next]));
    }
    first = stop.logged;
  }
  ctx.check(first + static_cast<size_t>(stop_count) > logged.size(),
            "no stop after record %zu, but %zu more records were logged", first,
            logged.size() - first);
  (void)tb;
}

}  // namespace

void log_every_cycle(Tb& tb, TestCtx& ctx, LogMode mode, int stop_count, bool backpressure) {
  std::mt19937_64 random(ctx.seed * 6364136223846793005ull + 11);
  const int ctrl = 1;
  const int diag = 1;
  const bool stream = mode == LogMode::Stream;

  MarchGroup group = march_group(ctrl, 3, {diag, 2, tb.first_of(Shape::B)}, 2);
  group.prog = SMB_PROG_USER;
  group.ucode = log_read_program(8);
  for (int inst : group.members) log_stick_io(tb, inst, group, 3 + inst);

  LogRun run;
  run.plan.groups = {group};
  run.plan.mode = mode;
  run.plan.diag_inst = diag;
  run.plan.stop_count = stop_count;
  if (backpressure) tb.bitmap().random_ready(0.4, random(), 0.02, 40, 400);
  auto monitor = std::make_shared<PausedMonitor>();
  tb.add_agent(monitor);
  log_program(tb, ctx, run.plan);
  log_invoke(tb, ctx, run);

  // stops and resumes
  std::vector<RecordBeats> drained;
  std::vector<StopEvent> stops;
  const uint64_t watchdog = tb.cycle() + 500000;
  while (!(tb.done() && tb.done_rise_cycle() > run.invoke_edge)) {
    if (tb.cycle() > watchdog) {
      ctx.fail("no mbist_done within 500000 cycles, %zu stops", stops.size());
      return;
    }
    if (!((tb.paused() >> ctrl) & 1u)) {
      // past the depth the log holds issue until it is popped
      if (!stream && tb.cycle() % 256 == 0 &&
          (log_status(tb, ctx) & SMB_LST_HOLD(ctrl)) != 0)
        log_drain(tb, ctx, drained);
      tb.tick();
      continue;
    }
    StopEvent stop;
    stop.paused_cycle = monitor->rises[ctrl].empty() ? tb.cycle() - 1 : monitor->rises[ctrl].back();
    ctx.check((log_status(tb, ctx) & SMB_LST_STOPPED(ctrl)) != 0,
              "mbist_paused[%d] without LOG_STATUS.STOPPED", ctrl);
    if (stream)
      wait_stream_empty(tb, ctx);
    else
      log_drain(tb, ctx, drained);
    stop.logged = stream ? tb.bitmap().records().size() : drained.size();
    bool err = false;
    stop.resume_edge = log_write_edge(tb, SMB_CMD, SMB_CMD_RESUME(ctrl), &err);
    if (!ctx.check(!err, "RESUME refused at stop %zu", stops.size())) return;
    stops.push_back(stop);
    for (int k = 0; k < 8 && ((tb.paused() >> ctrl) & 1u); ++k) tb.tick();
    if (!ctx.check(!((tb.paused() >> ctrl) & 1u), "mbist_paused[%d] still set after RESUME", ctrl))
      return;
  }
  if (stream)
    wait_stream_empty(tb, ctx);
  else
    log_drain(tb, ctx, drained);

  // records against the model
  const LogExpect expect = log_expect(tb, ctx, run);
  const std::vector<LogRecord>& logged = expect.outcome.logged;
  ctx.check(expect.lanes.at(diag).fails.size() == expect.op_cycles.at(diag).size(),
            "the program does not fail on every read of the diagnosis instance");
  const std::vector<RecordBeats> seen = stream ? sink_records(tb) : drained;
  const size_t matched = log_check_records(ctx, stream ? "stream" : "log", seen, logged);
  log_check_dyn_fail(tb, ctx, expect);

  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == expect.outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            as_ull(expect.outcome.overflow));
  const uint32_t status = log_status(tb, ctx);
  ctx.check(SMB_LST_COUNT(status) == 0 && (status & SMB_LST_EMPTY) &&
                !(status & SMB_LST_STOPPED(ctrl)),
            "LOG_STATUS 0x%08x after the run", status);
  if (!stream)
    ctx.check(tb.bitmap().valid_cycles() == 0, "m_bitmap_tvalid high in %llu cycles in stop mode",
              as_ull(tb.bitmap().valid_cycles()));

  if (stop_count > 0) {
    check_stops(tb, ctx, ctrl, stop_count, stops, expect, diag);
    ctx.check(!stops.empty(), "no stop in the run");
  } else {
    ctx.check(stops.empty(), "%zu stops with STOP_COUNT 0", stops.size());
  }

  ctx.note("%zu of %zu records checked, %zu counted, %zu stops, %zu resumes, %llu stream stall cycles",
           matched, logged.size(), expect.outcome.counted.size(), stops.size(), stops.size(),
           as_ull(tb.bitmap().stall_cycles()));
}
