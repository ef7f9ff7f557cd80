// ============================================================================
// transparent_util.cpp : transparent group runs and their checks
// ============================================================================
#include "transparent_util.h"

#include <algorithm>
#include <map>
#include <set>

#include "../../sw/smb_regs.h"
#include "log_util.h"

namespace {

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

std::vector<ModelOp> visible(Shape shape, const LaneResult& lane) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : lane.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

bool same_topo(const Topo& a, const Topo& b) {
  return a.row_bits == b.row_bits && a.col_bits == b.col_bits && a.twist == b.twist &&
         a.mirror == b.mirror && a.scr_row == b.scr_row && a.scr_col == b.scr_col;
}

uint32_t bg_list_value(const MarchGroup& plan) {
  uint32_t value = 0;
  for (int k = 0; k < kMaxBg; ++k) value |= static_cast<uint32_t>(plan.bg_kind[k] & 7) << (4 * k);
  return value;
}

std::string edges_text(const std::vector<std::pair<uint64_t, bool>>& edges) {
  std::string text;
  for (const auto& edge : edges)
    text += (text.empty() ? "" : ",") + std::string(edge.second ? "+" : "-") +
            std::to_string(edge.first);
  return text.empty() ? "none" : text;
}

// ----------------------------------------------------------------------------
// Microcode as section 8.1 gives it
// ----------------------------------------------------------------------------
enum RefKind { kRefElement = 0, kRefLoop = 1, kRefPause = 2, kRefWait = 3, kRefEnd = 4 };

struct RefInstr {
  int      kind   = kRefEnd;
  bool     mark   = false;
  int      order  = 0;
  bool     down   = false;
  int      nops   = 1;
  bool     write[8]  = {};
  bool     invert[8] = {};
  uint32_t cycles = 1;
};

RefInstr ref_decode(uint32_t word) {
  RefInstr instr;
  const int kind = static_cast<int>(word >> 29);
  instr.kind = kind > kRefEnd ? kRefEnd : kind;
  instr.mark = ((word >> 28) & 1u) != 0;
  instr.order = static_cast<int>((word >> 26) & 3u);
  if (instr.order == 3) instr.order = 0;
  instr.down = ((word >> 25) & 1u) != 0;
  instr.nops = static_cast<int>((word >> 22) & 7u) + 1;
  for (int k = 0; k < 8; ++k) {
    instr.write[k] = ((word >> (2 * k)) & 1u) != 0;
    instr.invert[k] = ((word >> (2 * k + 1)) & 1u) != 0;
  }
  instr.cycles = word & 0xFFFFFFu;
  if (instr.cycles == 0) instr.cycles = 1;
  return instr;
}

// section 9.2 over the main array
uint32_t ref_address(int order, uint32_t step, int row_bits, int col_bits) {
  const uint32_t words = 1u << (row_bits + col_bits);
  switch (order) {
    case 1:
      return ((step & ((1u << row_bits) - 1)) << col_bits) | (step >> row_bits);
    case 2: {
      const uint32_t half = step >> 1;
      return (step & 1u) ? words - 1 - half : half;
    }
    default:
      return step;
  }
}

// ----------------------------------------------------------------------------
// Model results of one group from its pins
// ----------------------------------------------------------------------------
void reset_run(MarchRun& run) {
  run.before.clear();
  run.result.clear();
  run.after.clear();
  run.lane.clear();
  run.exp_sig.clear();
  run.signature.clear();
  run.end_cycle = 0;
  run.started = false;
  run.cmax = 0;
  run.s = 0;
}

void prepare_run(Tb& tb, TestCtx& ctx, MarchRun& run) {
  reset_run(run);
  for (int inst : run.plan.members) run.before.emplace(inst, tb.mem(inst));
  for (Shape shape : kShapes) {
    bool present = false;
    for (int inst : run.plan.members) present |= tb.shape_of(inst) == shape;
    if (!present) continue;
    const LaneCfg cfg = march_lane_cfg(run.plan, shape);
    run.lane[static_cast<int>(shape)] = run_lane(cfg, nullptr);
    run.cmax = std::max(run.cmax, run.lane[static_cast<int>(shape)].cost);
    if (run.plan.prog == reg::PROG_USER)
      ctx.check(fetch_exact(cfg), "group %d: user program is not fetch-exact on shape %s",
                run.plan.group, shape_name(shape));
  }
  for (int inst : run.plan.members)
    if (tb.shape_of(inst) == Shape::D)
      run.exp_sig[inst] = march_golden_signature(march_lane_cfg(run.plan, Shape::D),
                                                 run.before.at(inst).init_seed());
}

void model_from_pins(Tb& tb, MarchRun& run) {
  uint64_t best = ~0ull;
  for (int inst : run.plan.members) {
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    const std::vector<ModelOp> model =
        visible(tb.shape_of(inst), run.lane[static_cast<int>(tb.shape_of(inst))]);
    if (pins.empty() || model.empty() || pins.front().cycle < model.front().offset) continue;
    best = std::min(best, pins.front().cycle - model.front().offset);
  }
  run.started = best != ~0ull;
  run.s = run.started ? best : 0;
  march_evaluate(tb, run);
}

// ----------------------------------------------------------------------------
// Group in error
// ----------------------------------------------------------------------------
// Every lane stops at the group's first break: the pins show a prefix of
// each lane's reads, all of those before the break and none from 3 cycles
// after it, and no write.
void check_error_group(Tb& tb, TestCtx& ctx, const MarchRun& run, const LaneResult& broken) {
  for (int inst : run.plan.members) {
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    size_t writes = 0;
    for (const PinOp& op : pins) writes += op.we ? 1 : 0;
    ctx.check(writes == 0, "inst %d: %zu writes at the pins of a group in error", inst, writes);
    ctx.check(tb.dyn_fail_cycles(inst).empty(), "inst %d: dyn_fail in cycles %s in a group in error",
              inst, march_cycles_text(tb.dyn_fail_cycles(inst)).c_str());

    if (!run.started) {
      ctx.check(pins.empty(), "inst %d: %zu test ops at the pins, none were expected", inst,
                pins.size());
      continue;
    }
    const std::vector<ModelOp> model = visible(tb.shape_of(inst), run.result.at(inst));
    size_t needed = 0;
    while (needed < model.size() && model[needed].offset < broken.error_offset) ++needed;
    size_t allowed = needed;
    while (allowed < model.size() && model[allowed].offset < broken.error_offset + 3) ++allowed;
    ctx.check(pins.size() >= needed && pins.size() <= allowed,
              "inst %d: %zu test ops at the pins, %zu to %zu expected around the break in cycle %llu",
              inst, pins.size(), needed, allowed, ull(run.s + broken.error_offset));
    for (size_t k = 0; k < pins.size() && k < model.size(); ++k) {
      const bool same = pins[k].cycle == run.s + model[k].offset && pins[k].we == model[k].we &&
                        pins[k].addr == model[k].addr;
      if (!ctx.check(same, "inst %d op %zu: %s @%u in cycle %llu, model %s @%u in cycle %llu", inst,
                     k, pins[k].we ? "w" : "r", pins[k].addr, ull(pins[k].cycle),
                     model[k].we ? "w" : "r", model[k].addr, ull(run.s + model[k].offset)))
        break;
    }
  }
  if (!run.started)
    ctx.check(broken.error_offset == 0,
              "group %d: no op at the pins, but the model reads for %llu cycles before the break",
              run.plan.group, ull(broken.error_offset));
  march_check_contents(tb, ctx, run);
}

bool record_fails(Tb& tb, TestCtx& ctx, const MarchRun& run, std::vector<LogRecord>& out) {
  const bool in_error = march_rule_error(run) != nullptr;
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const LaneResult& lane = run.result.at(inst);
    if (lane.transparent) {
      if (in_error || lane.aborted || lane.signature == lane.predicted) continue;
      LogRecord record;
      record.inst = inst;
      record.ctrl = run.plan.ctrl;
      record.pass = 1;
      record.bg = 0;
      record.instr = 63;
      record.op = 7;
      record.addr = transparent_sig_addr(shape);
      record.bits = Bits(lane.signature ^ lane.predicted);
      record.cycle = run.s + lane.end_offset + kFailDelay;
      record.read_cycle = run.s + lane.end_offset;
      out.push_back(record);
      continue;
    }
    std::vector<uint64_t> cycles;
    for (const PinOp& op : march_test_ops(tb, inst)) cycles.push_back(op.cycle);
    std::string why;
    if (!place_fails(inst, run.plan.ctrl, shape, lane, cycles, out, &why)) {
      ctx.fail("%s", why.c_str());
      return false;
    }
  }
  if (in_error) return true;
  for (const auto& entry : run.signature) {
    const uint64_t expected = run.exp_sig.at(entry.first);
    if (entry.second != expected)
      out.push_back(signature_record(entry.first, run.plan.ctrl, entry.second, expected,
                                     run.end_cycle));
  }
  return true;
}

}  // namespace

// ============================================================================
// Plans and contents
// ============================================================================
MarchGroup transparent_group(int ctrl, int group, const std::vector<int>& members, int row_bits) {
  MarchGroup plan = march_group(ctrl, group, members, row_bits);
  plan.transparent = true;
  return plan;
}

void transparent_set_backgrounds(MarchGroup& plan, const std::vector<int>& kinds, uint32_t seed) {
  plan.bg_count = static_cast<int>(kinds.size());
  for (int k = 0; k < kMaxBg; ++k) plan.bg_kind[k] = k < plan.bg_count ? kinds[k] : 0;
  plan.seed = seed;
}

std::vector<int> transparent_members(const Tb& tb) {
  std::vector<int> members;
  for (Shape shape : {Shape::A, Shape::B, Shape::C})
    for (int inst : march_members_of(tb, shape)) members.push_back(inst);
  return members;
}

void transparent_fresh_macro(Tb& tb, int inst, uint64_t seed, const Topo* layout) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  Topo topo = tb.mem(inst).topo();
  if (layout) {
    topo.twist = layout->twist;
    topo.mirror = layout->mirror;
    topo.scr_row = layout->scr_row;
    topo.scr_col = layout->scr_col;
  }
  tb.mem(inst) = MacroModel(shape, topo, seed);
}

std::vector<uint32_t> transparent_orders_program() {
  return {encode_element(AddrOrder::ColumnFast,     false, parse_ops("r0,r0"), true),
          encode_element(AddrOrder::RowFast,        false, parse_ops("r0,w1,w1,r1")),
          encode_element(AddrOrder::AddrComplement, true,  parse_ops("r1,w0,r0,w1,r1")),
          encode_element(AddrOrder::AddrComplement, false, parse_ops("r1,r1,w0")),
          encode_pause(20),
          encode_element(AddrOrder::RowFast,        true,  parse_ops("r0,w1,r1,w0,r0")),
          encode_loop(),
          encode_element(AddrOrder::ColumnFast,     true,  parse_ops("r0")),
          encode_end()};
}

// ============================================================================
// Reference
// ============================================================================
uint64_t transparent_reference_misr(uint64_t misr, const Bits& data, int width) {
  const Bits word = data & Bits::ones(width);
  for (int k = 0; 64 * k < width; ++k) {
    uint64_t slice = 0;
    for (int b = 0; b < 64 && 64 * k + b < width; ++b)
      if (word.get(64 * k + b)) slice |= 1ull << b;
    const bool top = (misr >> 63) != 0;
    misr = (misr << 1) ^ (top ? 0x1Bull : 0ull) ^ slice;
  }
  return misr;
}

TransparentRef transparent_reference(const std::vector<uint32_t>& program, int bg_count,
                                     Shape shape, const Topo& topo, const MacroModel* contents) {
  TransparentRef ref;
  const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
  const int width = shape_geom(shape).data_w;
  uint64_t time = 0;

  for (int pass = 0; pass < 2; ++pass) {
    const bool predict = pass == 0;
    int pc = 0;
    int bg = 0;
    int loop_start = 0;
    bool inverted = false;
    for (;;) {
      const bool past_end = pc >= kUcodeDepth;
      const uint32_t word = pc < static_cast<int>(program.size()) ? program[pc] : 0u;
      const RefInstr instr = past_end ? RefInstr() : ref_decode(word);
      if (instr.mark && !past_end) loop_start = pc;

      // rules, prediction pass only
      if (predict) {
        int rule = 0;
        if (instr.kind == kRefElement) {
          bool state = inverted;
          if (instr.write[0]) rule = 1;
          for (int k = 0; k < instr.nops && !rule; ++k) {
            if (instr.write[k])
              state = instr.invert[k];
            else if (instr.invert[k] != state)
              rule = 2;
          }
          if (!rule) inverted = state;
        } else if ((instr.kind == kRefLoop || instr.kind == kRefEnd) && inverted) {
          rule = 3;
        }
        if (rule) {
          ref.rule_error = true;
          ref.rule = rule;
          ref.error_instr = past_end ? -1 : pc;
          ref.error_offset = time;
          ref.predict_cost = time;
          ref.cost = time;
          return ref;
        }
      }

      uint64_t cost = 1;
      if (instr.kind == kRefElement) {
        int reads = 0;
        int bubbles = 0;
        for (int k = 0; k < instr.nops; ++k) {
          reads += instr.write[k] ? 0 : 1;
          if (k > 0 && instr.write[k] && !instr.write[k - 1]) ++bubbles;
        }
        cost = predict ? static_cast<uint64_t>(reads) * words
                       : static_cast<uint64_t>(instr.nops + bubbles) * words;
        if (predict) {
          ref.reads += static_cast<uint64_t>(reads) * words;
          for (uint32_t k = 0; k < words && contents; ++k) {
            const uint32_t step = instr.down ? words - 1 - k : k;
            const uint32_t addr = ref_address(instr.order, step, topo.row_bits, topo.col_bits);
            const Bits data = contents->peek(addr, false);
            for (int j = 0; j < reads; ++j)
              ref.signature = transparent_reference_misr(ref.signature, data, width);
          }
        } else {
          ref.test_ops += static_cast<uint64_t>(instr.nops) * words;
        }
      } else if (instr.kind == kRefPause && !predict) {
        cost = instr.cycles;
      }
      time += cost;

      if (instr.kind == kRefEnd) break;
      if (instr.kind == kRefLoop && bg + 1 < bg_count) {
        ++bg;
        pc = loop_start;
        continue;
      }
      ++pc;
    }
    if (predict) ref.predict_cost = time;
  }
  ref.cost = time;
  return ref;
}

uint64_t transparent_lane_closed_form(Shape shape, const Topo& topo, int backgrounds) {
  const uint64_t words = 1ull << (topo.row_bits + topo.col_bits);
  const uint64_t b = static_cast<uint64_t>(backgrounds);
  if (shape == Shape::D) return b * (14 * words + 1) + 1;
  return b * (26 * words + 2) + 2;
}

uint32_t transparent_sig_addr(Shape shape) { return (1u << shape_geom(shape).addr_w) - 1; }

// ============================================================================
// Single group runs
// ============================================================================
bool transparent_run(Tb& tb, TestCtx& ctx, MarchRun& run) {
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  march_invoke(tb, ctx, run);
  return march_finish(tb, ctx, run, march_watchdog(run));
}

void transparent_model_run(Tb& tb, MarchRun& run) { model_from_pins(tb, run); }

void transparent_check_error(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  const LaneResult* broken = march_rule_error(run);
  if (!ctx.check(broken != nullptr, "group %d: no lane of the model breaks a rule", run.plan.group))
    return;
  check_error_group(tb, ctx, run, *broken);

  const uint32_t bit = 1u << run.plan.group;
  const uint32_t done = apb_read_ok(tb, ctx, reg::GROUP_DONE, "GROUP_DONE");
  const uint32_t error = apb_read_ok(tb, ctx, reg::GROUP_ERROR, "GROUP_ERROR");
  const uint32_t fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  const uint32_t aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(done == bit && error == bit && fail == 0 && aborted == 0,
            "group %d broke R%d: GROUP_DONE 0x%04x GROUP_ERROR 0x%04x GROUP_FAIL 0x%04x "
            "GROUP_ABORTED 0x%04x", run.plan.group, broken->rule, done, error, fail, aborted);
  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  const uint32_t mask = reg::ST_DONE | reg::ST_BUSY | reg::ST_FAIL | reg::ST_ABORTED |
                        reg::ST_ERROR | reg::ST_SPARE_FAIL;
  ctx.check((status & mask) == (reg::ST_DONE | reg::ST_ERROR), "STATUS 0x%08x after R%d broke",
            status, broken->rule);
  const uint32_t inst_lo = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO");
  const uint32_t inst_hi = apb_read_ok(tb, ctx, reg::INST_FAIL_HI, "INST_FAIL_HI");
  const uint32_t spare_lo = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO, "SPARE_FAIL_LO");
  ctx.check((inst_lo | inst_hi | spare_lo) == 0 && !tb.fail(),
            "INST_FAIL 0x%08x%08x SPARE_FAIL 0x%08x mbist_fail %d after R%d broke", inst_hi,
            inst_lo, spare_lo, tb.fail(), broken->rule);
  if (!run.started) return;
  const uint64_t at = run.s + broken->error_offset;
  ctx.check(tb.done_rise_cycle() > at && tb.done_rise_cycle() <= at + 16,
            "mbist_done in cycle %llu, R%d broke at instruction %d in cycle %llu",
            ull(tb.done_rise_cycle()), broken->rule, broken->error_instr, ull(at));
}

void transparent_check_reference(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const LaneResult& lane = run.result.at(inst);
  const Topo& topo = run.plan.topo[static_cast<int>(shape)];
  const TransparentRef ref = transparent_reference(march_program_words(run.plan),
                                                   run.plan.bg_count, shape, topo,
                                                   &run.before.at(inst));
  if (!ctx.check(lane.transparent, "inst %d: the model runs a standard lane", inst)) return;
  ctx.check(lane.rule_error == ref.rule_error,
            "inst %d: model rule error %d, reference %d (rule %d, instruction %d)", inst,
            lane.rule_error, ref.rule_error, ref.rule, ref.error_instr);
  if (ref.rule_error) {
    ctx.check(lane.rule == ref.rule && lane.error_instr == ref.error_instr &&
                  lane.error_offset == ref.error_offset,
              "inst %d: model breaks R%d at instruction %d offset %llu, reference R%d at %d "
              "offset %llu", inst, lane.rule, lane.error_instr, ull(lane.error_offset), ref.rule,
              ref.error_instr, ull(ref.error_offset));
    return;
  }
  ctx.check(lane.cost == ref.cost, "inst %d: model lane cost %llu, reference %llu", inst,
            ull(lane.cost), ull(ref.cost));
  ctx.check(lane.test_start == ref.predict_cost, "inst %d: model test pass at %llu, reference %llu",
            inst, ull(lane.test_start), ull(ref.predict_cost));
  ctx.check(lane.predicted == ref.signature,
            "inst %d: model predicted signature 0x%016llx, reference 0x%016llx", inst,
            ull(lane.predicted), ull(ref.signature));
  ctx.check(lane.signature == lane.predicted && lane.fails.empty(),
            "inst %d: model signature 0x%016llx against 0x%016llx on a good macro, %zu fails", inst,
            ull(lane.signature), ull(lane.predicted), lane.fails.size());
  if (run.plan.prog == reg::PROG_MARCH_CP)
    ctx.check(ref.cost == transparent_lane_closed_form(shape, topo, run.plan.bg_count),
              "inst %d: reference cost %llu, closed form %llu", inst, ull(ref.cost),
              ull(transparent_lane_closed_form(shape, topo, run.plan.bg_count)));

  // the prediction pass reads only, then the test pass
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  ctx.check(pins.size() == ref.reads + ref.test_ops,
            "inst %d: %zu test ops at the pins, reference %llu reads and %llu test pass ops", inst,
            pins.size(), ull(ref.reads), ull(ref.test_ops));
  size_t first_write = 0;
  while (first_write < pins.size() && !pins[first_write].we) ++first_write;
  ctx.check(first_write >= ref.reads, "inst %d: write at the pins in cycle %llu, op %zu of the "
            "prediction pass", inst, ull(first_write < pins.size() ? pins[first_write].cycle : 0),
            first_write);
}

void transparent_check_model_fails(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  const LaneResult& lane = run.result.at(inst);
  if (!lane.transparent) return;
  if (lane.rule_error || lane.aborted) {
    ctx.check(lane.fails.empty(), "inst %d: model fails a lane that never compared", inst);
    return;
  }
  const bool differ = lane.signature != lane.predicted;
  if (!ctx.check(lane.fails.size() == (differ ? 1u : 0u),
                 "inst %d: model has %zu fails with signatures 0x%016llx and 0x%016llx", inst,
                 lane.fails.size(), ull(lane.signature), ull(lane.predicted)) ||
      !differ)
    return;
  const ModelFail& fail = lane.fails.front();
  ctx.check(fail.offset == lane.end_offset && fail.pass == 1 && fail.bg == 0 && fail.instr == 63 &&
                fail.op == 7 && fail.addr == transparent_sig_addr(shape) && !fail.spare_fail &&
                fail.failing_bits == Bits(lane.signature ^ lane.predicted),
            "inst %d: model signature fail at offset %llu (END %llu) pass %d bg %d instr %d op %d "
            "addr 0x%x bits %s", inst, ull(fail.offset), ull(lane.end_offset), fail.pass, fail.bg,
            fail.instr, fail.op, fail.addr, fail.failing_bits.to_hex(64).c_str());
  if (run.frozen.empty())
    ctx.check(lane.end_offset + 1 == lane.cost, "inst %d: test pass END at %llu, lane cost %llu",
              inst, ull(lane.end_offset), ull(lane.cost));
}

void transparent_check_active(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs) {
  std::map<int, const MarchRun*> owner;
  for (const MarchRun* run : runs)
    for (int inst : run->plan.members) owner[inst] = run;
  const uint64_t done = tb.done_rise_cycle();

  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const auto& edges = tb.test_active_edges(inst);
    const std::vector<uint64_t>& restored = tb.restored_cycles(inst);
    const auto found = owner.find(inst);
    if (found == owner.end()) {
      ctx.check(edges.empty() && restored.empty(),
                "inst %d is in no group: mbist_test_active %s, mbist_restored in %s", inst,
                edges_text(edges).c_str(), march_cycles_text(restored).c_str());
      continue;
    }
    const MarchRun& run = *found->second;
    if (!ctx.check(edges.size() == 2 && edges[0].second && !edges[1].second,
                   "inst %d (group %d): mbist_test_active edges %s, one rise and one fall expected",
                   inst, run.plan.group, edges_text(edges).c_str()))
      continue;
    const uint64_t rise = edges[0].first;
    const uint64_t fall = edges[1].first;

    // a functional request in the first active cycle still takes the pins in the next one
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    if (!pins.empty()) {
      ctx.check(pins.front().cycle >= rise + 2,
                "inst %d: first test op in cycle %llu, mbist_test_active rose in cycle %llu", inst,
                ull(pins.front().cycle), ull(rise));
      ctx.check(pins.back().cycle <= fall,
                "inst %d: last test op in cycle %llu, mbist_test_active fell in cycle %llu", inst,
                ull(pins.back().cycle), ull(fall));
    }
    ctx.check(fall <= done, "inst %d: mbist_test_active fell in cycle %llu, mbist_done rose in %llu",
              inst, ull(fall), ull(done));

    // lane D ignores TRANSPARENT, so a ROM member's restored pulse is left open
    const Shape shape = tb.shape_of(inst);
    if (run.plan.transparent && shape == Shape::D) continue;
    const std::vector<uint64_t> expected =
        run.plan.transparent ? std::vector<uint64_t>{fall} : std::vector<uint64_t>{};
    ctx.check(restored == expected, "inst %d (%s group %d): mbist_restored in %s, expected %s",
              inst, run.plan.transparent ? "transparent" : "standard", run.plan.group,
              march_cycles_text(restored).c_str(), march_cycles_text(expected).c_str());
  }
}

void transparent_check_log(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs) {
  std::vector<LogRecord> fails;
  for (const MarchRun* run : runs)
    if (!record_fails(tb, ctx, *run, fails)) return;
  log_check_count_mode(tb, ctx, fails, "log");
}

bool transparent_inst_fail(Tb& tb, TestCtx& ctx, int inst) {
  const uint16_t addr = inst < 32 ? reg::INST_FAIL_LO : reg::INST_FAIL_HI;
  return ((apb_read_ok(tb, ctx, addr, "INST_FAIL") >> (inst % 32)) & 1u) != 0;
}

void transparent_check(Tb& tb, TestCtx& ctx, const MarchRun& run, bool fault_free) {
  march_check(tb, ctx, run);
  transparent_check_active(tb, ctx, {&run});
  for (int inst : run.plan.members) {
    transparent_check_model_fails(tb, ctx, run, inst);
    if (fault_free) transparent_check_reference(tb, ctx, run, inst);
  }
  if (fault_free) {
    march_check_contents(tb, ctx, run);
    ctx.check(!tb.fail(), "mbist_fail after a fault-free transparent run");
  }
  transparent_check_log(tb, ctx, {&run});
}

// ============================================================================
// Several groups in one run
// ============================================================================
void transparent_program_groups(Tb& tb, TestCtx& ctx, const std::vector<MarchGroup>& plans) {
  const MarchGroup& first = plans.front();
  for (const MarchGroup& plan : plans)
    for (int shape = 0; shape < 4; ++shape)
      ctx.check(same_topo(plan.topo[shape], first.topo[shape]),
                "group %d has its own TOPO for shape %s, which the groups share", plan.group,
                shape_name(static_cast<Shape>(shape)));
  for (Shape shape : kShapes)
    apb_write_ok(tb, ctx, reg::topo(static_cast<int>(shape)),
                 reg::topo_value(first.topo[static_cast<int>(shape)]), "TOPO");

  std::map<int, int> group_of;
  uint32_t enable = 0;
  for (const MarchGroup& plan : plans) {
    for (int inst : plan.members) group_of[inst] = plan.group;
    enable |= 1u << plan.group;
  }
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const auto found = group_of.find(inst);
    apb_write_ok(tb, ctx, reg::inst_cfg(inst),
                 found == group_of.end() ? 0u : reg::inst_cfg_value(true, found->second, 1),
                 "INST_CFG");
  }

  for (const MarchGroup& plan : plans) {
    apb_write_ok(tb, ctx, reg::group_cfg(plan.group),
                 reg::group_cfg_value(plan.ctrl, plan.prog) |
                     (plan.transparent ? SMB_GCFG_TRANSPARENT : 0u),
                 "GROUP_CFG");
    apb_write_ok(tb, ctx, reg::bg_count(plan.ctrl), static_cast<uint32_t>(plan.bg_count), "BG_COUNT");
    apb_write_ok(tb, ctx, reg::lfsr_seed(plan.ctrl), plan.seed, "LFSR_SEED");
    apb_write_ok(tb, ctx, reg::bg_list(plan.ctrl), bg_list_value(plan), "BG_LIST");
    if (plan.prog == reg::PROG_USER) {
      std::vector<uint32_t> words = plan.ucode;
      words.resize(kUcodeDepth, 0u);
      for (int k = 0; k < kUcodeDepth; ++k)
        apb_write_ok(tb, ctx, reg::ucode(plan.ctrl, k), words[k], "UCODE");
    }
    for (int inst : plan.members)
      if (tb.shape_of(inst) == Shape::D)
        march_write_exp_sig(tb, ctx, inst,
                            march_golden_signature(march_lane_cfg(plan, Shape::D),
                                                   tb.mem(inst).init_seed()));
  }
  apb_write_ok(tb, ctx, reg::GROUP_ENABLE, enable, "GROUP_ENABLE");
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
}

bool transparent_run_groups(Tb& tb, TestCtx& ctx, std::vector<MarchRun>& runs) {
  std::vector<MarchGroup> plans;
  for (const MarchRun& run : runs) plans.push_back(run.plan);
  transparent_program_groups(tb, ctx, plans);

  uint64_t budget = 4000;
  for (MarchRun& run : runs) {
    prepare_run(tb, ctx, run);
    budget += run.cmax;
  }
  tb.clear_monitors();
  const uint64_t invoke = tb.cycle();
  for (MarchRun& run : runs) run.invoke_cycle = invoke;
  apb_write_ok(tb, ctx, reg::CMD, reg::CMD_INVOKE, "CMD");
  if (!ctx.check(tb.run_until_done(budget), "mbist_done did not rise within %llu cycles",
                 ull(budget)))
    return false;
  tb.tick(4);
  for (MarchRun& run : runs) model_from_pins(tb, run);
  return true;
}

void transparent_check_groups(Tb& tb, TestCtx& ctx, const std::vector<MarchRun>& runs) {
  uint64_t inst_fail = 0;
  uint64_t spare_fail = 0;
  uint32_t group_done = 0;
  uint32_t group_fail = 0;
  uint32_t group_error = 0;
  uint64_t done_at = 0;
  bool ra_work = false;
  std::map<int, std::vector<uint64_t>> dyn;

  for (const MarchRun& run : runs) {
    const uint32_t bit = 1u << run.plan.group;
    group_done |= bit;
    const LaneResult* broken = march_rule_error(run);
    if (broken) {
      group_error |= bit;
      check_error_group(tb, ctx, run, *broken);
      continue;
    }
    if (!ctx.check(run.started, "group %d: no test op at the pins", run.plan.group)) continue;

    for (int inst : run.plan.members) {
      const LaneResult& lane = run.result.at(inst);
      march_check_pins(tb, ctx, run, inst);
      march_check_gaps(tb, ctx, run, inst, 4);
      if (run.plan.prog == reg::PROG_MARCH_CP && lane.transparent)
        march_check_transparent_pins(tb, ctx, run, inst);
      else if (run.plan.prog == reg::PROG_MARCH_CP)
        march_check_march_pins(tb, ctx, run, inst);
      else if (run.plan.prog == reg::PROG_TWO_PORT)
        march_check_two_port_pins(tb, ctx, run, inst);
      transparent_check_model_fails(tb, ctx, run, inst);

      const uint64_t own = 1ull << inst;
      if (lane.inst_fail()) inst_fail |= own;
      if (lane.spare_fail()) spare_fail |= own;
      for (const ModelFail& fail : lane.fails) dyn[inst].push_back(run.s + fail.dyn_offset());
      if (ra_final_work(tb.shape_of(inst), lane)) tb.mark_ra_dirty(inst);
      ra_work = ra_work || (!lane.transparent && tb.ra_dirty(inst));
    }
    for (const auto& entry : run.signature) {
      const uint64_t sig = march_read_sig(tb, ctx, entry.first);
      ctx.check(sig == entry.second, "inst %d: SIG 0x%016llx, model 0x%016llx", entry.first,
                ull(sig), ull(entry.second));
      if (entry.second != run.exp_sig.at(entry.first)) {
        inst_fail |= 1ull << entry.first;
        dyn[entry.first].push_back(run.end_cycle + kSigDynDelay);
      }
    }
    for (int inst : run.plan.members)
      if ((inst_fail >> inst) & 1u) group_fail |= bit;
    march_check_model_contents(tb, ctx, run);
    done_at = std::max(done_at, run.end_cycle + kDoneDelay);
  }

  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    std::vector<uint64_t> expected = dyn[inst];
    std::sort(expected.begin(), expected.end());
    ctx.check(tb.dyn_fail_cycles(inst) == expected, "inst %d dyn_fail cycles %s, model %s", inst,
              march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(),
              march_cycles_text(expected).c_str());
  }

  const uint64_t seen_inst = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO") |
                             (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::INST_FAIL_HI,
                                                                "INST_FAIL_HI")) << 32);
  const uint64_t seen_spare = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO, "SPARE_FAIL_LO") |
                              (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI,
                                                                 "SPARE_FAIL_HI")) << 32);
  ctx.check(seen_inst == inst_fail, "INST_FAIL 0x%llx, model 0x%llx", ull(seen_inst), ull(inst_fail));
  ctx.check(seen_spare == spare_fail, "SPARE_FAIL 0x%llx, model 0x%llx", ull(seen_spare),
            ull(spare_fail));

  const uint32_t done_reg = apb_read_ok(tb, ctx, reg::GROUP_DONE, "GROUP_DONE");
  const uint32_t fail_reg = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  const uint32_t error_reg = apb_read_ok(tb, ctx, reg::GROUP_ERROR, "GROUP_ERROR");
  const uint32_t aborted_reg = apb_read_ok(tb, ctx, reg::GROUP_ABORTED, "GROUP_ABORTED");
  ctx.check(done_reg == group_done && fail_reg == group_fail && error_reg == group_error &&
                aborted_reg == 0,
            "GROUP_DONE 0x%04x GROUP_FAIL 0x%04x GROUP_ERROR 0x%04x GROUP_ABORTED 0x%04x, model "
            "0x%04x 0x%04x 0x%04x 0", done_reg, fail_reg, error_reg, aborted_reg, group_done,
            group_fail, group_error);
  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  const uint32_t want = reg::ST_DONE | (inst_fail ? reg::ST_FAIL : 0u) |
                        (group_error ? reg::ST_ERROR : 0u) | (spare_fail ? reg::ST_SPARE_FAIL : 0u);
  const uint32_t mask = reg::ST_DONE | reg::ST_BUSY | reg::ST_FAIL | reg::ST_ABORTED |
                        reg::ST_ERROR | reg::ST_SPARE_FAIL;
  ctx.check((status & mask) == want, "STATUS 0x%08x, model 0x%08x in bits 0x%08x", status, want,
            mask);
  ctx.check(tb.fail() == (inst_fail != 0), "mbist_fail %d, model %d", tb.fail(), inst_fail != 0);

  const uint64_t latest = done_at + (ra_work ? kRaFinalMax : 0);
  ctx.check(tb.done_rise_cycle() >= done_at && tb.done_rise_cycle() <= latest,
            "mbist_done rose in cycle %llu, expected %llu to %llu", ull(tb.done_rise_cycle()),
            ull(done_at), ull(latest));

  std::vector<const MarchRun*> all;
  for (const MarchRun& run : runs) all.push_back(&run);
  transparent_check_log(tb, ctx, all);
  transparent_check_active(tb, ctx, all);
}

std::vector<std::string> transparent_relative_ops(const Tb& tb, const MarchRun& run, int inst) {
  std::vector<std::string> ops;
  const int width = shape_geom(tb.shape_of(inst)).macro_w;
  for (const PinOp& op : march_test_ops(tb, inst))
    ops.push_back(std::to_string(op.cycle - run.s) + (op.we ? " w @" : " r @") +
                  std::to_string(op.addr) + " " + (op.wdata & Bits::ones(width)).to_hex(width));
  return ops;
}
