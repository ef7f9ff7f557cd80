// ============================================================================
// march_util.cpp : group runs checked against the March model
// ============================================================================
#include "march_util.h"

#include <algorithm>
#include <set>

#include "../../sw/smb_regs.h"
#include "log_util.h"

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

std::string op_text(uint64_t cycle, bool we, bool spare, uint32_t addr) {
  return std::string(we ? "w" : "r") + (spare ? " spare" : "") + " @" + std::to_string(addr) +
         " cycle " + std::to_string(cycle);
}

}  // namespace

// ============================================================================
// Run description
// ============================================================================
MarchGroup march_group(int ctrl, int group, const std::vector<int>& members, int row_bits) {
  MarchGroup plan;
  plan.ctrl = ctrl;
  plan.group = group;
  plan.members = members;
  for (Shape shape : kShapes) {
    Topo topo = default_topo(shape);
    if (row_bits > 0) topo.row_bits = std::min(row_bits, shape_full_row_bits(shape));
    plan.topo[static_cast<int>(shape)] = topo;
  }
  return plan;
}

std::vector<int> march_members_of(const Tb& tb, Shape shape) {
  std::vector<int> members;
  for (int k = 0; k < tb.num_of(shape); ++k) members.push_back(tb.first_of(shape) + k);
  return members;
}

std::vector<uint32_t> march_program_words(const MarchGroup& plan) {
  if (plan.prog == reg::PROG_MARCH_CP && plan.transparent) return transparent_march_cp_program();
  if (plan.prog == reg::PROG_MARCH_CP) return march_cp_program();
  if (plan.prog == reg::PROG_ROM_READ) return rom_read_program();
  if (plan.prog == reg::PROG_TWO_PORT) return two_port_program();
  return plan.ucode;
}

uint32_t march_group_cfg(const MarchGroup& plan) {
  return reg::group_cfg_value(plan.ctrl, plan.prog) |
         (plan.transparent ? reg::GCFG_TRANSPARENT : 0u) | (plan.ecc ? reg::GCFG_ECC : 0u) |
         (plan.ecc_correct ? reg::GCFG_ECC_CORRECT : 0u);
}

LaneCfg march_lane_cfg(const MarchGroup& plan, Shape shape) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = plan.topo[static_cast<int>(shape)];
  cfg.bg_count = plan.bg_count;
  for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = plan.bg_kind[k];
  cfg.seed = plan.seed;
  // lane D ignores TRANSPARENT, so PROG 0 stays the standard March C+ there
  MarchGroup lane_plan = plan;
  lane_plan.transparent = plan.transparent && shape != Shape::D;
  cfg.program = march_program_words(lane_plan);
  // the two-port program runs the solid background whatever BG_COUNT and BG_LIST hold
  cfg.solid_only = plan.prog == reg::PROG_TWO_PORT;
  cfg.transparent = plan.transparent;
  cfg.ecc = plan.ecc;
  cfg.ecc_correct = plan.ecc_correct;
  return cfg;
}

// ============================================================================
// Programming
// ============================================================================
void march_program(Tb& tb, TestCtx& ctx, const MarchGroup& plan) {
  for (Shape shape : kShapes)
    apb_write_ok(tb, ctx, reg::topo(static_cast<int>(shape)),
             reg::topo_value(plan.topo[static_cast<int>(shape)]));

  std::set<int> members(plan.members.begin(), plan.members.end());
  for (int inst = 0; inst < tb.num_inst(); ++inst)
    apb_write_ok(tb, ctx, reg::inst_cfg(inst),
             members.count(inst) ? reg::inst_cfg_value(true, plan.group, 1) : 0u);

  apb_write_ok(tb, ctx, reg::group_cfg(plan.group), march_group_cfg(plan));
  apb_write_ok(tb, ctx, reg::GROUP_ENABLE, 1u << plan.group);

  uint32_t bg_list = 0;
  for (int k = 0; k < kMaxBg; ++k) bg_list |= static_cast<uint32_t>(plan.bg_kind[k] & 7) << (4 * k);
  apb_write_ok(tb, ctx, reg::bg_count(plan.ctrl), static_cast<uint32_t>(plan.bg_count));
  apb_write_ok(tb, ctx, reg::lfsr_seed(plan.ctrl), plan.seed);
  apb_write_ok(tb, ctx, reg::bg_list(plan.ctrl), bg_list);

  if (plan.prog == reg::PROG_USER) {
    std::vector<uint32_t> words = plan.ucode;
    words.resize(kUcodeDepth, 0u);
    for (int k = 0; k < kUcodeDepth; ++k) apb_write_ok(tb, ctx, reg::ucode(plan.ctrl, k), words[k]);
  }

  for (int inst : plan.members)
    if (tb.shape_of(inst) == Shape::D)
      march_write_exp_sig(tb, ctx, inst,
                          march_golden_signature(march_lane_cfg(plan, Shape::D),
                                                 tb.mem(inst).init_seed()));
}

// ============================================================================
// Run sequence
// ============================================================================
void march_invoke(Tb& tb, TestCtx& ctx, MarchRun& run) {
  run.before.clear();
  run.result.clear();
  run.after.clear();
  run.lane.clear();
  run.exp_sig.clear();
  run.signature.clear();
  run.end_cycle = 0;
  run.started = false;
  run.ecc_before.clear();
  for (int inst : run.plan.members) {
    run.before.emplace(inst, tb.mem(inst));
    run.ecc_before[inst] = tb.ecc_table(inst);
  }

  // ops-only lanes give the first visible op of each shape
  run.cmax = 0;
  for (Shape shape : kShapes) {
    if (!has_shape(tb, run.plan, shape)) continue;
    const LaneCfg cfg = march_lane_cfg(run.plan, shape);
    run.lane[static_cast<int>(shape)] = run_lane(cfg, nullptr);
    run.cmax = std::max(run.cmax, run.lane[static_cast<int>(shape)].cost);
    if (run.plan.prog == reg::PROG_USER)
      ctx.check(fetch_exact(cfg), "user program is not fetch-exact on shape %s",
                shape_name(shape));
  }
  for (int inst : run.plan.members)
    if (tb.shape_of(inst) == Shape::D)
      run.exp_sig[inst] = march_golden_signature(march_lane_cfg(run.plan, Shape::D),
                                                 run.before.at(inst).init_seed());

  tb.clear_monitors();
  run.invoke_cycle = tb.cycle();
  apb_write_ok(tb, ctx, reg::CMD, reg::CMD_INVOKE);
}

uint64_t march_watchdog(const MarchRun& run) { return run.cmax + run.frozen.size() + 4000; }

bool march_wait_start(Tb& tb, TestCtx& ctx, MarchRun& run, uint64_t max_cycles) {
  for (uint64_t k = 0; k <= max_cycles; ++k) {
    uint64_t best = ~0ull;
    for (int inst : run.plan.members) {
      const std::vector<PinOp> ops = march_test_ops(tb, inst);
      if (ops.empty()) continue;
      const LaneResult& lane = run.lane[static_cast<int>(tb.shape_of(inst))];
      const std::vector<ModelOp> visible = visible_ops(tb.shape_of(inst), lane);
      if (visible.empty() || ops.front().cycle < visible.front().offset) continue;
      best = std::min(best, ops.front().cycle - visible.front().offset);
    }
    if (best != ~0ull) {
      run.s = best;
      run.started = true;
      return true;
    }
    if (tb.done()) break;
    tb.tick();
  }
  ctx.fail("no test op at the pins of any member within %llu cycles of the invoke",
           static_cast<unsigned long long>(max_cycles));
  return false;
}

bool march_finish(Tb& tb, TestCtx& ctx, MarchRun& run, uint64_t max_cycles) {
  if (!run.started && !march_wait_start(tb, ctx, run, 400)) return false;
  if (!ctx.check(tb.run_until_done(max_cycles), "mbist_done did not rise within %llu cycles",
                 static_cast<unsigned long long>(max_cycles)))
    return false;
  tb.tick(4);
  march_evaluate(tb, run);
  return true;
}

void march_evaluate(Tb& tb, MarchRun& run) {
  uint64_t end = 0;
  run.after.clear();
  for (int inst : run.plan.members) {
    LaneCfg cfg = march_lane_cfg(run.plan, tb.shape_of(inst));
    cfg.base_cycle = run.s;
    // RA_CMD is refused while BUSY, so a run invoked without a snapshot takes
    // the harness table, which still holds the table of the invoke
    if (!run.ecc_before.count(inst)) run.ecc_before[inst] = tb.ecc_table(inst);
    cfg.ecc_table = run.ecc_before.at(inst);
    MacroModel mem = run.before.at(inst);
    run.result[inst] = run_lane(cfg, &mem, run.frozen);
    // the table carries over to the next invoke until RA_CMD.CLEAR or reset
    if (run.result[inst].ecc.active) tb.ecc_table(inst) = run.result[inst].ecc.table;
    run.after.emplace(inst, std::move(mem));
    end = std::max(end, run.result[inst].end_offset);
    if (tb.shape_of(inst) == Shape::D)
      run.signature[inst] = march_rom_signature(run.result[inst], run.before.at(inst), run.s);
  }
  run.end_cycle = run.s + end;
}

bool march_run(Tb& tb, TestCtx& ctx, MarchRun& run) {
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  return march_finish(tb, ctx, run, march_watchdog(run));
}

// ============================================================================
// Checks
// ============================================================================
std::vector<PinOp> march_test_ops(const Tb& tb, int inst) {
  std::vector<PinOp> ops;
  for (const PinOp& op : tb.pin_ops(inst))
    if (!op.func) ops.push_back(op);
  return ops;
}

std::string march_cycles_text(const std::vector<uint64_t>& cycles, size_t limit) {
  std::string text;
  for (size_t k = 0; k < cycles.size() && k < limit; ++k)
    text += (k ? "," : "") + std::to_string(cycles[k]);
  if (cycles.size() > limit) text += ",... (" + std::to_string(cycles.size()) + ")";
  return text.empty() ? "none" : text;
}

namespace {

// The pins against the model's visible ops in order. With `prefix` the pins
// may stop early. A transparent write drives the data bits only.
void check_pin_ops(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst,
                   const std::vector<ModelOp>& model, bool prefix) {
  const Shape shape = tb.shape_of(inst);
  const int width = shape_macro_width(shape);
  const Bits mask = Bits::ones(width);
  const Bits data_mask = Bits::ones(shape_data_width(shape));
  const bool transparent = run.result.at(inst).transparent;
  const std::vector<PinOp> pins = march_test_ops(tb, inst);

  const size_t count = std::min(model.size(), pins.size());
  for (size_t k = 0; k < count; ++k) {
    const ModelOp& want = model[k];
    const PinOp& seen = pins[k];
    const uint64_t cycle = run.s + want.offset;
    const bool same = seen.cycle == cycle && seen.we == want.we && seen.spare == want.spare &&
                      seen.addr == want.addr;
    if (!same) {
      ctx.fail("inst %d op %zu (pass %d bg %d instr %d op %d): expected %s, seen %s", inst, k,
               want.pass, want.bg, want.instr, want.op,
               op_text(cycle, want.we, want.spare, want.addr).c_str(),
               op_text(seen.cycle, seen.we, seen.spare, seen.addr).c_str());
      return;
    }
    const bool data_seen = want.we || shape == Shape::A || shape == Shape::B;
    const Bits& compared = want.we && transparent ? data_mask : mask;
    if (data_seen && shape != Shape::D && (seen.wdata & compared) != (want.data & compared)) {
      ctx.fail("inst %d op %zu %s: wdata %s, expected %s", inst, k,
               op_text(cycle, want.we, want.spare, want.addr).c_str(),
               (seen.wdata & compared).to_hex(width).c_str(),
               (want.data & compared).to_hex(width).c_str());
      return;
    }
    if (want.we && (seen.wmask & mask) != compared) {
      ctx.fail("inst %d op %zu %s: wmask %s is not %s", inst, k,
               op_text(cycle, want.we, want.spare, want.addr).c_str(),
               (seen.wmask & mask).to_hex(width).c_str(),
               transparent ? "the data bits" : "every bit");
      return;
    }
  }
  if (prefix && pins.size() <= model.size()) return;
  ctx.check(model.size() == pins.size(), "inst %d: %zu test ops at the pins, model has %zu%s",
            inst, pins.size(), model.size(),
            pins.size() > model.size()
                ? (", first extra " + op_text(pins[count].cycle, pins[count].we,
                                              pins[count].spare, pins[count].addr)).c_str()
                : "");
}

}  // namespace

void march_check_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  check_pin_ops(tb, ctx, run, inst, visible_ops(tb.shape_of(inst), run.result.at(inst)), false);
}

void march_check_gaps(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, uint64_t max_idle) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const std::vector<ModelOp> model = visible_ops(shape, run.result.at(inst));
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  if (model.size() != pins.size()) return;
  const bool built_in =
      run.plan.prog == reg::PROG_MARCH_CP || run.plan.prog == reg::PROG_TWO_PORT;

  // transparent lanes: the bubbles inside an element, and for the built-in
  // program every gap, as the model has them
  if (run.result.at(inst).transparent) {
    uint64_t worst = 0;
    for (size_t k = 1; k < pins.size(); ++k) {
      const ModelOp& last = model[k - 1];
      const ModelOp& next = model[k];
      const uint64_t idle = pins[k].cycle - pins[k - 1].cycle - 1;
      const uint64_t model_idle = next.offset - last.offset - 1;
      const bool same_element =
          last.predict == next.predict && last.bg == next.bg && last.instr == next.instr;
      if (same_element || built_in) {
        if (!ctx.check(idle == model_idle,
                       "inst %d: %llu idle cycles before cycle %llu (%s pass, bg %d instr %d op "
                       "%d), model %llu",
                       inst, static_cast<unsigned long long>(idle),
                       static_cast<unsigned long long>(pins[k].cycle),
                       next.predict ? "prediction" : "test", next.bg, next.instr, next.op,
                       static_cast<unsigned long long>(model_idle)))
          return;
      }
      if (!same_element) worst = std::max(worst, idle);
    }
    if (built_in)
      ctx.check(worst <= max_idle, "inst %d: %llu idle cycles between elements, limit %llu", inst,
                static_cast<unsigned long long>(worst), static_cast<unsigned long long>(max_idle));
    return;
  }
  // the two-port program has no LOOP, so only END lies between the passes
  const uint64_t pass_idle = run.plan.prog == reg::PROG_TWO_PORT ? 1 : 2;

  uint64_t worst = 0;
  for (size_t k = 1; k < pins.size(); ++k) {
    const ModelOp& last = model[k - 1];
    const ModelOp& next = model[k];
    // a concurrent read and its write share one slot (march_check_pins checks the cycles)
    if (last.concurrent && pins[k].cycle == pins[k - 1].cycle) continue;
    const uint64_t idle = pins[k].cycle - pins[k - 1].cycle - 1;
    const bool same_element = last.pass == next.pass && last.bg == next.bg &&
                              last.instr == next.instr;
    if (same_element) {
      if (!ctx.check(idle == 0, "inst %d: %llu idle cycles inside an element before cycle %llu",
                     inst, static_cast<unsigned long long>(idle),
                     static_cast<unsigned long long>(pins[k].cycle)))
        return;
      continue;
    }
    worst = std::max(worst, idle);
    if (built_in) {
      const uint64_t rule = next.pass != last.pass ? pass_idle : next.bg != last.bg ? 1 : 0;
      if (!ctx.check(idle == rule, "inst %d: %llu idle cycles between elements %d and %d "
                     "(pass %d bg %d to pass %d bg %d) before cycle %llu, expected %llu",
                     inst, static_cast<unsigned long long>(idle), last.instr, next.instr,
                     last.pass, last.bg, next.pass, next.bg,
                     static_cast<unsigned long long>(pins[k].cycle),
                     static_cast<unsigned long long>(rule)))
        return;
    }
  }
  if (built_in)
    ctx.check(worst <= max_idle, "inst %d: %llu idle cycles between elements, limit %llu", inst,
              static_cast<unsigned long long>(worst), static_cast<unsigned long long>(max_idle));
}

void march_check_march_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const std::vector<PinOp> pins = march_test_ops(tb, inst);

  std::map<std::pair<bool, uint32_t>, int> per_word;
  for (const PinOp& op : pins) ++per_word[{op.spare, op.addr}];
  uint64_t words = 0;
  for (const PassGeom& pass : lane_passes(shape, run.plan.topo[static_cast<int>(shape)]))
    words += pass.words;
  const int per_word_ops = 14 * run.plan.bg_count;
  bool exact = per_word.size() == words;
  for (const auto& entry : per_word) exact &= entry.second == per_word_ops;
  ctx.check(exact, "inst %d: not %d ops on each of %llu words at the pins", inst, per_word_ops,
            static_cast<unsigned long long>(words));

  // r, w, r on one address in three consecutive cycles: once per word in M1 to M4
  uint64_t triples = 0;
  for (size_t k = 2; k < pins.size(); ++k) {
    const PinOp& first = pins[k - 2];
    const PinOp& middle = pins[k - 1];
    const PinOp& last = pins[k];
    if (!first.we && middle.we && !last.we && middle.cycle == first.cycle + 1 &&
        last.cycle == first.cycle + 2 && first.addr == middle.addr && middle.addr == last.addr &&
        first.spare == middle.spare && middle.spare == last.spare)
      ++triples;
  }
  ctx.check(triples == 4 * words * run.plan.bg_count,
            "inst %d: %llu read-write-read triples at the pins, expected %llu", inst,
            static_cast<unsigned long long>(triples),
            static_cast<unsigned long long>(4 * words * run.plan.bg_count));
}

void march_check_two_port_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const std::vector<PinOp> pins = march_test_ops(tb, inst);

  // a read followed by a write in the same cycle is a concurrent pair (shape C)
  std::map<std::pair<bool, uint32_t>, int> per_word;
  uint64_t concurrent = 0;
  uint64_t self_reads = 0;
  for (size_t k = 0; k < pins.size(); ++k) {
    const PinOp& op = pins[k];
    const bool paired = !op.we && k + 1 < pins.size() && pins[k + 1].we &&
                        pins[k + 1].cycle == op.cycle;
    if (paired) {
      ++concurrent;
      if (pins[k + 1].addr == op.addr) ++self_reads;
      continue;
    }
    ++per_word[{op.spare, op.addr}];
  }

  uint64_t words = 0;
  uint64_t expected_concurrent = 0;
  for (const PassGeom& pass : lane_passes(shape, run.plan.topo[static_cast<int>(shape)])) {
    words += pass.words;
    // elements 1 to 8 carry a concurrent read with every write but the last
    if (shape == Shape::C) expected_concurrent += 8 * (pass.words - 1);
  }
  bool exact = per_word.size() == words;
  for (const auto& entry : per_word) exact &= entry.second == 18;
  ctx.check(exact, "inst %d: not 18 ops on each of %llu words at the pins", inst,
            static_cast<unsigned long long>(words));
  ctx.check(concurrent == expected_concurrent,
            "inst %d: %llu concurrent reads at the pins, expected %llu", inst,
            static_cast<unsigned long long>(concurrent),
            static_cast<unsigned long long>(expected_concurrent));
  ctx.check(self_reads == 0, "inst %d: %llu concurrent reads of the word being written", inst,
            static_cast<unsigned long long>(self_reads));
}

void march_check_fails(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  uint64_t inst_fail = 0;
  uint64_t spare_fail = 0;
  uint64_t sig_fail = 0;
  for (const auto& entry : run.result) {
    if (entry.second.inst_fail()) inst_fail |= 1ull << entry.first;
    if (entry.second.spare_fail()) spare_fail |= 1ull << entry.first;
  }
  for (const auto& entry : run.signature)
    if (entry.second != run.exp_sig.at(entry.first)) sig_fail |= 1ull << entry.first;
  inst_fail |= sig_fail;

  // a ROM never fails a read, only its signature compare at e + 4
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    std::vector<uint64_t> expected;
    auto found = run.result.find(inst);
    if (found != run.result.end())
      for (const ModelFail& fail : found->second.fails)
        expected.push_back(run.s + fail.dyn_offset());
    if ((sig_fail >> inst) & 1u) expected.push_back(run.end_cycle + kSigDynDelay);
    const std::vector<uint64_t>& seen = tb.dyn_fail_cycles(inst);
    if (seen != expected) {
      size_t first = 0;
      while (first < seen.size() && first < expected.size() && seen[first] == expected[first])
        ++first;
      std::string detail;
      if (first < expected.size() && found != run.result.end() &&
          first < found->second.fails.size()) {
        const ModelFail& fail = found->second.fails[first];
        detail = " (first missing: pass " + std::to_string(fail.pass) + " bg " +
                 std::to_string(fail.bg) + " instr " + std::to_string(fail.instr) + " op " +
                 std::to_string(fail.op) + " addr " + std::to_string(fail.addr) + ")";
      } else if (first < expected.size()) {
        detail = " (first missing: signature compare, end cycle " +
                 std::to_string(run.end_cycle) + ")";
      }
      ctx.fail("inst %d dyn_fail cycles %s, model %s, s = %llu%s", inst,
               march_cycles_text(seen).c_str(), march_cycles_text(expected).c_str(),
               static_cast<unsigned long long>(run.s), detail.c_str());
    }
  }

  for (const auto& entry : run.signature) {
    const uint64_t sig = march_read_sig(tb, ctx, entry.first);
    ctx.check(sig == entry.second, "inst %d: SIG 0x%016llx, model 0x%016llx (EXP_SIG 0x%016llx)",
              entry.first, static_cast<unsigned long long>(sig),
              static_cast<unsigned long long>(entry.second),
              static_cast<unsigned long long>(run.exp_sig.at(entry.first)));
  }

  const uint64_t seen_inst = apb_read_ok(tb, ctx, reg::INST_FAIL_LO) |
                             (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::INST_FAIL_HI)) << 32);
  const uint64_t seen_spare = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO) |
                              (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI)) << 32);
  ctx.check(seen_inst == inst_fail, "INST_FAIL 0x%llx, model 0x%llx",
            static_cast<unsigned long long>(seen_inst), static_cast<unsigned long long>(inst_fail));
  ctx.check(seen_spare == spare_fail, "SPARE_FAIL 0x%llx, model 0x%llx",
            static_cast<unsigned long long>(seen_spare),
            static_cast<unsigned long long>(spare_fail));

  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
  ctx.check(((status & reg::ST_FAIL) != 0) == (inst_fail != 0), "STATUS 0x%08x, FAIL expected %d",
            status, inst_fail != 0);
  ctx.check(((status & reg::ST_SPARE_FAIL) != 0) == (spare_fail != 0),
            "STATUS 0x%08x, SPARE_FAIL expected %d", status, spare_fail != 0);
  ctx.check((status & (reg::ST_DONE | reg::ST_BUSY)) == reg::ST_DONE,
            "STATUS 0x%08x after the run", status);
  ctx.check(tb.fail() == (inst_fail != 0), "mbist_fail %d, model %d", tb.fail(), inst_fail != 0);

  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL);
  const uint32_t group_done = apb_read_ok(tb, ctx, reg::GROUP_DONE);
  const uint32_t group_bit = 1u << run.plan.group;
  ctx.check(group_fail == (inst_fail ? group_bit : 0u), "GROUP_FAIL 0x%04x", group_fail);
  ctx.check(group_done == group_bit, "GROUP_DONE 0x%04x", group_done);

  if (!run.plan.transparent) return;
  const uint32_t group_error = apb_read_ok(tb, ctx, reg::GROUP_ERROR);
  const uint32_t group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED);
  ctx.check(group_error == 0 && group_aborted == 0, "GROUP_ERROR 0x%04x GROUP_ABORTED 0x%04x",
            group_error, group_aborted);
  ctx.check((status & (reg::ST_ERROR | reg::ST_ABORTED)) == 0, "STATUS 0x%08x, ERROR or ABORTED set",
            status);
}

void march_check_done(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  uint64_t end = 0;
  for (const auto& entry : run.result) end = std::max(end, entry.second.end_offset);
  const uint64_t expected = run.s + end + kDoneDelay;
  bool ra_work = false;
  for (const auto& entry : run.result) {
    if (ra_final_work(tb.shape_of(entry.first), entry.second)) tb.mark_ra_dirty(entry.first);
    ra_work = ra_work || tb.ra_dirty(entry.first);
  }
  const uint64_t latest = expected + (ra_work ? kRaFinalMax : 0);
  ctx.check(tb.done_rise_cycle() >= expected && tb.done_rise_cycle() <= latest,
            "mbist_done rose in cycle %llu, expected %llu to %llu (s %llu, Cmax %llu, frozen %zu)",
            static_cast<unsigned long long>(tb.done_rise_cycle()),
            static_cast<unsigned long long>(expected), static_cast<unsigned long long>(latest),
            static_cast<unsigned long long>(run.s), static_cast<unsigned long long>(run.cmax),
            run.frozen.size());
}

void march_check(Tb& tb, TestCtx& ctx, const MarchRun& run, const MarchChecks& checks) {
  if (run.plan.transparent && march_rule_error(run)) {
    march_check_rule_error(tb, ctx, run);
    if (checks.contents) march_check_model_contents(tb, ctx, run);
    return;
  }
  for (int inst : run.plan.members) {
    const bool transparent = run.result.at(inst).transparent;
    if (checks.pins) march_check_pins(tb, ctx, run, inst);
    if (checks.gaps) march_check_gaps(tb, ctx, run, inst, 4);
    if (checks.march && run.plan.prog == reg::PROG_MARCH_CP && !transparent)
      march_check_march_pins(tb, ctx, run, inst);
    if (checks.march && run.plan.prog == reg::PROG_MARCH_CP && transparent)
      march_check_transparent_pins(tb, ctx, run, inst);
    if (checks.march && run.plan.prog == reg::PROG_TWO_PORT)
      march_check_two_port_pins(tb, ctx, run, inst);
  }
  if (checks.fails) march_check_fails(tb, ctx, run);
  if (checks.done) march_check_done(tb, ctx, run);
  if (!run.plan.transparent) return;
  if (checks.log) march_check_log(tb, ctx, run);
  if (checks.contents) march_check_model_contents(tb, ctx, run);
}

// ============================================================================
// Transparent runs
// ============================================================================
namespace {

// first differing cell of two macros, spare rows and spare I/O included
bool same_cells(TestCtx& ctx, int inst, const MacroModel& seen, const MacroModel& want,
                const char* what) {
  uint64_t differ = 0;
  int first_row = -1;
  int first_col = -1;
  for (int row = 0; row < seen.phys_rows(); ++row)
    for (int col = 0; col < seen.phys_cols(); ++col)
      if (seen.cell(row, col) != want.cell(row, col)) {
        if (differ++ == 0) {
          first_row = row;
          first_col = col;
        }
      }
  return ctx.check(differ == 0, "inst %d: %llu cells differ from %s, first at row %d column %d "
                   "(I/O %d, column position %d)", inst, static_cast<unsigned long long>(differ),
                   what, first_row, first_col, first_col / std::max(1, seen.mux()),
                   first_col % std::max(1, seen.mux()));
}

}  // namespace

const LaneResult* march_rule_error(const MarchRun& run) {
  const LaneResult* first = nullptr;
  for (const auto& entry : run.result)
    if (entry.second.rule_error && (!first || entry.second.error_offset < first->error_offset))
      first = &entry.second;
  return first;
}

void march_check_transparent_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  const uint64_t words = 1ull << (run.plan.topo[static_cast<int>(shape)].row_bits +
                                  shape_full_col_bits(shape));
  const uint64_t backgrounds = static_cast<uint64_t>(run.plan.bg_count);

  // 9 prediction reads, then 9 reads and 4 writes, per word and background
  std::map<uint32_t, int> per_word;
  bool spare = false;
  for (const PinOp& op : pins) {
    ++per_word[op.addr];
    spare |= op.spare;
  }
  bool exact = per_word.size() == words && !spare;
  for (const auto& entry : per_word) exact &= entry.second == static_cast<int>(22 * backgrounds);
  ctx.check(exact, "inst %d: not %llu main-array ops on each of %llu words at the pins", inst,
            static_cast<unsigned long long>(22 * backgrounds),
            static_cast<unsigned long long>(words));

  // the prediction pass writes nothing, and the test pass starts with a read
  const uint64_t reads = 9 * words * backgrounds + 1;
  size_t first_write = 0;
  while (first_write < pins.size() && !pins[first_write].we) ++first_write;
  ctx.check(first_write == reads, "inst %d: first write is op %zu at the pins, expected op %llu",
            inst, first_write, static_cast<unsigned long long>(reads));

  // r, bubble, w, r on one word, and never a write right after a read of its word
  uint64_t triples = 0;
  uint64_t tight = 0;
  for (size_t k = 1; k < pins.size(); ++k) {
    const PinOp& last = pins[k - 1];
    const PinOp& next = pins[k];
    if (!last.we && next.we && next.addr == last.addr && next.cycle == last.cycle + 1) ++tight;
    if (k + 1 >= pins.size()) continue;
    const PinOp& after = pins[k + 1];
    if (!last.we && next.we && !after.we && next.cycle == last.cycle + 2 &&
        after.cycle == last.cycle + 3 && last.addr == next.addr && next.addr == after.addr)
      ++triples;
  }
  ctx.check(triples == 4 * words * backgrounds,
            "inst %d: %llu read-bubble-write-read sequences at the pins, expected %llu", inst,
            static_cast<unsigned long long>(triples),
            static_cast<unsigned long long>(4 * words * backgrounds));
  ctx.check(tight == 0, "inst %d: %llu writes in the cycle after a read of their word", inst,
            static_cast<unsigned long long>(tight));
}

void march_check_rule_error(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  const LaneResult* broken = march_rule_error(run);
  if (!ctx.check(broken != nullptr, "no lane of the model breaks a rule")) return;
  const uint64_t error = run.s + broken->error_offset;

  // every lane stops as on an abort at the first break
  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    std::vector<ModelOp> model = visible_ops(shape, run.result.at(inst));
    size_t needed = 0;
    while (needed < model.size() && run.s + model[needed].offset < error) ++needed;
    size_t allowed = needed;
    while (allowed < model.size() && run.s + model[allowed].offset < error + 3) ++allowed;
    model.resize(allowed);
    const size_t seen = march_test_ops(tb, inst).size();
    ctx.check(seen >= needed && seen <= allowed,
              "inst %d: %zu test ops at the pins, %zu before the rule break in cycle %llu and %zu "
              "before cycle %llu", inst, seen, needed, static_cast<unsigned long long>(error),
              allowed, static_cast<unsigned long long>(error + 3));
    check_pin_ops(tb, ctx, run, inst, model, true);
    ctx.check(tb.dyn_fail_cycles(inst).empty(), "inst %d: dyn_fail in cycles %s after a rule break",
              inst, march_cycles_text(tb.dyn_fail_cycles(inst)).c_str());
  }

  // the group is done in error, neither failed nor aborted
  const uint32_t group_bit = 1u << run.plan.group;
  const uint32_t group_done = apb_read_ok(tb, ctx, reg::GROUP_DONE);
  const uint32_t group_error = apb_read_ok(tb, ctx, reg::GROUP_ERROR);
  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL);
  const uint32_t group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED);
  ctx.check(group_done == group_bit && group_error == group_bit && group_fail == 0 &&
                group_aborted == 0,
            "GROUP_DONE 0x%04x GROUP_ERROR 0x%04x GROUP_FAIL 0x%04x GROUP_ABORTED 0x%04x after a "
            "rule break of group %d", group_done, group_error, group_fail, group_aborted,
            run.plan.group);
  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
  ctx.check((status & (reg::ST_DONE | reg::ST_BUSY | reg::ST_ERROR | reg::ST_FAIL |
                       reg::ST_ABORTED)) == (reg::ST_DONE | reg::ST_ERROR),
            "STATUS 0x%08x after a rule break", status);
  const uint64_t inst_fail = apb_read_ok(tb, ctx, reg::INST_FAIL_LO) |
                             (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::INST_FAIL_HI)) << 32);
  ctx.check(inst_fail == 0 && !tb.fail(), "INST_FAIL 0x%llx mbist_fail %d after a rule break",
            static_cast<unsigned long long>(inst_fail), tb.fail());

  const uint64_t done = tb.done_rise_cycle();
  ctx.check(done > error && done <= error + 16,
            "mbist_done rose in cycle %llu, rule %d broken by instruction %d in cycle %llu", 
            static_cast<unsigned long long>(done), broken->rule, broken->error_instr,
            static_cast<unsigned long long>(error));
}

void march_model_records(const MarchRun& run, std::vector<LogRecord>& out) {
  for (const auto& entry : run.result) {
    for (const ModelFail& fail : entry.second.fails) {
      LogRecord record;
      record.inst = entry.first;
      record.ctrl = run.plan.ctrl;
      record.pass = fail.pass;
      record.bg = fail.bg;
      record.instr = fail.instr;
      record.op = fail.op;
      record.addr = fail.addr;
      record.bits = fail.failing_bits;
      record.read_cycle = run.s + fail.offset;
      record.cycle = run.s + fail.dyn_offset();
      out.push_back(record);
    }
  }
  for (const auto& entry : run.signature) {
    const uint64_t expected = run.exp_sig.at(entry.first);
    if (entry.second != expected)
      out.push_back(signature_record(entry.first, run.plan.ctrl, entry.second, expected,
                                     run.end_cycle));
  }
}

void march_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  const uint32_t mode = apb_read_ok(tb, ctx, SMB_LOG_MODE, "LOG_MODE") & 3u;
  if (mode != static_cast<uint32_t>(LogMode::Count)) {
    ctx.note("log check left out, LOG_MODE %u", mode);
    return;
  }

  std::vector<LogRecord> fails;
  march_model_records(run, fails);

  LogConfig cfg;
  cfg.diag_inst = static_cast<int>(apb_read_ok(tb, ctx, SMB_DIAG_INST, "DIAG_INST") & 0x3Fu);
  const LogOutcome outcome = fail_tree(fails, cfg);
  const uint32_t status = log_status(tb, ctx);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(SMB_LST_COUNT(status) == outcome.logged.size(), "LOG_STATUS 0x%08x, %zu records expected",
            status, outcome.logged.size());
  ctx.check(overflow == outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            static_cast<unsigned long long>(outcome.overflow));
  if (outcome.logged.empty() || SMB_LST_COUNT(status) == 0) return;
  log_check_records(ctx, "oldest log", {log_read_entry(tb, ctx)}, {outcome.logged.front()});
}

bool march_check_model_contents(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  bool same = true;
  for (int inst : run.plan.members) {
    if (tb.shape_of(inst) == Shape::D) continue;
    const auto found = run.after.find(inst);
    if (!ctx.check(found != run.after.end(), "inst %d: no model macro after the run", inst))
      return false;
    same &= same_cells(ctx, inst, tb.mem(inst), found->second, "the model after the run");
  }
  return same;
}

bool march_check_contents(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  bool same = true;
  for (int inst : run.plan.members) {
    if (tb.shape_of(inst) == Shape::D) continue;
    const auto found = run.before.find(inst);
    if (!ctx.check(found != run.before.end(), "inst %d: no contents from the invoke", inst))
      return false;
    same &= same_cells(ctx, inst, tb.mem(inst), found->second, "the contents at the invoke");
  }
  return same;
}

// ============================================================================
// ECC-aware test
// ============================================================================
EccRegs march_read_ecc(Tb& tb, TestCtx& ctx, int inst) {
  EccRegs regs;
  regs.count = apb_read_ok(tb, ctx, reg::ecc_count(inst), "ECC_COUNT");
  regs.capture = apb_read_ok(tb, ctx, reg::ecc_capture(inst), "ECC_CAPTURE");
  regs.syndrome = apb_read_ok(tb, ctx, reg::ecc_syndrome(inst), "ECC_SYNDROME");
  regs.tolerated = apb_read_ok(tb, ctx, reg::ecc_tolerated(inst), "ECC_TOLERATED");
  return regs;
}

EccRegs march_model_ecc(const EccResult& result) {
  EccRegs regs;
  regs.count = result.count_word();
  regs.capture = result.capture_word();
  regs.syndrome = result.syndrome_word();
  regs.tolerated = result.tolerated_word();
  return regs;
}

void march_check_ecc(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const Shape shape = tb.shape_of(inst);
    const bool coded = ecc_code_words(shape) > 0;
    EccRegs want;
    // counts and capture belong to the invoke, the table outlives it
    if (coded) want.tolerated = static_cast<uint32_t>(tb.ecc_table(inst).count());
    const auto found = run.result.find(inst);
    if (coded && found != run.result.end() && found->second.ecc.active) {
      want = march_model_ecc(found->second.ecc);
      ctx.check(tb.ecc_table(inst) == found->second.ecc.table,
                "inst %d: harness table %s, lane result %s", inst,
                ecc_table_text(tb.ecc_table(inst)).c_str(),
                ecc_table_text(found->second.ecc.table).c_str());
    }
    const EccRegs seen = march_read_ecc(tb, ctx, inst);
    ctx.check(seen.count == want.count && seen.capture == want.capture &&
                  seen.syndrome == want.syndrome && seen.tolerated == want.tolerated,
              "inst %d: ECC_COUNT 0x%08x ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x ECC_TOLERATED %u, "
              "model 0x%08x 0x%08x 0x%04x %u", inst, seen.count, seen.capture, seen.syndrome,
              seen.tolerated, want.count, want.capture, want.syndrome, want.tolerated);
  }
}

// ============================================================================
// ROM signature
// ============================================================================
uint64_t march_golden_signature(const LaneCfg& cfg, uint64_t init_seed) {
  return rom_expected_signature(run_lane(cfg, nullptr), init_seed);
}

uint64_t march_rom_signature(const LaneResult& lane, const MacroModel& mem, uint64_t base_cycle) {
  MacroModel copy = mem;
  return misr_signature(rom_reads(lane, copy, {}, base_cycle));
}

void march_write_exp_sig(Tb& tb, TestCtx& ctx, int inst, uint64_t value) {
  const int rom = inst - tb.first_of(Shape::D);
  apb_write_ok(tb, ctx, static_cast<uint16_t>(SMB_EXP_SIG_LO(rom)), static_cast<uint32_t>(value),
               "EXP_SIG_LO");
  apb_write_ok(tb, ctx, static_cast<uint16_t>(SMB_EXP_SIG_HI(rom)),
               static_cast<uint32_t>(value >> 32), "EXP_SIG_HI");
}

uint64_t march_read_sig(Tb& tb, TestCtx& ctx, int inst) {
  const int rom = inst - tb.first_of(Shape::D);
  return apb_read_ok(tb, ctx, static_cast<uint16_t>(SMB_SIG_LO(rom)), "SIG_LO") |
         (static_cast<uint64_t>(apb_read_ok(tb, ctx, static_cast<uint16_t>(SMB_SIG_HI(rom)), "SIG_HI"))
          << 32);
}
