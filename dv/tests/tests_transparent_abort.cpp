// ============================================================================
// tests_transparent_abort.cpp : transparent test abort, reset and test active
// ============================================================================
#include <algorithm>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "../../sw/smb_regs.h"
#include "Vsmb_top.h"
#include "march_util.h"
#include "sched_util.h"

namespace {

constexpr uint64_t kNever       = ~0ull;
constexpr uint64_t kAbortQuiet  = 3;     // no test op from this many cycles after the abort
constexpr uint64_t kAbortMax    = 16;    // done after the abort or the restore point
constexpr uint64_t kReleaseMax  = 8;     // first op after a release, or the abort reaching a lane
constexpr int      kRowBits     = 2;
constexpr int      kSolid       = 0;
constexpr int      kChecker     = 1;
constexpr int      kRowStripe   = 2;
constexpr int      kLfsr        = 4;

// ============================================================================
// Setup
// ============================================================================
std::vector<int> one_of_each(const Tb& tb, int local) {
  return {tb.first_of(Shape::A) + local, tb.first_of(Shape::B) + local,
          tb.first_of(Shape::C) + local};
}

MarchGroup transparent_plan(int ctrl, int group, const std::vector<int>& members, int row_bits,
                            int backgrounds) {
  MarchGroup plan = march_group(ctrl, group, members, row_bits);
  plan.transparent = true;
  plan.bg_count = backgrounds;
  plan.bg_kind[0] = kSolid;
  plan.bg_kind[1] = kChecker;
  plan.bg_kind[2] = kLfsr;
  return plan;
}

// New random contents over every main word, spare I/O bits included, so
// that no run starts from the contents another run left behind.
void fresh_contents(Tb& tb, const std::vector<int>& members, std::mt19937_64& random) {
  for (int inst : members) {
    MacroModel& mem = tb.mem(inst);
    mem.clear_faults();
    const uint32_t words = 1u << shape_geom(mem.shape()).addr_w;
    for (uint32_t addr = 0; addr < words; ++addr) {
      Bits word;
      for (int k = 0; k < Bits::kWords; ++k) word.w[k] = random();
      mem.poke(addr, false, word.masked(mem.macro_w()));
    }
  }
}

// Writes the registers of a second group and leaves those of the first one
// as they are. TOPO is shared, so both plans must use the same topology.
void program_extra_group(Tb& tb, TestCtx& ctx, const MarchGroup& plan) {
  for (int inst : plan.members)
    apb_write_ok(tb, ctx, reg::inst_cfg(inst), reg::inst_cfg_value(true, plan.group, 1),
                 "INST_CFG");
  const uint32_t transparent = plan.transparent ? SMB_GCFG_TRANSPARENT : 0u;
  apb_write_ok(tb, ctx, reg::group_cfg(plan.group),
               reg::group_cfg_value(plan.ctrl, plan.prog) | transparent, "GROUP_CFG");

  uint32_t bg_list = 0;
  for (int k = 0; k < kMaxBg; ++k) bg_list |= static_cast<uint32_t>(plan.bg_kind[k] & 7) << (4 * k);
  apb_write_ok(tb, ctx, reg::bg_count(plan.ctrl), static_cast<uint32_t>(plan.bg_count), "BG_COUNT");
  apb_write_ok(tb, ctx, reg::lfsr_seed(plan.ctrl), plan.seed, "LFSR_SEED");
  apb_write_ok(tb, ctx, reg::bg_list(plan.ctrl), bg_list, "BG_LIST");
  if (plan.prog == reg::PROG_USER) {
    std::vector<uint32_t> words = plan.ucode;
    words.resize(kUcodeDepth, 0u);
    for (int k = 0; k < kUcodeDepth; ++k)
      apb_write_ok(tb, ctx, reg::ucode(plan.ctrl, k), words[k], "UCODE");
  }

  const uint32_t enable = apb_read_ok(tb, ctx, reg::GROUP_ENABLE, "GROUP_ENABLE");
  apb_write_ok(tb, ctx, reg::GROUP_ENABLE, enable | (1u << plan.group), "GROUP_ENABLE");
}

// What march_invoke records, for a group that another run's invoke starts
void prepare_run(Tb& tb, MarchRun& run) {
  run.before.clear();
  run.result.clear();
  run.lane.clear();
  run.started = false;
  run.cmax = 0;
  for (int inst : run.plan.members) {
    run.before.emplace(inst, tb.mem(inst));
    const int shape = static_cast<int>(tb.shape_of(inst));
    if (run.lane.count(shape)) continue;
    run.lane[shape] = run_lane(march_lane_cfg(run.plan, tb.shape_of(inst)), nullptr);
    run.cmax = std::max(run.cmax, run.lane[shape].cost);
  }
}

// ============================================================================
// Model runs
// ============================================================================
// A WAIT or PAUSE under way ends when the abort reaches the lane, which the
// specification bounds but does not fix to a cycle. Those lanes take the
// cycle of their next op at the pins as the abort, once the test has checked
// it against the bound, and the rest of the lane is compared exactly.
struct LaneAbort {
  std::map<int, uint64_t> seen;     // per shape, cycle in which the WAIT or PAUSE ended
  std::map<int, uint64_t> wait;     // per shape, cost of the test-pass WAIT
};

void model_abort(Tb& tb, MarchRun& run, uint64_t edge, const LaneAbort& lanes) {
  run.result.clear();
  for (int inst : run.plan.members) {
    const int shape = static_cast<int>(tb.shape_of(inst));
    LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
    cfg.base_cycle = run.s;
    auto seen = lanes.seen.find(shape);
    cfg.abort_offset = (seen == lanes.seen.end() ? edge : seen->second) - run.s;
    auto wait = lanes.wait.find(shape);
    if (wait != lanes.wait.end()) cfg.wait_cycles = {wait->second};
    MacroModel mem = run.before.at(inst);
    run.result[inst] = run_lane(cfg, &mem, run.frozen);
  }
}

LaneResult model_full(Tb& tb, const MarchRun& run, int inst) {
  LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
  cfg.base_cycle = run.s;
  MacroModel mem = run.before.at(inst);
  return run_lane(cfg, &mem, run.frozen);
}

std::vector<ModelOp> visible(Shape shape, const LaneResult& result) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : result.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

// A lane that stops at once: the pins show the model's ops in order up to
// some op, every op before cycle `cut` is there and none is at cut + 3 or
// later.
void check_pin_prefix(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, const LaneResult& model,
                      uint64_t cut) {
  const Shape shape = tb.shape_of(inst);
  const std::vector<ModelOp> want = visible(shape, model);
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  size_t needed = 0;
  while (needed < want.size() && run.s + want[needed].offset < cut) ++needed;
  if (!ctx.check(pins.size() >= needed && pins.size() <= want.size(),
                 "inst %d: %zu test ops at the pins, %zu ops of the model lie before cycle %llu",
                 inst, pins.size(), needed, static_cast<unsigned long long>(cut)))
    return;
  if (!pins.empty())
    ctx.check(pins.back().cycle < cut + kAbortQuiet,
              "inst %d: test op in cycle %llu, stop at cycle %llu", inst,
              static_cast<unsigned long long>(pins.back().cycle),
              static_cast<unsigned long long>(cut));

  LaneResult prefix = model;
  size_t count = 0;
  size_t keep = 0;
  while (keep < prefix.ops.size() && count < pins.size()) {
    if (op_visible(shape, prefix.ops[keep])) ++count;
    ++keep;
  }
  prefix.ops.resize(keep);
  MarchRun view;
  view.plan = run.plan;
  view.s = run.s;
  view.result[inst] = prefix;
  march_check_pins(tb, ctx, view, inst);
}

// Test-pass cost from the instruction in progress at `offset` to the lane's
// restore point, WAIT and PAUSE counted as one cycle, plus the cycles the
// abort takes to reach the lane (section 22.7)
uint64_t restore_bound(TestCtx& ctx, const LaneResult& nominal, const LaneResult& aborted,
                       uint64_t offset) {
  size_t from = aborted.steps.size();
  for (size_t k = 0; k < aborted.steps.size(); ++k)
    if (aborted.steps[k].start + aborted.steps[k].cost > offset) {
      from = k;
      break;
    }
  if (!ctx.check(from < aborted.steps.size() && aborted.steps.size() <= nominal.steps.size(),
                 "model: no step holds the abort offset %llu",
                 static_cast<unsigned long long>(offset)))
    return 0;
  uint64_t bound = 0;
  for (size_t k = from; k < aborted.steps.size(); ++k) {
    const InstrKind kind = aborted.steps[k].kind;
    bound += kind == InstrKind::Wait || kind == InstrKind::Pause ? 1 : nominal.steps[k].cost;
  }
  return bound + kReleaseMax;
}

// ============================================================================
// Test active and restored
// ============================================================================
struct ActiveWindow {
  uint64_t rise = kNever;    // first cycle with mbist_test_active high
  uint64_t fall = kNever;    // first cycle with it low again
};

ActiveWindow active_window(Tb& tb, TestCtx& ctx, int inst, uint64_t from) {
  ActiveWindow window;
  int rises = 0;
  int falls = 0;
  for (const auto& edge : tb.test_active_edges(inst)) {
    if (edge.first < from) continue;
    if (edge.second) {
      if (rises++ == 0) window.rise = edge.first;
    } else if (rises > 0 && falls++ == 0) {
      window.fall = edge.first;
    }
  }
  ctx.check(rises == 1 && falls == 1,
            "inst %d: mbist_test_active rose %d and fell %d times from cycle %llu", inst, rises,
            falls, static_cast<unsigned long long>(from));
  return window;
}

void check_restored(Tb& tb, TestCtx& ctx, int inst, uint64_t from, uint64_t expected) {
  std::vector<uint64_t> seen;
  for (uint64_t cycle : tb.restored_cycles(inst))
    if (cycle >= from) seen.push_back(cycle);
  const std::vector<uint64_t> want =
      expected == kNever ? std::vector<uint64_t>{} : std::vector<uint64_t>{expected};
  ctx.check(seen == want, "inst %d: mbist_restored in cycles %s, expected %s", inst,
            march_cycles_text(seen).c_str(), march_cycles_text(want).c_str());
}

void check_never_active(Tb& tb, TestCtx& ctx, const std::vector<int>& busy, uint64_t from) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    if (std::find(busy.begin(), busy.end(), inst) != busy.end()) continue;
    bool active = false;
    for (const auto& edge : tb.test_active_edges(inst)) active |= edge.first >= from && edge.second;
    ctx.check(!active, "inst %d outside every group raised mbist_test_active", inst);
    check_restored(tb, ctx, inst, from, kNever);
  }
}

// ============================================================================
// Status
// ============================================================================
void check_aborted_status(Tb& tb, TestCtx& ctx, uint32_t aborted) {
  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  ctx.check((status & reg::ST_DONE) && (status & reg::ST_ABORTED) &&
                !(status & (reg::ST_BUSY | reg::ST_FAIL | reg::ST_ERROR)) && !tb.fail(),
            "STATUS 0x%08x after the abort, expected DONE and ABORTED only", status);
  const uint32_t group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(group_aborted == aborted, "GROUP_ABORTED 0x%04x, expected 0x%04x", group_aborted,
            aborted);
  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  const uint32_t group_error = apb_read_ok(tb, ctx, reg::GROUP_ERROR, "GROUP_ERROR");
  ctx.check(group_fail == 0 && group_error == 0, "GROUP_FAIL 0x%04x and GROUP_ERROR 0x%04x",
            group_fail, group_error);
  const uint32_t fail_lo = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO");
  const uint32_t fail_hi = apb_read_ok(tb, ctx, reg::INST_FAIL_HI, "INST_FAIL_HI");
  ctx.check(fail_lo == 0 && fail_hi == 0, "INST_FAIL 0x%08x%08x after an abort without faults",
            fail_hi, fail_lo);
}

void check_no_dyn_fail(Tb& tb, TestCtx& ctx, const std::vector<int>& members) {
  for (int inst : members)
    ctx.check(tb.dyn_fail_cycles(inst).empty(), "inst %d: mbist_dyn_fail in cycles %s", inst,
              march_cycles_text(tb.dyn_fail_cycles(inst)).c_str());
}

void check_no_writes(Tb& tb, TestCtx& ctx, int inst) {
  for (const PinOp& op : march_test_ops(tb, inst))
    if (op.we) {
      ctx.fail("inst %d: test write at @%u in cycle %llu", inst, op.addr,
               static_cast<unsigned long long>(op.cycle));
      return;
    }
}

// Random traffic on every instance after the run: the functional path of
// the harness stays clean and no test op comes back.
void check_functional_after(Tb& tb, TestCtx& ctx) {
  const uint64_t from = tb.cycle();
  const uint64_t mismatches = tb.func_mismatches();
  tb.func_traffic(tb.num_inst() >= 64 ? ~0ull : (1ull << tb.num_inst()) - 1, 0.5);
  tb.tick(300);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the run",
            static_cast<unsigned long long>(tb.func_mismatches() - mismatches));
  for (int inst = 0; inst < tb.num_inst(); ++inst)
    ctx.check(first_test_op(tb, inst, from) == kNever,
              "inst %d: test op during functional traffic after the run", inst);
}

// ============================================================================
// Abort checks
// ============================================================================
struct AbortSeen {
  uint64_t edge    = 0;
  uint64_t restore = 0;      // latest restore point of a deferred lane, or the edge
  uint64_t done    = 0;
};

bool wait_done(Tb& tb, TestCtx& ctx, uint64_t limit) {
  while (!tb.done() && tb.cycle() < limit) tb.tick();
  return ctx.check(tb.done(), "mbist_done not high by cycle %llu",
                   static_cast<unsigned long long>(limit));
}

// Transparent group aborted at `edge`. Lanes still predicting stop at once,
// the others run to their restore points exactly as the model says.
AbortSeen check_transparent_abort(Tb& tb, TestCtx& ctx, MarchRun& run, uint64_t edge,
                                  const LaneAbort& lanes = {}) {
  AbortSeen seen;
  seen.edge = edge;
  seen.restore = edge;
  seen.done = tb.done_rise_cycle();
  model_abort(tb, run, edge, lanes);
  const uint64_t offset = edge - run.s;
  const uint64_t frozen_after = static_cast<uint64_t>(std::count_if(
      run.frozen.begin(), run.frozen.end(), [&](uint64_t cycle) { return cycle >= offset; }));

  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const LaneResult& nominal = run.lane.at(static_cast<int>(shape));
    const LaneResult& result = run.result.at(inst);
    ctx.check(result.aborted, "model: inst %d was not aborted at offset %llu", inst,
              static_cast<unsigned long long>(offset));
    if (offset < nominal.test_start) {
      check_pin_prefix(tb, ctx, run, inst, model_full(tb, run, inst), edge);
      check_no_writes(tb, ctx, inst);
      continue;
    }
    march_check_pins(tb, ctx, run, inst);
    const uint64_t restore = run.s + result.stop_offset;
    seen.restore = std::max(seen.restore, restore);
    const uint64_t bound = restore_bound(ctx, nominal, result, offset) + frozen_after;
    ctx.check(restore <= edge + bound,
              "inst %d: restore point in cycle %llu, abort edge %llu, bound %llu cycles", inst,
              static_cast<unsigned long long>(restore), static_cast<unsigned long long>(edge),
              static_cast<unsigned long long>(bound));
  }

  ctx.check(seen.done > edge && seen.done <= seen.restore + kAbortMax,
            "mbist_done rose in cycle %llu, abort edge %llu, restore point %llu",
            static_cast<unsigned long long>(seen.done), static_cast<unsigned long long>(edge),
            static_cast<unsigned long long>(seen.restore));

  // A request in the first low cycle reaches the pins in the next one, so the
  // last test op may share that cycle. The members stay out of functional use
  // until the slowest deferred lane of their group has reached its restore point.
  for (int inst : run.plan.members) {
    const ActiveWindow window = active_window(tb, ctx, inst, run.invoke_cycle);
    const uint64_t last = std::max(last_test_op(tb, inst) == kNever ? 0 : last_test_op(tb, inst),
                                   seen.restore);
    ctx.check(window.rise != kNever && window.rise + 2 <= run.s,
              "inst %d: mbist_test_active rose in cycle %llu, first test op in cycle %llu", inst,
              static_cast<unsigned long long>(window.rise), static_cast<unsigned long long>(run.s));
    ctx.check(window.fall >= last && window.fall <= seen.done,
              "inst %d: mbist_test_active fell in cycle %llu, restore point or last op %llu, "
              "done %llu",
              inst, static_cast<unsigned long long>(window.fall),
              static_cast<unsigned long long>(last), static_cast<unsigned long long>(seen.done));
    check_restored(tb, ctx, inst, run.invoke_cycle, window.fall);
  }
  check_no_dyn_fail(tb, ctx, run.plan.members);
  march_check_contents(tb, ctx, run);
  return seen;
}

// Standard group aborted at `edge` on another controller: it stops at once.
void check_standard_abort(Tb& tb, TestCtx& ctx, const MarchRun& run, const AbortSeen& seen) {
  for (int inst : run.plan.members) {
    check_pin_prefix(tb, ctx, run, inst, model_full(tb, run, inst), seen.edge);
    const ActiveWindow window = active_window(tb, ctx, inst, run.invoke_cycle);
    const uint64_t last = last_test_op(tb, inst);
    ctx.check(window.fall != kNever && (last == kNever || window.fall >= last) &&
                  window.fall <= seen.done,
              "inst %d: mbist_test_active fell in cycle %llu, last op %llu, done %llu", inst,
              static_cast<unsigned long long>(window.fall), static_cast<unsigned long long>(last),
              static_cast<unsigned long long>(seen.done));
    check_restored(tb, ctx, inst, run.invoke_cycle, kNever);
  }
}

// An abort offset inside the test pass of every lane listed and at least
// `margin` cycles from any instruction boundary of theirs, so the lane in
// progress is the same whatever the command latency.
uint64_t quiet_offset(TestCtx& ctx, const MarchRun& run, const std::vector<int>& shapes,
                      uint64_t lo, uint64_t hi, uint64_t margin, std::mt19937_64& random) {
  for (int tries = 0; tries < 1000 && hi > lo; ++tries) {
    const uint64_t offset = lo + random() % (hi - lo);
    bool quiet = true;
    for (int shape : shapes) {
      const LaneResult& lane = run.lane.at(shape);
      quiet &= offset >= lane.test_start + margin && offset + margin < lane.cost;
      for (const ModelStep& step : lane.steps)
        quiet &= offset + margin <= step.start || offset >= step.start + margin;
    }
    if (quiet) return offset;
  }
  ctx.fail("no abort offset between %llu and %llu clear of the instruction boundaries",
           static_cast<unsigned long long>(lo), static_cast<unsigned long long>(hi));
  return lo;
}

void tick_to(Tb& tb, uint64_t cycle) {
  if (tb.cycle() < cycle) tb.tick(static_cast<int>(cycle - tb.cycle()));
}

// The CMD write takes a few cycles before its edge, so it starts early.
uint64_t abort_near(Tb& tb, TestCtx& ctx, uint64_t cycle) {
  tick_to(tb, cycle > 4 ? cycle - 4 : 0);
  bool err = false;
  const uint64_t edge = cmd_write(tb, reg::CMD_ABORT, &err);
  ctx.check(!err, "ABORT refused");
  return edge;
}

// ============================================================================
// Programs
// ============================================================================
// up (r0, w1), <middle>, down (r1, w0), END: every word is inverted while
// the middle instruction runs in the test pass
std::vector<uint32_t> inverted_middle(uint32_t middle) {
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1")), middle,
          encode_element(AddrOrder::ColumnFast, true, parse_ops("r1,w0")), encode_end()};
}

// first step of a kind in the test pass of a lane
const ModelStep* test_step(const LaneResult& lane, InstrKind kind) {
  for (const ModelStep& step : lane.steps)
    if (!step.predict && step.start >= lane.test_start && step.kind == kind) return &step;
  return nullptr;
}

// ============================================================================
// Functional requests every cycle
// ============================================================================
template <class T>
bool port_bit(const T& sig, int b) {
  if constexpr (std::is_integral<T>::value)
    return (uint64_t(sig) >> b) & 1u;
  else
    return (sig[size_t(b >> 5)] >> (b & 31)) & 1u;
}

template <class T>
Bits port_bits(const T& sig, int lo, int width) {
  Bits r;
  for (int i = 0; i < width; ++i) r.set(i, port_bit(sig, lo + i));
  return r;
}

// Functional read data against the macro read data of the same cycle
class ReadDataProbe : public PinAgent {
 public:
  ReadDataProbe(const Tb& tb, std::vector<int> insts) : tb_(tb), insts_(std::move(insts)) {}

  void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }

  void sample(const Vsmb_top& top, uint64_t cycle) override {
    for (int inst : insts_) {
      const Shape shape = tb_.shape_of(inst);
      const int n = inst - tb_.first_of(shape);
      const ShapeGeom& g = shape_geom(shape);
      Bits func;
      Bits macro;
      switch (shape) {
        case Shape::A:
          func = port_bits(top.s_func_a_rdata, n * g.data_w, g.data_w);
          macro = port_bits(top.m_mem_a_rdata, n * g.macro_w, g.data_w);
          break;
        case Shape::B:
          func = port_bits(top.s_func_b_rdata, n * g.data_w, g.data_w);
          macro = port_bits(top.m_mem_b_rdata, n * g.macro_w, g.data_w);
          break;
        case Shape::C:
          func = port_bits(top.s_func_c_rdata, n * g.data_w, g.data_w);
          macro = port_bits(top.m_mem_c_rdata, n * g.macro_w, g.data_w);
          break;
        default:
          func = port_bits(top.s_func_d_rdata, n * g.data_w, g.data_w);
          macro = port_bits(top.m_mem_d_rdata, n * g.macro_w, g.data_w);
          break;
      }
      if (func != macro) mismatches_[inst].push_back(cycle);
    }
  }

  std::vector<uint64_t> mismatches(int inst, uint64_t from, uint64_t to) const {
    std::vector<uint64_t> cycles;
    auto found = mismatches_.find(inst);
    if (found == mismatches_.end()) return cycles;
    for (uint64_t cycle : found->second)
      if (cycle >= from && cycle <= to) cycles.push_back(cycle);
    return cycles;
  }

 private:
  const Tb& tb_;
  std::vector<int> insts_;
  std::map<int, std::vector<uint64_t>> mismatches_;
};

// One functional request per member and cycle. Until an instance's
// mbist_test_active has been seen falling, every request is a read of a word
// outside the tested range, so it never changes the contents and never looks
// like a test op. After that, requests are random reads and writes anywhere.
class FuncDriver {
 public:
  FuncDriver(Tb& tb, const MarchGroup& plan, uint64_t seed)
      : tb_(tb), plan_(plan), random_(seed) {
    for (int inst : plan.members) state_[inst];
  }

  void tick() {
    const uint64_t cycle = tb_.cycle();
    for (auto& entry : state_) {
      const int inst = entry.first;
      State& state = entry.second;
      const Tb::FuncReq req = state.fell ? random_request(inst) : tagged_read(inst, cycle);
      tb_.func_request(inst, req);
      state.requests[cycle] = req;
    }
    tb_.tick();
    for (auto& entry : state_) {
      State& state = entry.second;
      const bool active = tb_.test_active(entry.first);
      if (active) state.rose = true;
      if (state.rose && !active && !state.fell) {
        state.fell = true;
        after_.emplace(entry.first, tb_.mem(entry.first));
      }
    }
  }

  bool fell(int inst) const { return state_.at(inst).fell; }
  bool all_fell() const {
    for (const auto& entry : state_)
      if (!entry.second.fell) return false;
    return true;
  }
  // member contents in the first cycle of test_active low, before any write of the traffic
  const MacroModel& after(int inst) const { return after_.at(inst); }
  const std::map<uint64_t, Tb::FuncReq>& requests(int inst) const {
    return state_.at(inst).requests;
  }

 private:
  struct State {
    bool rose = false;
    bool fell = false;
    std::map<uint64_t, Tb::FuncReq> requests;
  };

  Tb::FuncReq tagged_read(int inst, uint64_t cycle) {
    const Shape shape = tb_.shape_of(inst);
    const Topo& topo = plan_.topo[static_cast<int>(shape)];
    const uint32_t tested = 1u << (topo.row_bits + topo.col_bits);
    const uint32_t words = 1u << shape_geom(shape).addr_w;
    Tb::FuncReq req;
    req.rd = true;
    req.raddr = tested + static_cast<uint32_t>(cycle % (words - tested));
    req.waddr = req.raddr;
    return req;
  }

  Tb::FuncReq random_request(int inst) {
    const Shape shape = tb_.shape_of(inst);
    const ShapeGeom& g = shape_geom(shape);
    const uint32_t addr_mask = (1u << g.addr_w) - 1;
    Tb::FuncReq req;
    req.waddr = static_cast<uint32_t>(random_()) & addr_mask;
    req.raddr = static_cast<uint32_t>(random_()) & addr_mask;
    for (int k = 0; k < Bits::kWords; ++k) {
      req.wdata.w[k] = random_();
      req.wmask.w[k] = random_();
    }
    if (random_() % 3 == 0) req.wmask = Bits::ones(g.data_w);
    req.wdata = req.wdata.masked(g.data_w);
    req.wmask = req.wmask.masked(g.data_w);
    const unsigned pick = static_cast<unsigned>(random_() % 8);
    if (shape == Shape::C) {
      req.wr = pick & 1u;
      req.rd = pick & 2u;
    } else {
      req.wr = pick < 3;
      req.rd = pick >= 3 && pick < 7;
      if (req.rd) req.raddr = req.waddr;
    }
    return req;
  }

  Tb& tb_;
  MarchGroup plan_;
  std::mt19937_64 random_;
  std::map<int, State> state_;
  std::map<int, MacroModel> after_;
};

// ops at the pins in one cycle, and how many of them are functional
struct CycleOps {
  int all = 0;
  int func = 0;
};

CycleOps ops_in(const Tb& tb, int inst, uint64_t cycle) {
  CycleOps count;
  for (const PinOp& op : tb.pin_ops(inst))
    if (op.cycle == cycle) {
      ++count.all;
      count.func += op.func;
    }
  return count;
}

int request_ops(const Tb::FuncReq& req) { return int(req.wr) + int(req.rd); }

// Switch-over of one member against the requests of every cycle
void check_collar_switch(Tb& tb, TestCtx& ctx, const FuncDriver& driver,
                         const ReadDataProbe& probe, int inst, const ActiveWindow& window,
                         uint64_t last_cycle) {
  const std::map<uint64_t, Tb::FuncReq>& requests = driver.requests(inst);
  if (requests.empty() || window.rise == kNever || window.fall == kNever) return;
  const uint64_t first = requests.begin()->first;

  // taken up to the first cycle of test_active
  for (uint64_t cycle = std::max(first, window.rise > 8 ? window.rise - 8 : 0);
       cycle <= window.rise; ++cycle) {
    const CycleOps seen = ops_in(tb, inst, cycle + 1);
    ctx.check(seen.func == request_ops(requests.at(cycle)),
              "inst %d: functional request of cycle %llu (test_active rose in %llu) %s the pins",
              inst, static_cast<unsigned long long>(cycle),
              static_cast<unsigned long long>(window.rise),
              seen.func ? "reached" : "did not reach");
  }

  // dropped from the second cycle of test_active until it falls
  uint64_t leaked = 0;
  uint64_t first_leak = kNever;
  for (uint64_t cycle = window.rise + 1; cycle < window.fall; ++cycle)
    if (ops_in(tb, inst, cycle + 1).func) {
      ++leaked;
      if (first_leak == kNever) first_leak = cycle;
    }
  ctx.check(leaked == 0,
            "inst %d: %llu functional requests reached the pins while test_active was high "
            "(cycles %llu to %llu), first from cycle %llu",
            inst, static_cast<unsigned long long>(leaked),
            static_cast<unsigned long long>(window.rise),
            static_cast<unsigned long long>(window.fall - 1),
            static_cast<unsigned long long>(first_leak));

  // plain pipeline from the first cycle of test_active low
  uint64_t wrong = 0;
  uint64_t first_wrong = kNever;
  for (uint64_t cycle = window.fall; cycle < last_cycle; ++cycle) {
    auto found = requests.find(cycle);
    const int want = found == requests.end() ? 0 : request_ops(found->second);
    const CycleOps seen = ops_in(tb, inst, cycle + 1);
    if (seen.all != want || seen.func != want) {
      ++wrong;
      if (first_wrong == kNever) first_wrong = cycle;
    }
  }
  ctx.check(wrong == 0,
            "inst %d: %llu functional requests from cycle %llu (test_active fell) not taken as "
            "the plain pipeline, first in cycle %llu",
            inst, static_cast<unsigned long long>(wrong),
            static_cast<unsigned long long>(window.fall),
            static_cast<unsigned long long>(first_wrong));

  const std::vector<uint64_t> before = probe.mismatches(inst, first, window.rise);
  const std::vector<uint64_t> after = probe.mismatches(inst, window.fall, last_cycle);
  ctx.check(before.empty() && after.empty(),
            "inst %d: functional read data differs from the macro's in cycles %s before and %s "
            "after test_active",
            inst, march_cycles_text(before).c_str(), march_cycles_text(after).c_str());
}

bool same_contents(TestCtx& ctx, int inst, const MacroModel& seen, const MacroModel& before) {
  const uint32_t words = 1u << shape_geom(seen.shape()).addr_w;
  for (uint32_t addr = 0; addr < words; ++addr) {
    const Bits now = seen.peek(addr, false);
    const Bits was = before.peek(addr, false);
    if (now != was) {
      ctx.fail("inst %d word %u: %s at the end of the test, %s at the invoke", inst, addr,
               now.to_hex(seen.macro_w()).c_str(), was.to_hex(seen.macro_w()).c_str());
      return false;
    }
  }
  return true;
}

// Runs one group with a functional request on every member in every cycle
void run_collar_window(Tb& tb, TestCtx& ctx, const MarchGroup& plan, uint64_t seed) {
  march_program(tb, ctx, plan);
  auto probe = std::make_shared<ReadDataProbe>(tb, plan.members);
  tb.add_agent(probe);
  FuncDriver driver(tb, plan, seed);
  for (int k = 0; k < 24; ++k) driver.tick();

  MarchRun run;
  run.plan = plan;
  prepare_run(tb, run);
  tb.clear_monitors();
  run.invoke_cycle = tb.cycle();
  tb.apb_start(true, reg::CMD, reg::CMD_INVOKE);
  while (tb.apb_busy()) driver.tick();
  ctx.check(!tb.apb_last_err(), "INVOKE refused");

  const uint64_t limit = tb.cycle() + run.cmax + 2000;
  while (!(tb.done() && driver.all_fell()) && tb.cycle() < limit) driver.tick();
  for (int k = 0; k < 200; ++k) driver.tick();
  const uint64_t last_cycle = tb.cycle() - 1;
  if (!ctx.check(tb.done() && driver.all_fell(),
                 "run did not end with mbist_test_active low by cycle %llu",
                 static_cast<unsigned long long>(limit)))
    return;

  // no tick happens here: the run has ended and every op is recorded
  if (!march_wait_start(tb, ctx, run, 0)) return;
  if (!march_finish(tb, ctx, run, 0)) return;
  // the traffic has written the members since, so the contents are checked
  // against the copy taken when test_active fell
  MarchChecks checks;
  checks.gaps = false;
  checks.march = false;
  checks.contents = false;
  march_check(tb, ctx, run, checks);

  for (int inst : plan.members) {
    const ActiveWindow window = active_window(tb, ctx, inst, run.invoke_cycle);
    ctx.check(window.rise + 2 <= run.s, "inst %d: test_active rose in cycle %llu, s = %llu", inst,
              static_cast<unsigned long long>(window.rise),
              static_cast<unsigned long long>(run.s));
    check_collar_switch(tb, ctx, driver, *probe, inst, window, last_cycle);
    check_restored(tb, ctx, inst, run.invoke_cycle, plan.transparent ? window.fall : kNever);
    if (plan.transparent && driver.fell(inst))
      same_contents(ctx, inst, driver.after(inst), run.before.at(inst));
  }
  check_never_active(tb, ctx, plan.members, run.invoke_cycle);
}

}  // namespace

// ============================================================================
// Abort in the prediction pass
// ============================================================================
SMB_TEST(transparent_abort_prediction, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x2545F4914F6CDD1Dull + 11);
  std::vector<int> members = one_of_each(tb, 0);
  members.push_back(tb.first_of(Shape::A) + 1);
  fresh_contents(tb, members, random);

  MarchRun run;
  run.plan = transparent_plan(0, 2, members, kRowBits, 2);
  run.plan.seed = static_cast<uint32_t>(random());
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  uint64_t first_test = kNever;
  for (const auto& entry : run.lane) first_test = std::min(first_test, entry.second.test_start);
  const uint64_t target = run.s + 20 + random() % (first_test - 40);
  const uint64_t edge = abort_near(tb, ctx, target);
  if (!ctx.check(edge - run.s + 8 < first_test, "abort edge %llu is past the prediction pass",
                 static_cast<unsigned long long>(edge)))
    return;
  if (!wait_done(tb, ctx, edge + 4 * kAbortMax)) return;
  tb.tick(40);

  const AbortSeen seen = check_transparent_abort(tb, ctx, run, edge);
  ctx.check(seen.done <= edge + kAbortMax, "mbist_done rose in cycle %llu, abort edge %llu",
            static_cast<unsigned long long>(seen.done), static_cast<unsigned long long>(edge));
  check_aborted_status(tb, ctx, 1u << run.plan.group);
  check_never_active(tb, ctx, members, run.invoke_cycle);
  check_functional_after(tb, ctx);
  ctx.note("abort edge s+%llu", static_cast<unsigned long long>(edge - run.s));
}

// ============================================================================
// Abort in the test pass
// ============================================================================
// The transparent group runs two backgrounds, so lane A restores at its LOOP
// and lanes B and C, which are shorter, at their END. A standard group on
// another controller is still running and stops at once. In the second
// trial lane A is still predicting while lane C is deferred.
SMB_TEST(transparent_abort_mid_element, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 23);
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int shape_a = static_cast<int>(Shape::A);
  const int shape_b = static_cast<int>(Shape::B);
  const int shape_c = static_cast<int>(Shape::C);

  for (int trial = 0; trial < 2; ++trial) {
    const std::vector<int> members = trial == 0 ? one_of_each(tb, 0) : std::vector<int>{a, c};
    MarchRun run;
    run.plan = transparent_plan(0, 1, members, kRowBits, trial == 0 ? 2 : 1);
    run.plan.seed = static_cast<uint32_t>(random()) | 1u;
    if (trial == 1) {
      run.plan.topo[shape_a].row_bits = 4;
      run.plan.topo[shape_c].row_bits = 1;
    }
    MarchRun standard;
    standard.plan = march_group(1, 4, {a + 1, b + 1}, 0);
    for (int s = 0; s < 4; ++s) standard.plan.topo[s] = run.plan.topo[s];
    standard.plan.bg_count = 3;
    standard.plan.bg_kind[1] = kChecker;
    standard.plan.bg_kind[2] = kRowStripe;
    fresh_contents(tb, members, random);

    march_program(tb, ctx, run.plan);
    program_extra_group(tb, ctx, standard.plan);
    prepare_run(tb, standard);
    march_invoke(tb, ctx, run);
    standard.invoke_cycle = run.invoke_cycle;
    if (!march_wait_start(tb, ctx, run, 400)) return;
    if (!march_wait_start(tb, ctx, standard, 400)) return;

    // trial 0: every lane in its test pass; trial 1: A predicting, C testing
    uint64_t offset = 0;
    if (trial == 0) {
      const uint64_t lo = run.lane.at(shape_a).test_start;
      offset = quiet_offset(ctx, run, {shape_a, shape_b, shape_c}, lo,
                            std::min(run.lane.at(shape_b).cost, lo + 600), 6, random);
    } else {
      offset = quiet_offset(ctx, run, {shape_c}, run.lane.at(shape_c).test_start,
                            run.lane.at(shape_c).cost, 6, random);
      ctx.check(offset + 8 < run.lane.at(shape_a).test_start, "lane A is not predicting");
    }
    const uint64_t target = run.s + offset;
    ctx.check(standard.s + standard.cmax > target + 200, "standard group ends before the abort");
    const uint64_t edge = abort_near(tb, ctx, target);
    if (!ctx.check(edge >= target - 4 && edge <= target + 4,
                   "abort edge %llu is far from the planned cycle %llu",
                   static_cast<unsigned long long>(edge), static_cast<unsigned long long>(target)))
      return;
    if (!wait_done(tb, ctx, edge + 4000)) return;
    tb.tick(40);

    const AbortSeen seen = check_transparent_abort(tb, ctx, run, edge);
    check_standard_abort(tb, ctx, standard, seen);
    check_aborted_status(tb, ctx, (1u << run.plan.group) | (1u << standard.plan.group));
    std::vector<int> busy = members;
    busy.insert(busy.end(), standard.plan.members.begin(), standard.plan.members.end());
    check_never_active(tb, ctx, busy, run.invoke_cycle);
    if (trial == 0) {
      ctx.check(run.result.at(a).steps.back().kind == InstrKind::Loop,
                "model: lane A did not restore at its LOOP");
    }
    check_functional_after(tb, ctx);
    if (ctx.failures()) {
      ctx.note("trial %d: abort edge s+%llu", trial,
               static_cast<unsigned long long>(edge - run.s));
      return;
    }
  }
}

// Every lane waits in its test pass with every word inverted. The abort ends
// the wait without a release, and the second element restores the words.
SMB_TEST(transparent_abort_wait, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0xD1342543DE82EF95ull + 31);
  const std::vector<int> members = one_of_each(tb, 1);
  const int ctrl = 2;
  fresh_contents(tb, members, random);

  MarchRun run;
  run.plan = transparent_plan(ctrl, 6, members, kRowBits, 1);
  run.plan.prog = reg::PROG_USER;
  run.plan.ucode = inverted_middle(encode_wait());
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const uint64_t limit = tb.cycle() + run.cmax + 2000;
  while (!((tb.paused() >> ctrl) & 1u) && tb.cycle() < limit) tb.tick();
  if (!ctx.check((tb.paused() >> ctrl) & 1u, "mbist_paused[%d] never rose in the test pass", ctrl))
    return;
  const uint64_t paused = tb.cycle() - 1;
  for (int inst : members) {
    const LaneResult& lane = run.lane.at(static_cast<int>(tb.shape_of(inst)));
    ctx.check(paused > run.s + lane.test_start, "inst %d: paused in cycle %llu, test pass from %llu",
              inst, static_cast<unsigned long long>(paused),
              static_cast<unsigned long long>(run.s + lane.test_start));
  }
  tb.tick(static_cast<int>(4 + random() % 40));
  const uint64_t edge = abort_near(tb, ctx, tb.cycle());
  if (!wait_done(tb, ctx, edge + 2000)) return;
  tb.tick(40);

  // the wait lasts from the lane's arrival until the abort frees it, and
  // every lane leaves it in the same cycle
  LaneAbort lanes;
  uint64_t resumed = kNever;
  for (int inst : members) {
    const int shape = static_cast<int>(tb.shape_of(inst));
    const ModelStep* wait = test_step(run.lane.at(shape), InstrKind::Wait);
    const uint64_t next = first_test_op(tb, inst, edge);
    if (!ctx.check(wait != nullptr && next != kNever,
                   "inst %d: no test op after the abort or no WAIT in the model", inst))
      return;
    ctx.check(next >= edge && next <= edge + kReleaseMax,
              "inst %d: first op after the wait in cycle %llu, abort edge %llu", inst,
              static_cast<unsigned long long>(next), static_cast<unsigned long long>(edge));
    ctx.check(resumed == kNever || resumed == next,
              "inst %d: first op after the wait in cycle %llu, another lane in %llu", inst,
              static_cast<unsigned long long>(next), static_cast<unsigned long long>(resumed));
    resumed = std::min(resumed, next);
    lanes.seen[shape] = next;
    lanes.wait[shape] = next - (run.s + wait->start);
  }

  check_transparent_abort(tb, ctx, run, edge, lanes);
  check_aborted_status(tb, ctx, 1u << run.plan.group);
  ctx.check(!((tb.paused() >> ctrl) & 1u), "mbist_paused[%d] still high after the abort", ctrl);
  check_never_active(tb, ctx, members, run.invoke_cycle);
  check_functional_after(tb, ctx);
  ctx.note("paused in cycle %llu, abort edge %llu", static_cast<unsigned long long>(paused),
           static_cast<unsigned long long>(edge));
}

// A long pause in the test pass with every word inverted ends at the abort.
SMB_TEST(transparent_abort_pause, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0xBF58476D1CE4E5B9ull + 37);
  const std::vector<int> members = one_of_each(tb, 0);
  const int ctrl = 3;
  const uint32_t pause = 200000;
  fresh_contents(tb, members, random);

  MarchRun run;
  run.plan = transparent_plan(ctrl, 9, members, kRowBits, 1);
  run.plan.prog = reg::PROG_USER;
  run.plan.ucode = inverted_middle(encode_pause(pause));
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  // every lane well inside its pause
  uint64_t latest = 0;
  for (const auto& entry : run.lane) {
    const ModelStep* step = test_step(entry.second, InstrKind::Pause);
    if (!ctx.check(step != nullptr, "model: no PAUSE in the test pass")) return;
    latest = std::max(latest, step->start);
  }
  const uint64_t edge = abort_near(tb, ctx, run.s + latest + 100 + random() % 400);
  if (!wait_done(tb, ctx, edge + 2000)) return;
  tb.tick(40);

  // the pause ends as soon as the abort reaches the lane
  LaneAbort lanes;
  for (int inst : members) {
    const uint64_t next = first_test_op(tb, inst, edge);
    ctx.check(next >= edge && next <= edge + kReleaseMax,
              "inst %d: first op after the pause in cycle %llu, abort edge %llu", inst,
              static_cast<unsigned long long>(next), static_cast<unsigned long long>(edge));
    if (next != kNever) lanes.seen[static_cast<int>(tb.shape_of(inst))] = next;
  }

  check_transparent_abort(tb, ctx, run, edge, lanes);
  check_aborted_status(tb, ctx, 1u << run.plan.group);
  check_never_active(tb, ctx, members, run.invoke_cycle);
  check_functional_after(tb, ctx);
  ctx.note("abort edge s+%llu", static_cast<unsigned long long>(edge - run.s));
}

// mbist_hold rises mid element in the test pass, the abort comes while the
// controller is frozen, and the hold drops later. The deferred lanes then
// finish their element and stop at END.
SMB_TEST(transparent_abort_held, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x94D049BB133111EBull + 41);
  const std::vector<int> members = one_of_each(tb, 1);
  const int ctrl = 1;
  fresh_contents(tb, members, random);

  MarchRun run;
  run.plan = transparent_plan(ctrl, 3, members, kRowBits, 1);
  run.plan.bg_kind[0] = kLfsr;
  run.plan.seed = static_cast<uint32_t>(random());
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const int shape_a = static_cast<int>(Shape::A);
  const int shape_b = static_cast<int>(Shape::B);
  const int shape_c = static_cast<int>(Shape::C);
  const uint64_t lo = run.lane.at(shape_a).test_start;
  const uint64_t offset = quiet_offset(ctx, run, {shape_a, shape_b, shape_c}, lo,
                                       run.lane.at(shape_b).cost, 8, random);

  // hold high in cycles [from, until), frozen at the pins from from + 2 to until + 1
  const uint64_t from = run.s + offset - 2;
  tick_to(tb, from);
  tb.set_hold(ctrl, true);
  const uint64_t edge = abort_near(tb, ctx, from + 10 + random() % 20);
  tb.tick(static_cast<int>(10 + random() % 40));
  const uint64_t until = tb.cycle();
  tb.set_hold(ctrl, false);
  for (uint64_t cycle = from + 2; cycle < until + 2; ++cycle) run.frozen.push_back(cycle - run.s);
  if (!wait_done(tb, ctx, until + 2000)) return;
  tb.tick(40);

  for (int inst : members)
    ctx.check(count_test_ops(tb, inst, from + 2, until + 1) == 0,
              "inst %d: test op while held (hold %llu to %llu)", inst,
              static_cast<unsigned long long>(from), static_cast<unsigned long long>(until - 1));
  const AbortSeen seen = check_transparent_abort(tb, ctx, run, edge);
  ctx.check(seen.restore > until, "restore point %llu before the hold dropped in cycle %llu",
            static_cast<unsigned long long>(seen.restore), static_cast<unsigned long long>(until));
  check_aborted_status(tb, ctx, 1u << run.plan.group);
  check_never_active(tb, ctx, members, run.invoke_cycle);
  check_functional_after(tb, ctx);
  ctx.note("hold %llu to %llu, abort edge %llu, s %llu", static_cast<unsigned long long>(from),
           static_cast<unsigned long long>(until), static_cast<unsigned long long>(edge),
           static_cast<unsigned long long>(run.s));
}

// ============================================================================
// Reset in the test pass
// ============================================================================
// rst_n low in cycle m: the domain resets at edge m+3, so mbist_test_active
// is low from cycle m+3 on and mbist_restored never pulses.
SMB_TEST(transparent_reset_test_pass, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x2127599BF4325C37ull + 43);
  const std::vector<int> members = one_of_each(tb, 0);
  fresh_contents(tb, members, random);

  MarchRun run;
  run.plan = transparent_plan(2, 7, members, 3, 1);
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  uint64_t lo = 0;
  uint64_t hi = kNever;
  for (const auto& entry : run.lane) {
    lo = std::max(lo, entry.second.test_start);
    hi = std::min(hi, entry.second.cost);
  }
  tick_to(tb, run.s + lo + 20 + random() % (hi - lo - 60));
  for (int inst : members)
    ctx.check(tb.test_active(inst), "inst %d: mbist_test_active low in the test pass", inst);

  const uint64_t m = tb.cycle();
  tb.set_rst_n(false);
  tb.tick(6);
  const uint64_t f = tb.cycle();
  tb.set_rst_n(true);
  tick_to(tb, f + 3);
  ctx.check(tb.reset_exit_cycle() == f + 3, "domain left reset at %llu, expected %llu",
            static_cast<unsigned long long>(tb.reset_exit_cycle()),
            static_cast<unsigned long long>(f + 3));

  // the first cycle out of reset: repair_ready is low, so the request is dropped
  const uint64_t early = tb.cycle();
  Tb::FuncReq write;
  write.wr = true;
  write.waddr = 0x5;
  write.wmask = Bits::ones(shape_data_width(Shape::A));
  write.wdata = Bits(0x00C0FFEE12345678ull);
  Tb::FuncReq read;
  read.rd = true;
  read.raddr = 0x3;
  tb.func_request(members[0], write);
  tb.func_request(members[2], read);
  tb.tick();
  for (int k = 0; k < 1000 && !tb.repair_ready(); ++k) tb.tick();
  if (!ctx.check(tb.repair_ready(), "repair_ready did not rise after the reset")) return;

  // the first ready cycle serves a request in the next cycle
  const uint64_t ready = tb.cycle();
  tb.func_request(members[0], write);
  tb.func_request(members[2], read);
  tb.tick(2);
  for (int inst : members) {
    for (const PinOp& op : tb.pin_ops(inst))
      if (op.cycle >= m + 3 && op.cycle <= ready) {
        ctx.fail("inst %d: op at the pins in cycle m+%llu, before repair_ready", inst,
                 static_cast<unsigned long long>(op.cycle - m));
        break;
      }
  }
  ctx.check(ops_in(tb, members[0], ready + 1).func == 1,
            "inst %d: functional write of cycle %llu not at the pins in the next cycle",
            members[0], static_cast<unsigned long long>(ready));
  ctx.check(ops_in(tb, members[2], ready + 1).func == 1,
            "inst %d: functional read of cycle %llu not at the pins in the next cycle",
            members[2], static_cast<unsigned long long>(ready));
  ctx.check(early + 1 < ready, "repair_ready already high in the first cycle out of reset");

  const uint64_t mismatches = tb.func_mismatches();
  tb.func_traffic(tb.num_inst() >= 64 ? ~0ull : (1ull << tb.num_inst()) - 1, 0.5);
  tb.tick(1000);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the reset",
            static_cast<unsigned long long>(tb.func_mismatches() - mismatches));

  for (int inst : members) {
    const auto& edges = tb.test_active_edges(inst);
    uint64_t fall = kNever;
    int later_rises = 0;
    for (const auto& edge : edges) {
      if (edge.first < m) continue;
      if (!edge.second && fall == kNever) fall = edge.first;
      if (edge.second) ++later_rises;
    }
    ctx.check(fall != kNever && fall > m && fall <= m + 3,
              "inst %d: mbist_test_active fell in cycle %llu, rst_n low from cycle %llu", inst,
              static_cast<unsigned long long>(fall), static_cast<unsigned long long>(m));
    ctx.check(later_rises == 0, "inst %d: mbist_test_active rose again after the reset", inst);
    check_restored(tb, ctx, inst, run.invoke_cycle, kNever);
    ctx.check(first_test_op(tb, inst, m + 3) == kNever, "inst %d: test op after the reset", inst);
  }
  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  ctx.check(status == reg::ST_REPAIR_READY, "STATUS 0x%08x after the reset", status);

  // a fresh transparent run after the reset completes and restores
  fresh_contents(tb, members, random);
  MarchRun again;
  again.plan = transparent_plan(0, 1, members, kRowBits, 1);
  if (!march_run(tb, ctx, again)) return;
  MarchChecks checks;
  checks.gaps = false;
  checks.march = false;
  march_check(tb, ctx, again, checks);
  march_check_contents(tb, ctx, again);
  for (int inst : members) {
    const ActiveWindow window = active_window(tb, ctx, inst, again.invoke_cycle);
    check_restored(tb, ctx, inst, again.invoke_cycle, window.fall);
  }
}

// ============================================================================
// Test active against the collar
// ============================================================================
SMB_TEST(transparent_test_active_collar, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x5851F42D4C957F2Dull + 47);
  const std::vector<int> members = one_of_each(tb, 1);
  fresh_contents(tb, members, random);
  MarchGroup plan = transparent_plan(3, 12, members, kRowBits, 1);
  run_collar_window(tb, ctx, plan, random());
}

SMB_TEST(standard_test_active_collar, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x5851F42D4C957F2Dull + 53);
  const std::vector<int> members = one_of_each(tb, 1);
  MarchGroup plan = march_group(3, 12, members, kRowBits);
  run_collar_window(tb, ctx, plan, random());
}

// ============================================================================
// Restored after a complete run and after a rule error
// ============================================================================
SMB_TEST(transparent_restored_pulse, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x7FB5D329728EA185ull + 59);
  std::vector<int> members;
  for (Shape shape : {Shape::A, Shape::B, Shape::C})
    for (int inst : march_members_of(tb, shape)) members.push_back(inst);
  fresh_contents(tb, members, random);

  // complete run, two backgrounds
  MarchRun run;
  run.plan = transparent_plan(1, 5, members, kRowBits, 2);
  run.plan.bg_kind[1] = kLfsr;
  run.plan.seed = static_cast<uint32_t>(random());
  if (!march_run(tb, ctx, run)) return;
  MarchChecks checks;
  checks.gaps = false;
  checks.march = false;
  march_check(tb, ctx, run, checks);
  march_check_contents(tb, ctx, run);
  for (int inst : members) {
    const ActiveWindow window = active_window(tb, ctx, inst, run.invoke_cycle);
    check_restored(tb, ctx, inst, run.invoke_cycle, window.fall);
  }
  check_never_active(tb, ctx, members, run.invoke_cycle);
  if (ctx.failures()) return;

  // R1 broken by instruction 0 (nothing issued) and R3 broken at END
  const std::vector<std::vector<uint32_t>> programs = {
      {encode_element(AddrOrder::ColumnFast, false, parse_ops("w1,r1")),
       encode_element(AddrOrder::ColumnFast, false, parse_ops("r1,w0")), encode_end()},
      {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1,r1")), encode_end()},
  };
  for (size_t k = 0; k < programs.size(); ++k) {
    fresh_contents(tb, members, random);
    MarchRun bad;
    bad.plan = transparent_plan(2, 8, members, kRowBits, 1);
    bad.plan.prog = reg::PROG_USER;
    bad.plan.ucode = programs[k];
    march_program(tb, ctx, bad.plan);
    prepare_run(tb, bad);
    tb.clear_monitors();
    bad.invoke_cycle = tb.cycle();
    bool err = false;
    const uint64_t invoke = cmd_write(tb, reg::CMD_INVOKE, &err);
    ctx.check(!err, "INVOKE refused");
    if (!wait_done(tb, ctx, invoke + 4000)) return;
    tb.tick(40);

    // the first lane to break a rule stops the group
    uint64_t first_error = kNever;
    for (const auto& entry : bad.lane) {
      ctx.check(entry.second.rule_error, "model: program %zu breaks no rule on shape %d", k,
                entry.first);
      first_error = std::min(first_error, entry.second.error_offset);
    }
    bool issued = false;
    for (int inst : members) issued |= first_test_op(tb, inst) != kNever;
    if (first_error == 0) {
      ctx.check(!issued, "program %zu: test ops at the pins before a rule check at word 0", k);
      ctx.check(tb.done_rise_cycle() <= invoke + tb.num_inst() + kSchedStartMax + kAbortMax,
                "program %zu: mbist_done rose %llu cycles after the invoke edge", k,
                static_cast<unsigned long long>(tb.done_rise_cycle() - invoke));
    } else if (march_wait_start(tb, ctx, bad, 0)) {
      const uint64_t stop = bad.s + first_error;
      for (int inst : members) {
        LaneCfg cfg = march_lane_cfg(bad.plan, tb.shape_of(inst));
        cfg.base_cycle = bad.s;
        MacroModel mem = bad.before.at(inst);
        const LaneResult result = run_lane(cfg, &mem);
        bad.result[inst] = result;
        if (result.error_offset == first_error)
          march_check_pins(tb, ctx, bad, inst);
        else
          check_pin_prefix(tb, ctx, bad, inst, result, stop);
        check_no_writes(tb, ctx, inst);
      }
      ctx.check(tb.done_rise_cycle() > stop && tb.done_rise_cycle() <= stop + kAbortMax,
                "program %zu: mbist_done rose in cycle %llu, rule broken in cycle %llu", k,
                static_cast<unsigned long long>(tb.done_rise_cycle()),
                static_cast<unsigned long long>(stop));
    }

    const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
    ctx.check((status & reg::ST_DONE) && (status & reg::ST_ERROR) &&
                  !(status & (reg::ST_BUSY | reg::ST_FAIL | reg::ST_ABORTED)) && !tb.fail(),
              "program %zu: STATUS 0x%08x, expected DONE and ERROR", k, status);
    const uint32_t bit = 1u << bad.plan.group;
    const uint32_t group_error = apb_read_ok(tb, ctx, reg::GROUP_ERROR, "GROUP_ERROR");
    const uint32_t group_done = apb_read_ok(tb, ctx, reg::GROUP_DONE, "GROUP_DONE");
    const uint32_t group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED, "GROUP_ABORTED");
    const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
    ctx.check(group_error == bit && (group_done & bit) && group_aborted == 0 && group_fail == 0,
              "program %zu: GROUP_ERROR 0x%04x, GROUP_DONE 0x%04x, GROUP_ABORTED 0x%04x, "
              "GROUP_FAIL 0x%04x, group bit 0x%04x",
              k, group_error, group_done, group_aborted, group_fail, bit);
    check_no_dyn_fail(tb, ctx, members);
    march_check_contents(tb, ctx, bad);
    for (int inst : members) {
      const ActiveWindow window = active_window(tb, ctx, inst, bad.invoke_cycle);
      check_restored(tb, ctx, inst, bad.invoke_cycle, window.fall);
    }
    check_never_active(tb, ctx, members, bad.invoke_cycle);
    if (ctx.failures()) {
      ctx.note("rule error program %zu", k);
      return;
    }
  }
}
