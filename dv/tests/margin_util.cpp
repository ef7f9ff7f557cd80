// ============================================================================
// margin_util.cpp : margin sweep runs checked against the March model
// ============================================================================
#include "margin_util.h"

#include <algorithm>

#include "../../sw/smb_regs.h"
#include "log_util.h"
#include "repair_util.h"

namespace {

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};

std::vector<ModelOp> visible_ops(Shape shape, const LaneResult& result) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : result.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

bool has_shape(const Tb& tb, const MarchGroup& plan, Shape shape) {
  for (int inst : plan.members)
    if (tb.shape_of(inst) == shape) return true;
  return false;
}

std::string op_text(bool we, bool spare, uint32_t addr) {
  return std::string(we ? "w" : "r") + (spare ? " spare" : "") + " @" + std::to_string(addr);
}

// the pins show the model's ops in order, none lost or repeated
bool check_sequence(TestCtx& ctx, int inst, Shape shape, const std::vector<ModelOp>& model,
                    const std::vector<PinOp>& pins, bool partial) {
  const Bits mask = Bits::ones(shape_macro_width(shape));
  const bool data_seen = shape == Shape::A || shape == Shape::B;
  const size_t count = std::min(model.size(), pins.size());
  for (size_t k = 0; k < count; ++k) {
    const ModelOp& want = model[k];
    const PinOp& seen = pins[k];
    bool same = seen.we == want.we && seen.spare == want.spare && seen.addr == want.addr;
    if (same && (want.we || data_seen) && shape != Shape::D && (seen.wdata & mask) != want.data)
      same = false;
    if (!same) {
      ctx.fail("inst %d op %zu (step %d pass %d bg %d instr %d op %d): model has %s, pins show %s "
               "in cycle %llu", inst, k, want.step, want.pass, want.bg, want.instr, want.op,
               op_text(want.we, want.spare, want.addr).c_str(),
               op_text(seen.we, seen.spare, seen.addr).c_str(), as_ull(seen.cycle));
      return false;
    }
  }
  if (partial && pins.size() <= model.size()) return true;
  return ctx.check(model.size() == pins.size(), "inst %d: %zu test ops at the pins, model has %zu",
                   inst, pins.size(), model.size());
}

// settings a member's pins take in turn from the invoke on, with the cycle of
// each change, equal neighbours merged
std::vector<MarginChange> merged(const std::vector<MarginChange>& changes, int start) {
  std::vector<MarginChange> out;
  int value = start;
  for (const MarginChange& change : changes) {
    if (change.value == value) continue;
    out.push_back(change);
    value = change.value;
  }
  return out;
}

std::string changes_text(const std::vector<MarginChange>& changes) {
  std::string text;
  for (const MarginChange& change : changes) {
    char item[40];
    std::snprintf(item, sizeof item, "%s%llu:%x", text.empty() ? "" : " ",
                  as_ull(change.cycle), static_cast<unsigned>(change.value));
    text += item;
  }
  return text.empty() ? "none" : text;
}

}  // namespace

// ============================================================================
// Run description
// ============================================================================
uint32_t margin_group_cfg(const MarginRun& run) {
  return march_group_cfg(run.plan) | margin_reg::gcfg_mask(run.sweep.mask);
}

LaneCfg margin_lane_cfg(const MarginRun& run, Shape shape) {
  LaneCfg cfg = march_lane_cfg(run.plan, shape);
  cfg.margin = run.sweep.mask;
  cfg.margin_table = run.sweep.table[static_cast<int>(shape)];
  cfg.margin_gap = run.sweep.gap;
  cfg.sig_check = shape == Shape::D;
  return cfg;
}

void margin_program(Tb& tb, TestCtx& ctx, const MarginRun& run) {
  march_program(tb, ctx, run.plan);
  for (Shape shape : kShapes)
    apb_write_ok(tb, ctx, margin_reg::table(static_cast<int>(shape)),
                 run.sweep.table[static_cast<int>(shape)], "MARGIN");
  apb_write_ok(tb, ctx, margin_reg::GAP, static_cast<uint32_t>(run.sweep.gap), "MARGIN_GAP");
  apb_write_ok(tb, ctx, reg::group_cfg(run.plan.group), margin_group_cfg(run), "GROUP_CFG");
}

void margin_invoke(Tb& tb, TestCtx& ctx, MarginRun& run) {
  run.partial = false;
  run.abort_edge = UINT64_MAX;
  run.op_cycles.clear();
  run.expect.clear();
  run.records.clear();
  march_invoke(tb, ctx, run);

  // the lanes start well after the invoke's write, so the sweep lanes are
  // ready before the first op
  run.cmax = 0;
  for (Shape shape : kShapes) {
    if (!has_shape(tb, run.plan, shape)) continue;
    const LaneResult lane = run_lane(margin_lane_cfg(run, shape), nullptr);
    run.lane[static_cast<int>(shape)] = lane;
    run.cmax = std::max(run.cmax, lane.cost);
  }
}

uint64_t margin_watchdog(const MarginRun& run) {
  return run.cmax + run.frozen.size() + 4000;
}

bool margin_finish(Tb& tb, TestCtx& ctx, MarginRun& run, uint64_t max_cycles) {
  if (!run.started && !march_wait_start(tb, ctx, run, 400)) return false;
  if (!ctx.check(tb.run_until_done(max_cycles), "mbist_done did not rise within %llu cycles",
                 as_ull(max_cycles)))
    return false;
  tb.tick(4);
  margin_evaluate(tb, ctx, run);
  return true;
}

bool margin_run(Tb& tb, TestCtx& ctx, MarginRun& run) {
  margin_program(tb, ctx, run);
  margin_invoke(tb, ctx, run);
  return margin_finish(tb, ctx, run, margin_watchdog(run));
}

void margin_evaluate(Tb& tb, TestCtx& ctx, MarginRun& run) {
  run.result.clear();
  run.after.clear();
  run.signature.clear();
  run.op_cycles.clear();
  run.expect.clear();
  run.records.clear();
  uint64_t group_end = 0;

  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    LaneCfg cfg = margin_lane_cfg(run, shape);
    cfg.base_cycle = run.s;
    if (!run.ecc_before.count(inst)) run.ecc_before[inst] = tb.ecc_table(inst);
    cfg.ecc_table = run.ecc_before.at(inst);
    if (shape == Shape::D) cfg.exp_sig = run.exp_sig.at(inst);
    const std::vector<PinOp> pins = march_test_ops(tb, inst);

    // an aborted member stops before the first op that the pins never showed
    if (run.partial) {
      const std::vector<ModelOp> whole = visible_ops(shape, run_lane(cfg, nullptr, run.frozen));
      if (pins.size() < whole.size()) cfg.abort_offset = whole[pins.size()].offset;
    }
    MacroModel mem = run.before.at(inst);
    const LaneResult result = run_lane(cfg, &mem, run.frozen);
    if (result.ecc.active) tb.ecc_table(inst) = result.ecc.table;
    run.result[inst] = result;
    run.after.emplace(inst, std::move(mem));

    const std::vector<ModelOp> model = visible_ops(shape, result);
    check_sequence(ctx, inst, shape, model, pins, run.partial);
    std::vector<uint64_t> cycles;
    for (const PinOp& op : pins) cycles.push_back(op.cycle);
    run.op_cycles[inst] = cycles;

    // the END keeps its model distance to the last op at the pins
    MarginExpect& expect = run.expect[inst];
    if (!model.empty() && !pins.empty() && pins.size() == model.size())
      expect.end = pins.back().cycle + (result.end_offset - model.back().offset);
    else
      expect.end = run.s + result.end_offset;
    group_end = std::max(group_end, expect.end);

    // the comparator skips spare I/O bits whose spare column is in use
    LaneResult placed = result;
    if (shape == Shape::A || shape == Shape::B)
      placed.fails = compared_fails(result, pin_fields(tb, inst), shape_data_width(shape));
    std::string why;
    if (!place_fails(inst, run.plan.ctrl, shape, placed, cycles, run.records, &why))
      ctx.fail("%s", why.c_str());
    for (const ModelFail& fail : placed.fails) {
      expect.margin_fail |= 1u << fail.step;
      if (fail.spare_fail)
        expect.spare_fail = true;
      else
        expect.inst_fail = true;
    }

    if (shape == Shape::D) {
      // an aborted group without a sweep leaves SIG as it was
      for (const MarginSpan& span : result.spans)
        if (run.sweep.mask ? span.ended : !run.partial) {
          expect.has_sig = true;
          expect.sig = span.signature;
        }
      if (expect.has_sig) run.signature[inst] = expect.sig;
    }
  }
  run.end_cycle = group_end;

  // without a sweep the ROM compares once, when every lane has ended
  if (run.sweep.mask || run.partial) return;
  for (int inst : run.plan.members) {
    if (tb.shape_of(inst) != Shape::D) continue;
    MarginExpect& expect = run.expect.at(inst);
    const uint64_t exp_sig = run.exp_sig.at(inst);
    if (expect.sig == exp_sig) continue;
    run.records.push_back(signature_record(inst, run.plan.ctrl, expect.sig, exp_sig, group_end));
    expect.inst_fail = true;
    expect.margin_fail |= 1u;
  }
}

// ============================================================================
// Checks
// ============================================================================
std::vector<unsigned> margin_read_fail(Tb& tb, TestCtx& ctx) {
  std::vector<unsigned> nibbles(static_cast<size_t>(tb.num_inst()), 0);
  for (int word = 0; word < 8; ++word) {
    const uint32_t value = apb_read_ok(tb, ctx, margin_reg::fail(word), "MARGIN_FAIL");
    for (int j = 0; j < 8; ++j) {
      const int inst = 8 * word + j;
      const unsigned nibble = (value >> (4 * j)) & 0xFu;
      if (inst < tb.num_inst())
        nibbles[static_cast<size_t>(inst)] = nibble;
      else
        ctx.check(nibble == 0, "MARGIN_FAIL[%d] 0x%08x has bits of instance %d, which is not built",
                  word, value, inst);
    }
  }
  return nibbles;
}

void margin_check_fails(Tb& tb, TestCtx& ctx, const MarginRun& run) {
  uint64_t inst_fail = 0;
  uint64_t spare_fail = 0;
  for (const auto& entry : run.expect) {
    if (entry.second.inst_fail) inst_fail |= 1ull << entry.first;
    if (entry.second.spare_fail) spare_fail |= 1ull << entry.first;
  }

  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    std::vector<uint64_t> expected;
    for (const LogRecord& record : run.records)
      if (record.inst == inst) expected.push_back(record.cycle);
    std::sort(expected.begin(), expected.end());
    ctx.check(tb.dyn_fail_cycles(inst) == expected, "inst %d dyn_fail cycles %s, model %s (s %llu)",
              inst, march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(),
              march_cycles_text(expected).c_str(), as_ull(run.s));
  }

  const std::vector<unsigned> seen = margin_read_fail(tb, ctx);
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const auto found = run.expect.find(inst);
    const unsigned want = found == run.expect.end() ? 0u : found->second.margin_fail;
    ctx.check(seen[static_cast<size_t>(inst)] == want, "inst %d: MARGIN_FAIL steps %s, model %s",
              inst, margin_mask_text(seen[static_cast<size_t>(inst)]).c_str(),
              margin_mask_text(want).c_str());
  }

  for (const auto& entry : run.expect) {
    if (!entry.second.has_sig) continue;
    const uint64_t sig = march_read_sig(tb, ctx, entry.first);
    ctx.check(sig == entry.second.sig, "inst %d: SIG 0x%016llx, model 0x%016llx", entry.first,
              as_ull(sig), as_ull(entry.second.sig));
  }

  const uint64_t seen_inst = apb_read_ok(tb, ctx, reg::INST_FAIL_LO) |
                             (uint64_t(apb_read_ok(tb, ctx, reg::INST_FAIL_HI)) << 32);
  const uint64_t seen_spare = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO) |
                              (uint64_t(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI)) << 32);
  ctx.check(seen_inst == inst_fail, "INST_FAIL 0x%llx, model 0x%llx", as_ull(seen_inst),
            as_ull(inst_fail));
  ctx.check(seen_spare == spare_fail, "SPARE_FAIL 0x%llx, model 0x%llx", as_ull(seen_spare),
            as_ull(spare_fail));

  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
  ctx.check(((status & reg::ST_FAIL) != 0) == (inst_fail != 0), "STATUS 0x%08x, FAIL expected %d",
            status, inst_fail != 0);
  ctx.check(((status & reg::ST_SPARE_FAIL) != 0) == (spare_fail != 0),
            "STATUS 0x%08x, SPARE_FAIL expected %d", status, spare_fail != 0);
  ctx.check((status & (reg::ST_DONE | reg::ST_BUSY)) == reg::ST_DONE, "STATUS 0x%08x after the run",
            status);
  ctx.check(tb.fail() == (inst_fail != 0), "mbist_fail %d, model %d", tb.fail(), inst_fail != 0);
  if (run.partial) return;

  const uint32_t group_bit = 1u << run.plan.group;
  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL);
  const uint32_t group_done = apb_read_ok(tb, ctx, reg::GROUP_DONE);
  ctx.check(group_fail == (inst_fail ? group_bit : 0u), "GROUP_FAIL 0x%04x, model 0x%04x",
            group_fail, inst_fail ? group_bit : 0u);
  ctx.check(group_done == group_bit, "GROUP_DONE 0x%04x, model 0x%04x", group_done, group_bit);
}

void margin_check_log(Tb& tb, TestCtx& ctx, const MarginRun& run) {
  const uint32_t mode = apb_read_ok(tb, ctx, SMB_LOG_MODE, "LOG_MODE") & 3u;
  if (!ctx.check(mode == static_cast<uint32_t>(LogMode::Count), "log check in LOG_MODE %u", mode))
    return;
  log_check_count_mode(tb, ctx, run.records, "count-mode log");
}

uint64_t margin_end_cycle(const MarginRun& run, int inst) { return run.expect.at(inst).end; }

void margin_check_quiet(Tb& tb, TestCtx& ctx, int inst, int gap, uint64_t from) {
  const std::vector<PinOp>& ops = tb.pin_ops(inst);
  for (const MarginChange& change : tb.margin_changes(inst)) {
    if (change.cycle < from) continue;
    for (const PinOp& op : ops)
      if (op.cycle >= change.cycle && op.cycle < change.cycle + static_cast<uint64_t>(gap)) {
        ctx.fail("inst %d: %s %s in cycle %llu, %llu cycles after the margin change to %x (G %d)",
                 inst, op.func ? "functional" : "test", op_text(op.we, op.spare, op.addr).c_str(),
                 as_ull(op.cycle), as_ull(op.cycle - change.cycle),
                 static_cast<unsigned>(change.value), gap);
        return;
      }
  }
}

void margin_check_pins(Tb& tb, TestCtx& ctx, const MarginRun& run, bool exact) {
  const uint64_t gap = static_cast<uint64_t>(run.sweep.gap);
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const LaneResult& result = run.result.at(inst);
    const uint32_t table = run.sweep.table[static_cast<int>(shape)];
    const int functional = tb.func_margin(inst);
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    const std::vector<ModelOp> model = visible_ops(shape, result);
    const std::vector<MarginChange> seen = merged(tb.margin_changes(inst), functional);

    // every test op at the setting of its own step
    const size_t count = std::min(pins.size(), model.size());
    for (size_t k = 0; k < count; ++k) {
      const int want = run.sweep.mask ? margin_setting(table, model[k].step) : functional;
      if (!ctx.check(pins[k].margin == want,
                     "inst %d: test op %zu (step %d) in cycle %llu at margin %x, expected %x", inst,
                     k, model[k].step, as_ull(pins[k].cycle), static_cast<unsigned>(pins[k].margin),
                     static_cast<unsigned>(want)))
        break;
    }
    margin_check_quiet(tb, ctx, inst, run.sweep.gap, run.invoke_cycle);

    if (!run.sweep.mask) {
      ctx.check(seen.empty(), "inst %d: margin pins changed without a sweep: %s", inst,
                changes_text(seen).c_str());
      continue;
    }

    // Entry, one change per step END that reached the pins and the exit, at
    // the model's cycles. An aborted member leaves its exit to the caller.
    std::vector<MarginChange> want;
    std::vector<MarginChange> maybe;
    const std::vector<MarginSpan>& spans = result.spans;
    const std::vector<int> steps = margin_steps(run.sweep.mask);
    if (!spans.empty()) want.push_back({run.s - gap, spans.front().setting});
    for (size_t j = 0; j < spans.size(); ++j) {
      if (!spans[j].ended) break;
      const bool last = j + 1 == steps.size();
      if (last && run.partial) break;
      const uint64_t cycle = run.s + spans[j].end;
      const MarginChange change = {cycle, last ? functional : margin_setting(table, steps[j + 1])};
      if (run.partial && cycle > run.abort_edge) {
        if (cycle < run.abort_edge + 3) maybe.push_back(change);
        break;
      }
      want.push_back(change);
    }
    want = merged(want, functional);
    std::vector<MarginChange> own = seen;
    if (run.partial && !own.empty() && own.back().value == functional) own.pop_back();
    if (!maybe.empty() && own.size() > want.size()) {
      want.push_back(maybe.front());
      want = merged(want, functional);
    }

    if (exact) {
      ctx.check(own.size() == want.size() &&
                    std::equal(own.begin(), own.end(), want.begin(),
                               [](const MarginChange& a, const MarginChange& b) {
                                 return a.cycle == b.cycle && a.value == b.value;
                               }),
                "inst %d: margin changes %s, model %s", inst, changes_text(seen).c_str(),
                changes_text(want).c_str());
    } else {
      // a freeze the test cannot place moves the changes, so only their values are fixed
      bool same = own.size() == want.size();
      for (size_t k = 0; same && k < want.size(); ++k) same = own[k].value == want[k].value;
      ctx.check(same, "inst %d: margin values %s, model %s", inst, changes_text(seen).c_str(),
                changes_text(want).c_str());
    }

    // mbist_test_active falls once a functional op can reach the pins, and
    // by the cycle mbist_done rises
    if (run.partial || seen.empty()) continue;
    const uint64_t exit = seen.back().cycle;
    uint64_t fall = 0;
    for (const auto& edge : tb.test_active_edges(inst))
      if (!edge.second) fall = edge.first;
    ctx.check(fall + 1 >= exit + gap && fall <= tb.done_rise_cycle(),
              "inst %d: mbist_test_active fell in cycle %llu, exit change in %llu with G %llu, "
              "mbist_done in %llu", inst, as_ull(fall), as_ull(exit), as_ull(gap),
              as_ull(tb.done_rise_cycle()));
  }
}

void margin_check(Tb& tb, TestCtx& ctx, const MarginRun& run, const MarginChecks& checks) {
  for (int inst : run.plan.members)
    if (checks.pins) march_check_pins(tb, ctx, run, inst);
  if (checks.fails) margin_check_fails(tb, ctx, run);
  if (checks.done) march_check_done(tb, ctx, run);
  if (checks.margin) margin_check_pins(tb, ctx, run, checks.exact);
  if (checks.log) margin_check_log(tb, ctx, run);
}

// ============================================================================
// Faults
// ============================================================================
int margin_single_step(const MarginRun& run, Shape shape, const MacroModel& mem, Fault fault,
                       int* step) {
  LaneCfg cfg = margin_lane_cfg(run, shape);
  if (shape == Shape::D) cfg.exp_sig = march_golden_signature(march_lane_cfg(run.plan, shape), mem.init_seed());
  for (int threshold = 0; threshold <= 3; ++threshold) {
    fault.threshold = threshold;
    MacroModel copy = mem;
    copy.add_fault(fault);
    const unsigned steps = run_lane(cfg, &copy).margin_fail();
    if (steps == 0 || (steps & (steps - 1)) != 0) continue;
    if (step) {
      *step = 0;
      while (!((steps >> *step) & 1u)) ++*step;
    }
    return threshold;
  }
  return -1;
}

std::string margin_mask_text(unsigned mask) {
  std::string text;
  for (int k = 0; k < kMarginSteps; ++k)
    if ((mask >> k) & 1u) text += (text.empty() ? "" : ",") + std::to_string(k);
  return text.empty() ? "none" : text;
}
