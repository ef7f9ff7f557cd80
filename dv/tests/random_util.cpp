// ============================================================================
// random_util.cpp : constrained-random runs checked against the models
// ============================================================================
#include "random_util.h"

#include <algorithm>
#include <numeric>
#include <set>
#include <sstream>

#include "march_util.h"

namespace {

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};

uint64_t pick(std::mt19937_64& random, uint64_t low, uint64_t high) {
  return low + random() % (high - low + 1);
}

bool chance(std::mt19937_64& random, double p) {
  return static_cast<double>(random() % 1000000) < p * 1000000.0;
}

std::vector<ModelOp> visible_ops(Shape shape, const LaneResult& result) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : result.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

std::string op_text(uint64_t cycle, bool we, bool spare, uint32_t addr) {
  return std::string(we ? "w" : "r") + (spare ? " spare" : "") + " @" + std::to_string(addr) +
         " cycle " + std::to_string(cycle);
}

std::string cycles_text(const std::vector<uint64_t>& cycles, size_t limit = 10) {
  std::string text;
  for (size_t k = 0; k < cycles.size() && k < limit; ++k)
    text += (k ? "," : "") + std::to_string(cycles[k]);
  if (cycles.size() > limit) text += ",... (" + std::to_string(cycles.size()) + ")";
  return text.empty() ? "none" : text;
}

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace

// ============================================================================
// Random configuration
// ============================================================================
Topo random_topo(std::mt19937_64& random, Shape shape, int max_row_bits) {
  Topo topo = default_topo(shape);
  topo.row_bits = static_cast<int>(pick(random, 1, std::min(max_row_bits, shape_full_row_bits(shape))));
  topo.twist = random() & 1;
  topo.mirror = random() & 1;
  topo.scr_row = random() & 1;
  topo.scr_col = random() & 1;
  return topo;
}

uint32_t random_element(std::mt19937_64& random, bool mark, bool read_first) {
  const uint32_t nops = chance(random, 0.5) ? static_cast<uint32_t>(pick(random, 1, 3))
                                            : static_cast<uint32_t>(pick(random, 1, 8));
  uint32_t word = 0;
  word |= static_cast<uint32_t>(mark) << 28;
  word |= static_cast<uint32_t>(random() & 3) << 26;
  word |= static_cast<uint32_t>(random() & 1) << 25;
  word |= (nops - 1) << 22;
  word |= static_cast<uint32_t>(random() & 0xFFFF) & ((1u << (2 * nops)) - 1);
  if (read_first) word &= ~1u;
  return word;
}

std::vector<uint32_t> random_program(std::mt19937_64& random, const RandomProgramRules& rules) {
  const int length = static_cast<int>(pick(random, rules.min_instr, rules.max_instr));
  const bool with_end = chance(random, rules.end_chance);
  const int body = std::max(1, length - (with_end ? 1 : 0) - 2 * rules.waits);

  std::vector<uint32_t> words;
  for (int k = 0; k < body; ++k) {
    const bool mark = chance(random, 0.25);
    const uint64_t roll = random() % 100;
    if (roll < 55 || k == 0)
      words.push_back(random_element(random, mark, false));
    else if (roll < 78)
      words.push_back(encode_loop(mark));
    else
      words.push_back(encode_pause(static_cast<uint32_t>(pick(random, 1, 40)), mark));
  }

  // each WAIT is followed by an element that starts with a read, so every
  // lane shows its first op after the release, the ROM lane included
  for (int w = 0; w < rules.waits; ++w) {
    size_t at = static_cast<size_t>(random() % (words.size() + 1));
    while (at > 0 && decode_instr(words[at - 1]).kind == InstrKind::Wait) --at;
    const uint32_t pair[2] = {encode_wait(chance(random, 0.2)),
                              random_element(random, false, true)};
    words.insert(words.begin() + static_cast<long>(at), pair, pair + 2);
  }
  // kinds 5 to 7 act as END
  if (with_end) words.push_back(static_cast<uint32_t>(pick(random, 4, 7)) << 29);
  return words;
}

void random_backgrounds(std::mt19937_64& random, RandomGroup& group) {
  group.bg_count = static_cast<int>(pick(random, 1, kMaxBg));
  for (int k = 0; k < kMaxBg; ++k) group.bg_kind[k] = static_cast<int>(random() % 5);
  if (chance(random, 0.3)) group.bg_kind[random() % group.bg_count] = 4;
  group.seed = chance(random, 0.2) ? 0u : static_cast<uint32_t>(random());
}

std::vector<int> random_members(const Tb& tb, std::mt19937_64& random,
                                   const std::vector<int>& free_insts, int max_shapes) {
  std::vector<Shape> shapes;
  for (Shape shape : kShapes)
    for (int inst : free_insts)
      if (tb.shape_of(inst) == shape) {
        shapes.push_back(shape);
        break;
      }
  std::shuffle(shapes.begin(), shapes.end(), random);
  const size_t count = std::min<size_t>(shapes.size(), pick(random, 1, max_shapes));

  std::vector<int> members;
  for (size_t k = 0; k < count; ++k) {
    std::vector<int> pool;
    for (int inst : free_insts)
      if (tb.shape_of(inst) == shapes[k]) pool.push_back(inst);
    std::shuffle(pool.begin(), pool.end(), random);
    const size_t take = pick(random, 1, pool.size());
    members.insert(members.end(), pool.begin(), pool.begin() + static_cast<long>(take));
  }
  std::sort(members.begin(), members.end());
  return members;
}

// ============================================================================
// Model views
// ============================================================================
LaneCfg random_lane_cfg(const RandomConfig& config, const RandomGroup& group, Shape shape) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = config.topo[static_cast<int>(shape)];
  cfg.bg_count = group.bg_count;
  for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = group.bg_kind[k];
  cfg.seed = group.seed;
  if (group.prog == reg::PROG_MARCH_CP)
    cfg.program = march_cp_program();
  else if (group.prog == reg::PROG_ROM_READ)
    cfg.program = rom_read_program();
  else
    cfg.program = group.ucode;
  return cfg;
}

std::vector<Shape> random_group_shapes(const Tb& tb, const RandomGroup& group) {
  std::vector<Shape> shapes;
  for (Shape shape : kShapes)
    for (int inst : group.members)
      if (tb.shape_of(inst) == shape) {
        shapes.push_back(shape);
        break;
      }
  return shapes;
}

bool random_group_exact(const Tb& tb, const RandomConfig& config, const RandomGroup& group) {
  for (Shape shape : random_group_shapes(tb, group))
    if (!fetch_exact(random_lane_cfg(config, group, shape))) return false;
  return true;
}

uint64_t random_group_cmax(const Tb& tb, const RandomConfig& config, const RandomGroup& group) {
  uint64_t cmax = 0;
  for (Shape shape : random_group_shapes(tb, group))
    cmax = std::max(cmax, lane_cost(random_lane_cfg(config, group, shape)));
  return cmax;
}

void random_pick_program(const Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                     RandomGroup& group, RandomProgramRules rules) {
  group.prog = reg::PROG_USER;
  std::vector<uint32_t> fallback;
  for (int attempt = 0; attempt < 60; ++attempt) {
    group.ucode = random_program(random, rules);
    if (random_group_cmax(tb, config, group) > rules.max_cost) continue;
    if (!rules.want_exact || random_group_exact(tb, config, group)) return;
    if (fallback.empty()) fallback = group.ucode;
  }
  if (!fallback.empty()) {
    group.ucode = fallback;
    return;
  }
  // nothing fitted the cost cap: one short element, with the WAITs asked for
  group.ucode = {random_element(random, false, false)};
  for (int w = 0; w < rules.waits; ++w) {
    group.ucode.push_back(encode_wait());
    group.ucode.push_back(encode_element(AddrOrder::ColumnFast, false, parse_ops("r0")));
  }
  group.ucode.push_back(encode_end());
}

// ============================================================================
// Faults
// ============================================================================
Fault random_fault(std::mt19937_64& random, const MacroModel& mem, const Topo& programmed,
                      std::string* text) {
  const std::vector<PassGeom> passes = lane_passes(mem.shape(), programmed);
  const PassGeom& main = passes.back();
  const bool has_spare_row = passes.size() > 1;
  const bool has_spare_io = mem.spare_io() > 0;

  // region: main data bits, a spare row or a spare I/O column
  int region = 0;
  const uint64_t roll = random() % 100;
  if (roll < 25 && has_spare_row) region = 1;
  else if (roll < 50 && has_spare_io) region = 2;
  const bool spare = region == 1;
  const PassGeom& pass = spare ? passes.front() : main;
  const uint32_t addr = static_cast<uint32_t>(random() % pass.words);
  const int bit = region == 2 ? mem.data_w() + static_cast<int>(random() % mem.spare_io())
                              : static_cast<int>(random() % mem.macro_w());
  const int prow = mem.prow_of(addr, spare);
  const int pcol = mem.pcol_of(addr, bit);

  // neighbours: along the row inside the I/O block, or the other row of the pair
  const int mux = mem.mux();
  const int along = (pcol + 1) % mux != 0 ? pcol + 1 : pcol - 1;
  int across_row = prow ^ 1;
  int across_col = pcol;
  if (prow >= mem.rows() && mem.spare_rows() < 2) {
    across_row = prow;
    across_col = along;
  }

  Fault fault;
  fault.prow = prow;
  fault.pcol = pcol;
  fault.value = static_cast<int>(random() & 1);
  const bool row_pair = random() & 1;
  fault.prow2 = row_pair ? across_row : prow;
  fault.pcol2 = row_pair ? across_col : along;

  std::ostringstream where;
  where << (region == 0 ? "main" : region == 1 ? "spare row" : "spare I/O") << " word " << addr
        << " bit " << bit;

  std::ostringstream out;
  switch (random() % 9) {
    case 0:
      fault.kind = Fault::StuckAt;
      out << "stuck-at-" << fault.value << " " << where.str();
      break;
    case 1:
      if (spare) {
        fault.kind = Fault::StuckAt;
        out << "stuck-at-" << fault.value << " " << where.str();
        break;
      }
      fault.kind = Fault::StuckWord;
      fault.addr = addr;
      for (int b = 0; b < mem.macro_w(); ++b) fault.word.set(b, random() & 1);
      out << "stuck word " << addr;
      break;
    case 2:
      fault.kind = Fault::BridgeAnd;
      out << "bridge AND " << where.str() << (row_pair ? " across rows" : " along the row");
      break;
    case 3:
      fault.kind = Fault::BridgeOr;
      out << "bridge OR " << where.str() << (row_pair ? " across rows" : " along the row");
      break;
    case 4:
      fault.kind = Fault::CouplingId;
      fault.transition = static_cast<int>(random() % 3) - 1;
      out << "coupling idempotent edge " << fault.transition << " to " << fault.value << " "
          << where.str();
      break;
    case 5:
      fault.kind = Fault::CouplingIn;
      out << "coupling inversion edge " << fault.value << " " << where.str();
      break;
    case 6: {
      if (spare) {
        fault.kind = Fault::Retention;
        fault.hold_cycles = pick(random, 16, 600);
        out << "retention " << fault.hold_cycles << " to " << fault.value << " " << where.str();
        break;
      }
      const uint32_t rows = 1u << programmed.row_bits;
      fault.kind = Fault::RowDecode;
      fault.row = static_cast<int>(addr >> main.col_bits);
      fault.row2 = static_cast<int>((fault.row + pick(random, 1, rows - 1)) % rows);
      out << "row decode " << fault.row << " to " << fault.row2;
      break;
    }
    case 7:
      fault.kind = Fault::ColDecode;
      fault.col = static_cast<int>(addr % static_cast<uint32_t>(mux));
      fault.col2 = static_cast<int>((fault.col + pick(random, 1, mux - 1)) % mux);
      out << "column decode " << fault.col << " to " << fault.col2;
      break;
    default:
      fault.kind = Fault::Retention;
      fault.hold_cycles = pick(random, 16, 600);
      out << "retention " << fault.hold_cycles << " to " << fault.value << " " << where.str();
      break;
  }
  if (text) *text = out.str();
  return fault;
}

// ============================================================================
// Trials
// ============================================================================
std::mt19937_64 random_trial_random(const TestCtx& ctx, uint64_t salt, int trial) {
  std::seed_seq seq{ctx.seed, salt, static_cast<uint64_t>(trial)};
  return std::mt19937_64(seq);
}

std::vector<int> random_every_instance(const Tb& tb) {
  std::vector<int> list(static_cast<size_t>(tb.num_inst()));
  std::iota(list.begin(), list.end(), 0);
  return list;
}

void random_layout(Tb& tb, std::mt19937_64& random, RandomConfig& config, int max_row_bits) {
  for (Shape shape : kShapes) {
    Topo& topo = config.topo[static_cast<int>(shape)];
    topo = random_topo(random, shape, max_row_bits);
    const bool rebuild = random() & 1;
    for (int k = 0; k < tb.num_of(shape); ++k) {
      const int inst = tb.first_of(shape) + k;
      if (rebuild) {
        Topo macro = default_topo(shape);
        macro.twist = topo.twist;
        macro.mirror = topo.mirror;
        macro.scr_row = topo.scr_row;
        macro.scr_col = topo.scr_col;
        tb.mem(inst) = MacroModel(shape, macro, random());
      }
      tb.mem(inst).clear_faults();
    }
  }
}

RandomGroup random_group(const Tb& tb, std::mt19937_64& random, int group, int ctrl,
                        const std::vector<int>& pool, int max_shapes) {
  RandomGroup plan;
  plan.group = group;
  plan.ctrl = ctrl;
  plan.members = random_members(tb, random, pool, max_shapes);
  for (size_t k = 0; k < plan.members.size(); ++k)
    plan.weights.push_back(static_cast<uint32_t>(pick(random, 1, 40)));
  random_backgrounds(random, plan);
  return plan;
}

void random_program_kind(const Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                            RandomGroup& group) {
  const uint64_t roll = random() % 4;
  if (roll == 0) {
    group.prog = reg::PROG_MARCH_CP;
    group.bg_count = std::min(group.bg_count, 3);
  } else if (roll == 1) {
    group.prog = reg::PROG_ROM_READ;
  } else {
    RandomProgramRules rules;
    rules.want_exact = random() & 1;
    rules.max_cost = 12000;
    random_pick_program(tb, random, config, group, rules);
  }
}

RandomConfig random_config(Tb& tb, std::mt19937_64& random, int min_groups, int max_groups,
                          int max_shapes) {
  RandomConfig config;
  random_layout(tb, random, config, 4);
  std::vector<int> ctrls = {0, 1, 2, 3};
  std::shuffle(ctrls.begin(), ctrls.end(), random);
  std::vector<int> numbers(16);
  std::iota(numbers.begin(), numbers.end(), 0);
  std::shuffle(numbers.begin(), numbers.end(), random);

  std::vector<int> pool = random_every_instance(tb);
  const int wanted = static_cast<int>(pick(random, min_groups, max_groups));
  for (int k = 0; k < wanted && !pool.empty(); ++k) {
    config.groups.push_back(random_group(tb, random, numbers[k], ctrls[k], pool, max_shapes));
    for (int inst : config.groups.back().members)
      pool.erase(std::find(pool.begin(), pool.end(), inst));
    random_program_kind(tb, random, config, config.groups.back());
  }
  if (random() % 4 == 0) config.empty_groups.push_back(numbers[15]);
  return config;
}

std::vector<std::string> random_add_faults(Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                                       double share) {
  std::vector<std::string> placed;
  for (const RandomGroup& group : config.groups)
    for (int inst : group.members) {
      if (!chance(random, share)) continue;
      MacroModel& mem = tb.mem(inst);
      std::string text;
      mem.add_fault(random_fault(random, mem, config.topo[static_cast<int>(mem.shape())], &text));
      placed.push_back("inst " + std::to_string(inst) + ": " + text);
    }
  return placed;
}

// ============================================================================
// Text
// ============================================================================
std::string random_program_text(const std::vector<uint32_t>& words) {
  std::string text;
  for (size_t k = 0; k < words.size(); ++k)
    text += (k ? "; " : "") + instr_text(decode_instr(words[k]));
  return text;
}

std::string random_config_text(const Tb& tb, const RandomConfig& config) {
  std::ostringstream text;
  text << "TOPO";
  for (Shape shape : kShapes) {
    const Topo& t = config.topo[static_cast<int>(shape)];
    text << " " << shape_name(shape) << ":r" << t.row_bits << (t.twist ? "T" : "")
         << (t.mirror ? "M" : "") << (t.scr_row ? "R" : "") << (t.scr_col ? "C" : "");
  }
  for (const RandomGroup& group : config.groups) {
    text << " | group " << group.group << " ctrl " << group.ctrl << " prog " << group.prog
         << " bg " << group.bg_count << " [";
    for (int k = 0; k < group.bg_count; ++k) text << group.bg_kind[k];
    text << "] seed 0x" << std::hex << group.seed << std::dec << " members";
    for (int inst : group.members) text << " " << inst << shape_name(tb.shape_of(inst));
    if (group.prog == reg::PROG_USER) text << " program {" << random_program_text(group.ucode) << "}";
  }
  return text.str();
}

void random_report(const Tb& tb, TestCtx& ctx, int trial, const RandomConfig& config,
               const std::vector<std::string>& faults) {
  std::string text;
  for (const std::string& fault : faults) text += " [" + fault + "]";
  ctx.note("trial %d: %s%s", trial, random_config_text(tb, config).c_str(), text.c_str());
}

// ============================================================================
// Programming
// ============================================================================
void trial_program(Tb& tb, TestCtx& ctx, const RandomConfig& config, bool sparse) {
  for (Shape shape : kShapes) {
    const Topo& topo = config.topo[static_cast<int>(shape)];
    if (!sparse || reg::topo_value(topo) != reg::topo_value(default_topo(shape)))
      apb_write_ok(tb, ctx, reg::topo(static_cast<int>(shape)), reg::topo_value(topo));
  }

  std::vector<uint32_t> inst_cfg(static_cast<size_t>(tb.num_inst()), 0u);
  uint32_t enable = 0;
  for (const RandomGroup& group : config.groups) {
    for (size_t k = 0; k < group.members.size(); ++k)
      inst_cfg[group.members[k]] = reg::inst_cfg_value(true, group.group, group.weights[k]);
    enable |= 1u << group.group;
    apb_write_ok(tb, ctx, reg::group_cfg(group.group), reg::group_cfg_value(group.ctrl, group.prog));
  }
  for (int group : config.empty_groups) enable |= 1u << group;
  for (int inst = 0; inst < tb.num_inst(); ++inst)
    if (!sparse || inst_cfg[inst] != 0) apb_write_ok(tb, ctx, reg::inst_cfg(inst), inst_cfg[inst]);
  if (!sparse || enable != 0) apb_write_ok(tb, ctx, reg::GROUP_ENABLE, enable);
  if (!sparse || config.budget != 0xFFFF) apb_write_ok(tb, ctx, reg::BUDGET, config.budget);

  for (const RandomGroup& group : config.groups) {
    uint32_t bg_list = 0;
    for (int k = 0; k < kMaxBg; ++k) bg_list |= static_cast<uint32_t>(group.bg_kind[k] & 7) << (4 * k);
    if (!sparse || group.bg_count != 1)
      apb_write_ok(tb, ctx, reg::bg_count(group.ctrl), static_cast<uint32_t>(group.bg_count));
    if (!sparse || group.seed != 1) apb_write_ok(tb, ctx, reg::lfsr_seed(group.ctrl), group.seed);
    if (!sparse || bg_list != 0) apb_write_ok(tb, ctx, reg::bg_list(group.ctrl), bg_list);
    if (group.prog != reg::PROG_USER) continue;
    std::vector<uint32_t> words = group.ucode;
    words.resize(kUcodeDepth, 0u);
    for (int k = 0; k < kUcodeDepth; ++k)
      if (!sparse || words[k] != 0) apb_write_ok(tb, ctx, reg::ucode(group.ctrl, k), words[k]);
  }

  for (const RandomGroup& group : config.groups)
    for (int inst : group.members) {
      if (tb.shape_of(inst) != Shape::D) continue;
      const uint64_t exp_sig = march_golden_signature(random_lane_cfg(config, group, Shape::D),
                                                      tb.mem(inst).init_seed());
      if (!sparse || exp_sig != 0) march_write_exp_sig(tb, ctx, inst, exp_sig);
    }
}

std::vector<PinOp> random_test_ops(const Tb& tb, int inst) {
  std::vector<PinOp> ops;
  for (const PinOp& op : tb.pin_ops(inst))
    if (!op.func) ops.push_back(op);
  return ops;
}

// ============================================================================
// Run
// ============================================================================
RandomRun::RandomRun(Tb& tb_ref, TestCtx& ctx_ref, const RandomConfig& config_ref)
    : tb(tb_ref), ctx(ctx_ref), config(config_ref), state(config_ref.groups.size()) {}

uint64_t RandomRun::invoke() {
  for (size_t g = 0; g < config.groups.size(); ++g) {
    const RandomGroup& group = config.groups[g];
    RandomGroupState& st = state[g];
    st = RandomGroupState();
    for (int inst : group.members) st.before.emplace(inst, tb.mem(inst));
    for (Shape shape : random_group_shapes(tb, group)) {
      const LaneCfg cfg = random_lane_cfg(config, group, shape);
      const LaneResult plain = run_lane(cfg, nullptr);
      st.cmax = std::max(st.cmax, plain.cost);
      st.executed += plain.steps.size();
      // a WAIT lasts until the release, so such a program has no fixed timing
      bool waits = false;
      for (const ModelStep& step : plain.steps) waits = waits || step.kind == InstrKind::Wait;
      st.exact = st.exact && !waits && fetch_exact(cfg);
      st.plain[static_cast<int>(shape)] = plain;
    }
    for (int inst : group.members)
      if (tb.shape_of(inst) == Shape::D)
        st.exp_sig[inst] = march_golden_signature(random_lane_cfg(config, group, Shape::D),
                                                  st.before.at(inst).init_seed());
  }

  tb.clear_monitors();
  paused_.clear();
  paused_base_ = tb.cycle();
  seen_ops_.assign(static_cast<size_t>(tb.num_inst()), 0);
  releases.clear();
  refused_releases = 0;

  tb.apb_start(true, reg::CMD, reg::CMD_INVOKE);
  while (tb.apb_busy()) step();
  ctx.check(!tb.apb_last_err(), "INVOKE refused");
  invoke_edge = tb.apb_last_ready_cycle() - 1;
  return invoke_edge;
}

void RandomRun::detect_starts() {
  for (size_t g = 0; g < config.groups.size(); ++g) {
    RandomGroupState& st = state[g];
    for (int inst : config.groups[g].members) {
      const std::vector<PinOp>& ops = tb.pin_ops(inst);
      size_t& seen = seen_ops_[inst];
      if (st.started) {
        seen = ops.size();
        continue;
      }
      for (; seen < ops.size(); ++seen) {
        if (ops[seen].func) continue;
        const Shape shape = tb.shape_of(inst);
        const std::vector<ModelOp> visible = visible_ops(shape, st.plain.at(static_cast<int>(shape)));
        if (visible.empty() || ops[seen].cycle < visible.front().offset) break;
        const uint64_t s = ops[seen].cycle - visible.front().offset;
        st.s = st.started ? std::min(st.s, s) : s;
        st.started = true;
        break;
      }
    }
  }
}

void RandomRun::service_apb() {
  if (in_flight_ && !tb.apb_busy()) {
    in_flight_ = false;
    const uint64_t ready = tb.apb_last_ready_cycle();
    const uint64_t edge = ready - 1;
    const bool err = tb.apb_last_err();
    if (flight_.release) {
      // the write acts at the edge after its grant cycle and PREADY follows in the next cycle
      const uint64_t grant = ready - 2;
      const bool paused = (paused_at(grant) >> flight_.ctrl) & 1u;
      ctx.check(err == !paused,
                "RELEASE of controller %d granted in cycle %llu with mbist_paused %d: %s",
                flight_.ctrl, ull(grant), paused, err ? "refused" : "accepted");
      if (err) {
        ++refused_releases;
      } else {
        // earliest arrival among lanes that still have work
        uint64_t arrival = ~0ull;
        for (size_t g = 0; g < config.groups.size(); ++g) {
          if (config.groups[g].ctrl != flight_.ctrl || !state[g].started) continue;
          for (int inst : config.groups[g].members) {
            const Shape shape = tb.shape_of(inst);
            const size_t total =
                visible_ops(shape, state[g].plain.at(static_cast<int>(shape))).size();
            size_t count = 0;
            uint64_t last = state[g].s;
            for (const PinOp& op : tb.pin_ops(inst))
              if (!op.func && op.cycle < edge) {
                ++count;
                last = op.cycle + 1;
              }
            if (count < total) arrival = std::min(arrival, last);
          }
        }
        releases.push_back({flight_.ctrl, edge, arrival == ~0ull ? edge : arrival, true});
      }
    } else {
      ctx.check(!err, "HOLD write of 0x%x refused", flight_.value);
      for (int c = 0; c < NUM_CTRL; ++c) reg_events_[c].push_back({edge, ((flight_.value >> c) & 1u) != 0});
    }
  }
  if (!in_flight_ && !queue_.empty() && !tb.apb_busy()) {
    flight_ = queue_.front();
    queue_.erase(queue_.begin());
    tb.apb_start(true, flight_.release ? reg::CMD : reg::HOLD, flight_.value);
    in_flight_ = true;
  }
}

void RandomRun::step() {
  service_apb();
  tb.tick();
  paused_.resize(tb.cycle() - paused_base_, 0u);
  paused_.back() = tb.paused();
  detect_starts();
}

void RandomRun::run_cycles(uint64_t cycles) {
  for (uint64_t k = 0; k < cycles; ++k) step();
}

uint64_t RandomRun::watchdog() const {
  uint64_t longest = 0;
  for (const RandomGroupState& st : state)
    longest = std::max(longest, st.cmax + 8 * st.executed);
  return longest + 20000;
}

bool RandomRun::run_until_done(uint64_t max_cycles) {
  const uint64_t limit = tb.cycle() + max_cycles;
  while (!(tb.done() && tb.done_rise_cycle() > invoke_edge) || !apb_idle()) {
    if (tb.cycle() >= limit) {
      ctx.fail("mbist_done did not rise within %llu cycles of the invoke", ull(max_cycles));
      return false;
    }
    step();
  }
  run_cycles(4);
  done_cycle = tb.done_rise_cycle();
  return true;
}

void RandomRun::set_pin_hold(int ctrl, bool on) {
  tb.set_hold(ctrl, on);
  pin_events_[ctrl].push_back({tb.cycle(), on});
}

void RandomRun::queue_hold_register(int ctrl, bool on) {
  hold_value_ = on ? (hold_value_ | (1u << ctrl)) : (hold_value_ & ~(1u << ctrl));
  queue_.push_back({false, ctrl, hold_value_});
}

void RandomRun::queue_release(int ctrl) { queue_.push_back({true, ctrl, reg::cmd_release(ctrl)}); }

bool RandomRun::hold_at(int ctrl, uint64_t cycle) const {
  bool pin = false;
  bool soft = false;
  for (const Event& event : pin_events_[ctrl])
    if (event.cycle <= cycle) pin = event.on;
  for (const Event& event : reg_events_[ctrl])
    if (event.cycle <= cycle) soft = event.on;
  return pin || soft;
}

unsigned RandomRun::paused_at(uint64_t cycle) const {
  if (cycle < paused_base_ || cycle - paused_base_ >= paused_.size()) return 0;
  return paused_[cycle - paused_base_];
}

uint64_t RandomRun::last_test_op(int inst, uint64_t before) const {
  uint64_t last = ~0ull;
  for (const PinOp& op : tb.pin_ops(inst))
    if (!op.func && op.cycle < before) last = op.cycle;
  return last;
}

uint64_t RandomRun::frozen_count(int ctrl, uint64_t from, uint64_t to) const {
  uint64_t count = 0;
  for (uint64_t n = from; n < to; ++n)
    if (n >= 2 && hold_at(ctrl, n - 2)) ++count;
  return count;
}

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
void RandomRun::check_group(size_t index, uint64_t* expected_done, uint64_t* done_low,
                        uint64_t* done_high, bool* exact) {
  const RandomGroup& group = config.groups[index];
  RandomGroupState& st = state[index];
  *expected_done = 0;
  *done_low = 0;
  *done_high = ~0ull;
  *exact = false;
  bool ra_work = false;

  size_t visible_total = 0;
  for (const auto& entry : st.plain)
    visible_total += visible_ops(static_cast<Shape>(entry.first), entry.second).size();
  // A group with only ROM writes shows nothing at the pins, so only the start
  // window bounds its done.
  if (!st.started) {
    ctx.check(visible_total == 0, "group %d: no test op at the pins of any member", group.group);
    for (int inst : group.members) {
      ctx.check(tb.dyn_fail_cycles(inst).empty(), "inst %d: dyn_fail without a visible op", inst);
      if (tb.shape_of(inst) == Shape::D)
        st.signature[inst] =
            march_rom_signature(st.plain.at(static_cast<int>(Shape::D)), st.before.at(inst), 0);
    }
    *done_high = invoke_edge + tb.num_inst() + 16 + 2 * (config.groups.size() - 1) + st.cmax +
                 kDoneDelay + (st.exact ? 0 : 8 * st.executed);
    return;
  }

  // s from every member, as late frozen cycles only delay a lane
  for (int inst : group.members) {
    const Shape shape = tb.shape_of(inst);
    const std::vector<ModelOp> visible = visible_ops(shape, st.plain.at(static_cast<int>(shape)));
    const std::vector<PinOp> pins = random_test_ops(tb, inst);
    if (!visible.empty() && !pins.empty() && pins.front().cycle >= visible.front().offset)
      st.s = std::min(st.s, pins.front().cycle - visible.front().offset);
  }
  const uint64_t s = st.s;
  const uint64_t horizon = std::max(done_cycle, s);

  // frozen pin cycles of the controller, relative to s
  std::vector<uint64_t> frozen;
  for (uint64_t n = s; n < horizon; ++n)
    if (n >= 2 && hold_at(group.ctrl, n - 2)) frozen.push_back(n - s);
  const uint64_t held = frozen.size();

  uint64_t waits = 0;
  for (const RandomRelease& release : releases)
    if (release.ctrl == group.ctrl && release.accepted)
      waits += release.edge - std::min(release.edge, release.arrival) + kRandomReleaseMax;

  uint64_t end = 0;
  uint64_t group_fail = 0;
  for (int inst : group.members) {
    const Shape shape = tb.shape_of(inst);
    const int width = shape_macro_width(shape);
    const Bits mask = Bits::ones(width);
    LaneCfg cfg = random_lane_cfg(config, group, shape);
    cfg.base_cycle = s;
    const std::vector<ModelOp> plain = visible_ops(shape, st.plain.at(static_cast<int>(shape)));
    const std::vector<PinOp> pins = random_test_ops(tb, inst);

    // frozen cycles: from the holds when exact, from the pins otherwise
    std::vector<uint64_t> lane_frozen = frozen;
    if (!st.exact) {
      lane_frozen.clear();
      uint64_t delay = 0;
      const size_t count = std::min(plain.size(), pins.size());
      for (size_t k = 0; k < count; ++k) {
        const uint64_t at = pins[k].cycle - s;
        if (pins[k].cycle < s + plain[k].offset + delay) {
          ctx.fail("inst %d op %zu at cycle %llu, earlier than the model allows (%llu)", inst, k,
                   ull(pins[k].cycle), ull(s + plain[k].offset + delay));
          return;
        }
        const uint64_t grown = pins[k].cycle - s - plain[k].offset - delay;
        for (uint64_t j = grown; j > 0; --j) lane_frozen.push_back(at - j);
        delay += grown;
      }
      uint64_t held_before = 0;
      if (count > 0)
        for (uint64_t f : frozen)
          if (f < pins[count - 1].cycle - s) ++held_before;
      const uint64_t allowed = held_before + 8 * st.executed + waits;
      ctx.check(delay <= allowed,
                "inst %d: ops %llu cycles behind the unstalled model, limit %llu (held %llu, "
                "%llu instructions, waits %llu)",
                inst, ull(delay), ull(allowed), ull(held_before), ull(st.executed), ull(waits));
      for (uint64_t f : frozen)
        for (const PinOp& op : pins)
          if (op.cycle == s + f) {
            ctx.fail("inst %d: op at cycle %llu while the controller is frozen", inst,
                     ull(op.cycle));
            break;
          }
    }

    MacroModel mem = st.before.at(inst);
    const LaneResult result = run_lane(cfg, &mem, lane_frozen);
    const std::vector<ModelOp> model = visible_ops(shape, result);
    end = std::max(end, result.end_offset);
    if (ra_final_work(shape, result)) tb.mark_ra_dirty(inst);
    ra_work = ra_work || tb.ra_dirty(inst);

    // every op at the pins
    const size_t count = std::min(model.size(), pins.size());
    bool same_ops = true;
    for (size_t k = 0; k < count && same_ops; ++k) {
      const ModelOp& want = model[k];
      const PinOp& seen = pins[k];
      const uint64_t cycle = s + want.offset;
      if (seen.cycle != cycle || seen.we != want.we || seen.spare != want.spare ||
          seen.addr != want.addr) {
        ctx.fail("group %d inst %d op %zu (pass %d bg %d instr %d op %d): expected %s, seen %s",
                 group.group, inst, k, want.pass, want.bg, want.instr, want.op,
                 op_text(cycle, want.we, want.spare, want.addr).c_str(),
                 op_text(seen.cycle, seen.we, seen.spare, seen.addr).c_str());
        same_ops = false;
        break;
      }
      const bool data_seen = shape != Shape::D && (want.we || shape != Shape::C);
      if (data_seen && (seen.wdata & mask) != want.data) {
        ctx.fail("group %d inst %d op %zu %s: wdata %s, expected %s", group.group, inst, k,
                 op_text(cycle, want.we, want.spare, want.addr).c_str(),
                 (seen.wdata & mask).to_hex(width).c_str(), want.data.to_hex(width).c_str());
        same_ops = false;
      } else if (want.we && shape != Shape::D && (seen.wmask & mask) != mask) {
        ctx.fail("group %d inst %d op %zu %s: wmask %s is not every bit", group.group, inst, k,
                 op_text(cycle, want.we, want.spare, want.addr).c_str(),
                 (seen.wmask & mask).to_hex(width).c_str());
        same_ops = false;
      }
    }
    if (same_ops && model.size() != pins.size())
      ctx.fail("group %d inst %d: %zu test ops at the pins, model has %zu%s", group.group, inst,
               pins.size(), model.size(),
               pins.size() > model.size()
                   ? (", first extra " + op_text(pins[count].cycle, pins[count].we,
                                                 pins[count].spare, pins[count].addr)).c_str()
                   : "");

    if (shape == Shape::D) {
      st.signature[inst] = march_rom_signature(result, st.before.at(inst), s);
      continue;
    }

    // dyn_fail cycles
    std::vector<uint64_t> expected;
    for (const ModelFail& fail : result.fails) expected.push_back(s + fail.dyn_offset());
    const std::vector<uint64_t>& seen = tb.dyn_fail_cycles(inst);
    if (seen != expected) {
      size_t first = 0;
      while (first < seen.size() && first < expected.size() && seen[first] == expected[first])
        ++first;
      std::string detail;
      if (first < expected.size()) {
        const ModelFail& fail = result.fails[first];
        detail = " (first missing: pass " + std::to_string(fail.pass) + " bg " +
                 std::to_string(fail.bg) + " instr " + std::to_string(fail.instr) + " op " +
                 std::to_string(fail.op) + " addr " + std::to_string(fail.addr) + ")";
      }
      ctx.fail("group %d inst %d dyn_fail cycles %s, model %s, s = %llu%s", group.group, inst,
               cycles_text(seen).c_str(), cycles_text(expected).c_str(), ull(s), detail.c_str());
    }
    if (result.inst_fail()) group_fail = 1;
    if (result.inst_fail()) inst_fail_ |= 1ull << inst;
    if (result.spare_fail()) spare_fail_ |= 1ull << inst;
  }

  // ROM signature compare in e + 3, its dyn_fail in e + 4. A fetch stall after
  // the last op is not seen at the pins, so without exact timing e is only
  // bounded by the last op and by done in e + 8.
  for (const auto& entry : st.signature) {
    const int inst = entry.first;
    const bool mismatch = entry.second != st.exp_sig.at(inst);
    const std::vector<uint64_t>& seen = tb.dyn_fail_cycles(inst);
    const uint64_t earliest = s + end + kSigDynDelay;
    if (!mismatch) {
      ctx.check(seen.empty(), "group %d inst %d dyn_fail cycles %s with a good signature",
                group.group, inst, cycles_text(seen).c_str());
      continue;
    }
    group_fail = 1;
    inst_fail_ |= 1ull << inst;
    if (st.exact) {
      ctx.check(seen.size() == 1 && seen[0] == earliest,
                "group %d inst %d dyn_fail cycles %s, signature compare expects %llu, s = %llu",
                group.group, inst, cycles_text(seen).c_str(), ull(earliest), ull(s));
    } else {
      const uint64_t latest = done_cycle - (kDoneDelay - kSigDynDelay);
      ctx.check(seen.size() == 1 && seen[0] >= earliest && seen[0] <= latest,
                "group %d inst %d dyn_fail cycles %s, signature compare expects one in %llu..%llu",
                group.group, inst, cycles_text(seen).c_str(), ull(earliest), ull(latest));
    }
  }
  if (group_fail) group_fail_ |= 1u << group.group;

  // start and done
  if (st.exact) {
    ctx.check(s <= invoke_edge + tb.num_inst() + 16 + 2 * (config.groups.size() - 1),
              "group %d starts %llu cycles after the invoke edge", group.group,
              ull(s - invoke_edge));
    *expected_done = s + end + kDoneDelay;
    *done_low = *expected_done;
    *done_high = *expected_done + (ra_work ? kRaFinalMax : 0);
    *exact = !ra_work;
  } else {
    *done_low = s + st.cmax - 1 + kDoneDelay + held;
    *done_high = s + st.cmax + kDoneDelay + 8 * st.executed + held + waits +
                 (ra_work ? kRaFinalMax : 0);
  }
}

void RandomRun::check() {
  inst_fail_ = 0;
  spare_fail_ = 0;
  group_fail_ = 0;

  // nothing reaches instances outside the groups
  std::set<int> members;
  for (const RandomGroup& group : config.groups) members.insert(group.members.begin(), group.members.end());
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    if (members.count(inst)) continue;
    ctx.check(random_test_ops(tb, inst).empty(), "inst %d is in no group but saw %zu test ops", inst,
              random_test_ops(tb, inst).size());
    ctx.check(tb.dyn_fail_cycles(inst).empty(), "inst %d is in no group but saw dyn_fail", inst);
  }

  uint64_t exact_done = 0;
  uint64_t low = 0;
  uint64_t high = 0;
  bool all_exact = true;
  bool bounded = true;
  for (size_t g = 0; g < config.groups.size(); ++g) {
    uint64_t expected = 0;
    uint64_t group_low = 0;
    uint64_t group_high = 0;
    bool group_exact = false;
    check_group(g, &expected, &group_low, &group_high, &group_exact);
    all_exact = all_exact && group_exact && state[g].started;
    exact_done = std::max(exact_done, expected);
    low = std::max(low, group_low);
    high = std::max(high, group_high);
    bounded = bounded && group_high != ~0ull;
  }
  if (all_exact && exact_done > 0)
    ctx.check(done_cycle == exact_done, "mbist_done rose in cycle %llu, model %llu",
              ull(done_cycle), ull(exact_done));
  else if (bounded && high > 0)
    ctx.check(done_cycle >= low && done_cycle <= high,
              "mbist_done rose in cycle %llu, outside %llu..%llu", ull(done_cycle), ull(low),
              ull(high));

  // no op of a paused controller, and every release answered within the limit
  for (const RandomGroup& group : config.groups)
    for (int inst : group.members)
      for (const PinOp& op : random_test_ops(tb, inst))
        if ((paused_at(op.cycle) >> group.ctrl) & 1u) {
          ctx.fail("inst %d: op at cycle %llu with mbist_paused[%d] high", inst, ull(op.cycle),
                   group.ctrl);
          break;
        }
  for (size_t g = 0; g < config.groups.size(); ++g) {
    const RandomGroup& group = config.groups[g];
    for (int inst : group.members) {
      const Shape shape = tb.shape_of(inst);
      const LaneResult& plain = state[g].plain.at(static_cast<int>(shape));
      const std::vector<ModelOp> model = visible_ops(shape, plain);
      const std::vector<PinOp> pins = random_test_ops(tb, inst);
      if (pins.size() != model.size()) continue;
      for (const ModelStep& step : plain.steps) {
        if (step.kind != InstrKind::Wait) continue;
        size_t next = 0;
        while (next < model.size() && model[next].offset < step.start) ++next;
        if (next == model.size()) continue;
        const uint64_t after = next > 0 ? pins[next - 1].cycle : invoke_edge;
        bool released = false;
        for (const RandomRelease& release : releases)
          released = released || (release.ctrl == group.ctrl && release.edge > after &&
                                  release.edge <= pins[next].cycle);
        if (!ctx.check(released, "inst %d: op in cycle %llu follows the WAIT of pass %d "
                       "instruction %d with no accepted release since cycle %llu", inst,
                       ull(pins[next].cycle), step.pass, step.instr, ull(after)))
          break;
      }
    }
  }
  for (const RandomRelease& release : releases) {
    for (size_t g = 0; g < config.groups.size(); ++g) {
      if (config.groups[g].ctrl != release.ctrl) continue;
      for (int inst : config.groups[g].members) {
        const Shape shape = tb.shape_of(inst);
        const size_t total = visible_ops(shape, state[g].plain.at(static_cast<int>(shape))).size();
        size_t before = 0;
        uint64_t next = ~0ull;
        for (const PinOp& op : random_test_ops(tb, inst)) {
          if (op.cycle < release.edge) ++before;
          else if (next == ~0ull) next = op.cycle;
        }
        if (before >= total) continue;
        ctx.check(next <= release.edge + kRandomReleaseMax,
                  "inst %d: first op after the release edge %llu is in cycle %llu", inst,
                  ull(release.edge), next == ~0ull ? 0ull : ull(next));
      }
    }
  }

  // registers
  uint32_t enabled = 0;
  uint32_t started = 0;
  for (size_t g = 0; g < config.groups.size(); ++g) {
    enabled |= 1u << config.groups[g].group;
    started |= 1u << config.groups[g].group;
  }
  for (int group : config.empty_groups) enabled |= 1u << group;

  const uint64_t seen_inst = apb_read_ok(tb, ctx, reg::INST_FAIL_LO) |
                             (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::INST_FAIL_HI)) << 32);
  const uint64_t seen_spare = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO) |
                              (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI)) << 32);
  ctx.check(seen_inst == inst_fail_, "INST_FAIL 0x%llx, model 0x%llx", ull(seen_inst),
            ull(inst_fail_));
  ctx.check(seen_spare == spare_fail_, "SPARE_FAIL 0x%llx, model 0x%llx", ull(seen_spare),
            ull(spare_fail_));
  for (const RandomGroupState& st : state)
    for (const auto& entry : st.signature) {
      const uint64_t sig = march_read_sig(tb, ctx, entry.first);
      ctx.check(sig == entry.second, "inst %d: SIG 0x%016llx, model 0x%016llx (EXP_SIG 0x%016llx)",
                entry.first, ull(sig), ull(entry.second), ull(st.exp_sig.at(entry.first)));
    }
  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL);
  const uint32_t group_done = apb_read_ok(tb, ctx, reg::GROUP_DONE);
  const uint32_t group_started = apb_read_ok(tb, ctx, reg::GROUP_STARTED);
  const uint32_t group_error = apb_read_ok(tb, ctx, reg::GROUP_ERROR);
  const uint32_t group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED);
  ctx.check(group_fail == group_fail_, "GROUP_FAIL 0x%04x, model 0x%04x", group_fail, group_fail_);
  ctx.check(group_done == enabled, "GROUP_DONE 0x%04x, enabled 0x%04x", group_done, enabled);
  ctx.check((group_started & ~enabled) == 0 && (group_started & started) == started,
            "GROUP_STARTED 0x%04x, groups with members 0x%04x", group_started, started);
  ctx.check(group_error == 0 && group_aborted == 0, "GROUP_ERROR 0x%04x GROUP_ABORTED 0x%04x",
            group_error, group_aborted);

  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
  const uint32_t want = reg::ST_DONE | reg::ST_REPAIR_READY | (inst_fail_ ? reg::ST_FAIL : 0u) |
                        (spare_fail_ ? reg::ST_SPARE_FAIL : 0u);
  ctx.check(status == want, "STATUS 0x%08x after the run, expected 0x%08x", status, want);
  ctx.check(tb.fail() == (inst_fail_ != 0) && tb.done() && !tb.busy(),
            "pins after the run: fail %d done %d busy %d, model fail %d", tb.fail(), tb.done(),
            tb.busy(), inst_fail_ != 0);
}
