// ============================================================================
// sched_util.cpp : run setup and checks for scheduler tests
// ============================================================================
#include "sched_util.h"

#include <algorithm>
#include <cstdio>

#include "march_util.h"

// ============================================================================
// Run configuration
// ============================================================================
void RunConfig::add_group(int group, int ctrl, int prog) {
  group_enabled[group] = true;
  group_ctrl[group]    = ctrl;
  group_prog[group]    = prog;
}

void RunConfig::add_member(int inst, int group, uint32_t weight) {
  inst_group[inst]  = group;
  inst_weight[inst] = weight;
}

int shape_index(const Tb& tb, int inst) { return static_cast<int>(tb.shape_of(inst)); }

uint32_t group_weight(const RunConfig& config, int group) {
  uint32_t weight = 0;
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    if (config.inst_group[i] == group) weight += config.inst_weight[i];
  }
  return weight;
}

uint32_t group_members(const RunConfig& config, int group) {
  uint32_t mask = 0;
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    if (config.inst_group[i] == group) mask |= 1u << i;
  }
  return mask;
}

bool group_has_shape(const Tb& tb, const RunConfig& config, int group, int shape) {
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    if (config.inst_group[i] == group && shape_index(tb, static_cast<int>(i)) == shape) return true;
  }
  return false;
}

uint64_t group_cmax(const Tb& tb, const RunConfig& config, int group) {
  uint64_t cmax = 0;
  for (int shape = 0; shape < 4; ++shape) {
    if (!group_has_shape(tb, config, group, shape)) continue;
    uint64_t cost = 0;
    if (config.group_prog[group] == static_cast<int>(SMB_PROG_ROM_READ)) {
      cost = rom_read_lane_cost(shape, config.row_bits[shape]);
    } else {
      cost = march_cp_lane_cost(shape, config.row_bits[shape],
                                config.bg_count[config.group_ctrl[group]]);
    }
    cmax = std::max(cmax, cost);
  }
  return cmax;
}

LaneCfg rom_lane_cfg(const RunConfig& config, int group) {
  const int ctrl = config.group_ctrl[group];
  LaneCfg cfg;
  cfg.shape = Shape::D;
  cfg.topo = default_topo(Shape::D);
  cfg.topo.row_bits = config.row_bits[SMB_SHAPE_D];
  cfg.bg_count = config.bg_count[ctrl];
  for (int k = 0; k < kMaxBg; ++k)
    cfg.bg_kind[k] = static_cast<int>((config.bg_list[ctrl] >> (4 * k)) & 7u);
  cfg.seed = config.lfsr_seed[ctrl];
  const bool rom_read = config.group_prog[group] == static_cast<int>(SMB_PROG_ROM_READ);
  cfg.program = rom_read ? rom_read_program() : march_cp_program();
  return cfg;
}

std::vector<SchedGroup> sched_groups(const Tb& tb, const RunConfig& config) {
  std::vector<SchedGroup> groups(kSchedGroups);
  for (int g = 0; g < kSchedGroups; ++g) {
    groups[g].enabled     = config.group_enabled[g];
    groups[g].ctrl        = config.group_ctrl[g];
    groups[g].weight      = group_weight(config, g);
    groups[g].has_members = group_members(config, g) != 0;
    groups[g].duration    = group_cmax(tb, config, g) + kSchedDoneDelay - 1;
  }
  return groups;
}

// ============================================================================
// Programming
// ============================================================================
void program_run(Tb& tb, TestCtx& ctx, const RunConfig& config) {
  // topology: only ROW_BITS changes, COL_BITS is kept as read
  for (int shape = 0; shape < 4; ++shape) {
    const uint32_t topo = apb_read_ok(tb, ctx, SMB_TOPO(shape), "TOPO");
    apb_write_ok(tb, ctx, SMB_TOPO(shape), (topo & ~0xFu) | static_cast<uint32_t>(config.row_bits[shape]),
             "TOPO");
  }

  // controllers
  for (int c = 0; c < kSchedCtrls; ++c) {
    apb_write_ok(tb, ctx, SMB_BG_COUNT(c), static_cast<uint32_t>(config.bg_count[c]), "BG_COUNT");
    apb_write_ok(tb, ctx, SMB_BG_LIST(c), config.bg_list[c], "BG_LIST");
    apb_write_ok(tb, ctx, SMB_LFSR_SEED(c), config.lfsr_seed[c], "LFSR_SEED");
  }

  // groups and instances
  uint32_t enable = 0;
  for (int g = 0; g < kSchedGroups; ++g) {
    apb_write_ok(tb, ctx, SMB_GROUP_CFG(g), SMB_GCFG(config.group_ctrl[g], config.group_prog[g]),
             "GROUP_CFG");
    if (config.group_enabled[g]) enable |= 1u << g;
  }
  apb_write_ok(tb, ctx, SMB_GROUP_ENABLE, enable, "GROUP_ENABLE");
  for (int i = 0; i < tb.num_inst(); ++i) {
    const uint32_t value = config.inst_group[i] == kNoGroup
                               ? 0u
                               : SMB_ICFG(config.inst_group[i], config.inst_weight[i]);
    apb_write_ok(tb, ctx, SMB_INST_CFG(i), value, "INST_CFG");
  }
  apb_write_ok(tb, ctx, SMB_BUDGET, config.budget, "BUDGET");

  // EXP_SIG of the ROM members
  for (int i = 0; i < tb.num_inst(); ++i) {
    const int g = config.inst_group[i];
    if (g == kNoGroup || !config.group_enabled[g] || tb.shape_of(i) != Shape::D) continue;
    if (!ctx.check(config.group_prog[g] != static_cast<int>(SMB_PROG_USER),
                   "group %d: no EXP_SIG for ROM instance %d, the user program is not known here",
                   g, i))
      continue;
    march_write_exp_sig(tb, ctx, i, march_golden_signature(rom_lane_cfg(config, g),
                                                           tb.mem(i).init_seed()));
  }
}

uint64_t write_edge(Tb& tb, uint16_t addr, uint32_t value, bool* err) {
  tb.apb_start(true, addr, value);
  while (tb.apb_busy()) tb.tick();
  if (err != nullptr) *err = tb.apb_last_err();
  return tb.apb_last_ready_cycle() - 1;
}

uint64_t cmd_write(Tb& tb, uint32_t value, bool* err) { return write_edge(tb, SMB_CMD, value, err); }

// ============================================================================
// Run monitor
// ============================================================================
std::vector<uint16_t> default_polls() {
  return {SMB_STATUS, SMB_ACTIVE_WEIGHT, SMB_GROUP_STARTED, SMB_GROUP_DONE, SMB_ACTIVE_WEIGHT,
          SMB_GROUP_DONE};
}

RunMonitor::RunMonitor(Tb& tb, TestCtx& ctx, uint32_t budget)
    : tb_(tb), ctx_(ctx), budget_(budget), poll_addrs_(default_polls()) {}

void RunMonitor::collect() {
  Poll poll{flight_addr_, flight_issue_, tb_.cycle(), tb_.apb_last_rdata(), tb_.apb_last_err()};
  ctx_.check(!poll.err, "poll of 0x%04x refused at cycle %llu", poll.addr,
             static_cast<unsigned long long>(poll.complete));
  if (poll.addr == SMB_ACTIVE_WEIGHT) {
    max_active_ = std::max(max_active_, poll.value);
    ctx_.check(poll.value <= budget_, "ACTIVE_WEIGHT %u above BUDGET %u at cycle %llu", poll.value,
               budget_, static_cast<unsigned long long>(poll.complete));
  }
  polls_.push_back(poll);
  in_flight_ = false;
}

void RunMonitor::tick() {
  tb_.tick();
  if (tb_.fail()) ++fail_pin_cycles_;
}

void RunMonitor::step() {
  if (in_flight_ && !tb_.apb_busy()) collect();
  if (!in_flight_ && !poll_addrs_.empty()) {
    flight_addr_  = poll_addrs_[next_poll_];
    next_poll_    = (next_poll_ + 1) % poll_addrs_.size();
    flight_issue_ = tb_.cycle();
    tb_.apb_start(false, flight_addr_, 0);
    in_flight_ = true;
  }
  tick();
}

void RunMonitor::finish_poll() {
  while (in_flight_ && tb_.apb_busy()) tick();
  if (in_flight_) collect();
}

bool RunMonitor::run_until_done(uint64_t max_cycles) {
  const uint64_t limit = tb_.cycle() + max_cycles;
  while (!tb_.done()) {
    if (tb_.cycle() >= limit) {
      finish_poll();
      return false;
    }
    step();
  }
  finish_poll();
  return true;
}

void RunMonitor::run_cycles(uint64_t cycles) {
  const uint64_t limit = tb_.cycle() + cycles;
  while (tb_.cycle() < limit) step();
  finish_poll();
}

// ============================================================================
// Observation at the macro pins
// ============================================================================
std::vector<uint64_t> test_op_cycles(const Tb& tb, int inst) {
  std::vector<uint64_t> cycles;
  for (const PinOp& op : tb.pin_ops(inst)) {
    if (!op.func) cycles.push_back(op.cycle);
  }
  return cycles;
}

uint64_t first_test_op(const Tb& tb, int inst, uint64_t from) {
  for (const PinOp& op : tb.pin_ops(inst)) {
    if (!op.func && op.cycle >= from) return op.cycle;
  }
  return kSchedNever;
}

uint64_t last_test_op(const Tb& tb, int inst) {
  uint64_t last = kSchedNever;
  for (const PinOp& op : tb.pin_ops(inst)) {
    if (!op.func) last = op.cycle;
  }
  return last;
}

uint64_t count_test_ops(const Tb& tb, int inst, uint64_t from, uint64_t to) {
  uint64_t count = 0;
  for (const PinOp& op : tb.pin_ops(inst)) {
    if (!op.func && op.cycle >= from && op.cycle <= to) ++count;
  }
  return count;
}

uint64_t count_func_ops(const Tb& tb, int inst, uint64_t from) {
  uint64_t count = 0;
  for (const PinOp& op : tb.pin_ops(inst)) {
    if (op.func && op.cycle >= from) ++count;
  }
  return count;
}

std::vector<int> start_order(const std::vector<GroupObs>& seen) {
  std::vector<int> order;
  for (int g = 0; g < kSchedGroups; ++g) {
    if (seen[g].start != kSchedNever) order.push_back(g);
  }
  std::sort(order.begin(), order.end(),
            [&](int a, int b) { return seen[a].start < seen[b].start; });
  return order;
}

std::vector<GroupObs> observe_groups(const Tb& tb, TestCtx& ctx, const RunConfig& config) {
  std::vector<GroupObs> groups(kSchedGroups);
  std::vector<uint64_t> first(config.inst_group.size(), kSchedNever);

  // s is the earliest member start
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    const int g = config.inst_group[i];
    if (g == kNoGroup) continue;
    const int inst  = static_cast<int>(i);
    const int shape = shape_index(tb, inst);
    first[i] = first_test_op(tb, inst);
    const uint64_t last = last_test_op(tb, inst);
    if (first[i] == kSchedNever) continue;
    const uint64_t offset =
        first_pin_op_offset(shape, config.row_bits[shape], config.group_prog[g]);
    groups[g].start = std::min(groups[g].start, first[i] - offset);
    groups[g].last_op = groups[g].last_op == kSchedNever ? last : std::max(groups[g].last_op, last);
  }

  // every member starts with its lane
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    const int g = config.inst_group[i];
    if (g == kNoGroup || groups[g].start == kSchedNever) continue;
    const int inst  = static_cast<int>(i);
    const int shape = shape_index(tb, inst);
    const uint64_t expected =
        groups[g].start + first_pin_op_offset(shape, config.row_bits[shape], config.group_prog[g]);
    ctx.check(first[i] == expected,
              "group %d: instance %d first test op at cycle %llu, lanes start at s = %llu so "
              "expected %llu",
              g, inst, static_cast<unsigned long long>(first[i]),
              static_cast<unsigned long long>(groups[g].start),
              static_cast<unsigned long long>(expected));
  }
  return groups;
}

// ============================================================================
// Checks
// ============================================================================
std::string mask_text(uint32_t mask) {
  char text[16];
  std::snprintf(text, sizeof(text), "0x%04x", mask);
  return text;
}

void check_group_done_polls(TestCtx& ctx, const RunMonitor& monitor, int group,
                            uint64_t done_cycle, uint64_t bound_cycle) {
  for (const Poll& poll : monitor.polls()) {
    if (poll.addr != SMB_GROUP_DONE || poll.err) continue;
    const bool set = (poll.value >> group) & 1u;
    if (set) {
      ctx.check(poll.complete >= done_cycle,
                "group %d: GROUP_DONE read set at cycle %llu, before cycle %llu (s + Cmax + 7)",
                group, static_cast<unsigned long long>(poll.complete),
                static_cast<unsigned long long>(done_cycle));
    } else {
      ctx.check(poll.issue < bound_cycle,
                "group %d: GROUP_DONE still clear at cycle %llu, bound ends at cycle %llu", group,
                static_cast<unsigned long long>(poll.issue),
                static_cast<unsigned long long>(bound_cycle));
    }
  }
}

void check_pin_budget(const Tb& tb, TestCtx& ctx, const RunConfig& config, uint64_t window) {
  // per-cycle weight of instances with a test op in the trailing window
  uint64_t end = 0;
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    const uint64_t last = last_test_op(tb, static_cast<int>(i));
    if (last != kSchedNever) end = std::max(end, last + window + 1);
  }
  std::vector<uint32_t> weight(end + 1, 0);
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    if (config.inst_group[i] == kNoGroup) continue;
    std::vector<uint8_t> covered(end + 1, 0);
    for (uint64_t cycle : test_op_cycles(tb, static_cast<int>(i))) {
      for (uint64_t t = cycle; t < cycle + window && t <= end; ++t) covered[t] = 1;
    }
    for (uint64_t t = 0; t <= end; ++t) {
      if (covered[t]) weight[t] += config.inst_weight[i];
    }
  }
  for (uint64_t t = 0; t <= end; ++t) {
    if (weight[t] > config.budget) {
      ctx.check(false,
                "instances with test ops in the %llu cycles up to cycle %llu weigh %u, budget %u",
                static_cast<unsigned long long>(window), static_cast<unsigned long long>(t),
                weight[t], config.budget);
      return;
    }
  }
}

void check_built_in_run(Tb& tb, TestCtx& ctx, const RunConfig& config, const RunMonitor& monitor,
                        const RunExpect& expect) {
  const std::vector<SchedGroup> groups = sched_groups(tb, config);
  const SchedTiming timing = sched_default_timing(tb.num_inst());
  const SchedEnvelope model = sched_envelope(groups, config.budget, timing, 64, 1);
  const std::vector<GroupObs> seen = observe_groups(tb, ctx, config);

  // start order
  const std::vector<int> order = start_order(seen);
  std::string seen_text, model_text;
  for (int g : order) seen_text += " " + std::to_string(g);
  for (int g : model.early.order) model_text += " " + std::to_string(g);
  ctx.check(order == model.early.order, "start order at the pins [%s ] model [%s ]",
            seen_text.c_str(), model_text.c_str());
  for (size_t k = 1; k < order.size(); ++k) {
    ctx.check(seen[order[k]].start >= seen[order[k - 1]].start + kSchedAdmitGap,
              "groups %d and %d start %llu cycles apart, admission is one per %llu cycles",
              order[k - 1], order[k],
              static_cast<unsigned long long>(seen[order[k]].start - seen[order[k - 1]].start),
              static_cast<unsigned long long>(kSchedAdmitGap));
  }

  // A member of shape A or B with a main-array fail gives its RA slice a
  // fail cell, so its group's done may come up to kRaFinalMax cycles later.
  const uint64_t inst_fail = uint64_t(apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO")) |
                             (uint64_t(apb_read_ok(tb, ctx, SMB_INST_FAIL_HI, "INST_FAIL_HI")) << 32);
  std::vector<bool> ra_work(kSchedGroups, false);
  for (size_t i = 0; i < config.inst_group.size(); ++i) {
    const int inst = static_cast<int>(i);
    const Shape shape = tb.shape_of(inst);
    if (config.inst_group[i] == kNoGroup || (shape != Shape::A && shape != Shape::B)) continue;
    if ((inst_fail >> i) & 1u) tb.mark_ra_dirty(inst);
    if (tb.ra_dirty(inst)) ra_work[size_t(config.inst_group[i])] = true;
  }

  // start window, done and bound
  uint64_t run_done = 0;
  uint64_t run_done_latest = 0;
  for (int g : order) {
    const uint64_t s      = seen[g].start;
    const uint64_t offset = s - expect.invoke_edge;
    if (model.start_min[g] != kSchedNever) {
      ctx.check(offset >= model.start_min[g] && offset <= model.start_max[g],
                "group %d starts %llu cycles after the invoke edge, model window %llu..%llu", g,
                static_cast<unsigned long long>(offset),
                static_cast<unsigned long long>(model.start_min[g]),
                static_cast<unsigned long long>(model.start_max[g]));
    }
    const uint64_t cmax = group_cmax(tb, config, g);
    const uint64_t allowance = ra_work[size_t(g)] ? kRaFinalMax : 0;
    check_group_done_polls(ctx, monitor, g, s + cmax + kSchedDoneDelay - 1,
                           s + cmax + kSchedDoneDelay + allowance);
    run_done = std::max(run_done, s + cmax + kSchedDoneDelay - 1);
    run_done_latest = std::max(run_done_latest, s + cmax + kSchedDoneDelay - 1 + allowance);
    ctx.check(seen[g].last_op <= s + cmax - 2,
              "group %d: test op at cycle %llu, after its last operation cycle %llu", g,
              static_cast<unsigned long long>(seen[g].last_op),
              static_cast<unsigned long long>(s + cmax - 2));
  }
  if (!order.empty()) {
    ctx.check(tb.done_rise_cycle() >= run_done && tb.done_rise_cycle() <= run_done_latest,
              "mbist_done rose in cycle %llu, last group ends with done in cycle %llu to %llu",
              static_cast<unsigned long long>(tb.done_rise_cycle()),
              static_cast<unsigned long long>(run_done),
              static_cast<unsigned long long>(run_done_latest));
  }

  // banked groups never overlap on one controller
  for (size_t a = 0; a < order.size(); ++a) {
    for (size_t b = a + 1; b < order.size(); ++b) {
      const int first = order[a], second = order[b];
      if (config.group_ctrl[first] != config.group_ctrl[second]) continue;
      const uint64_t done_first =
          seen[first].start + group_cmax(tb, config, first) + kSchedDoneDelay - 1;
      ctx.check(seen[second].start > done_first,
                "controller %d: group %d starts at cycle %llu, group %d is done in cycle %llu",
                config.group_ctrl[first], second,
                static_cast<unsigned long long>(seen[second].start), first,
                static_cast<unsigned long long>(done_first));
    }
  }

  // the first start can always happen at invoke
  if (!order.empty()) {
    const uint64_t first = seen[order[0]].start;
    ctx.check(first <= expect.invoke_edge + tb.num_inst() + kSchedStartMax,
              "first group %d starts %llu cycles after the invoke edge, limit %llu", order[0],
              static_cast<unsigned long long>(first - expect.invoke_edge),
              static_cast<unsigned long long>(tb.num_inst() + kSchedStartMax));
  }

  // power at the pins
  check_pin_budget(tb, ctx, config, kSchedDoneDelay);

  // final status
  const uint32_t status  = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
  const uint32_t started = apb_read_ok(tb, ctx, SMB_GROUP_STARTED, "GROUP_STARTED");
  const uint32_t done    = apb_read_ok(tb, ctx, SMB_GROUP_DONE, "GROUP_DONE");
  const uint32_t error   = apb_read_ok(tb, ctx, SMB_GROUP_ERROR, "GROUP_ERROR");
  const uint32_t aborted = apb_read_ok(tb, ctx, SMB_GROUP_ABORTED, "GROUP_ABORTED");
  uint32_t model_started = 0;
  for (int g : model.early.order) model_started |= 1u << g;
  ctx.check(started == model_started, "GROUP_STARTED %s, model %s", mask_text(started).c_str(),
            mask_text(model_started).c_str());
  ctx.check((done & model_started) == model_started, "GROUP_DONE %s misses started groups %s",
            mask_text(done).c_str(), mask_text(model_started).c_str());
  ctx.check(error == model.early.error_mask, "GROUP_ERROR %s, model %s",
            mask_text(error).c_str(), mask_text(model.early.error_mask).c_str());
  ctx.check(aborted == 0, "GROUP_ABORTED %s in a run without abort", mask_text(aborted).c_str());
  ctx.check((status & SMB_ST_DONE) && !(status & SMB_ST_BUSY), "STATUS 0x%08x after done",
            status);
  ctx.check(((status & SMB_ST_ERROR) != 0) == (model.early.error_mask != 0),
            "STATUS.ERROR %u with group errors %s", (status >> 4) & 1u,
            mask_text(model.early.error_mask).c_str());
  ctx.check(!tb.busy(), "mbist_busy high after done");
  if (!expect.faults_expected) {
    const uint32_t group_fail = apb_read_ok(tb, ctx, SMB_GROUP_FAIL, "GROUP_FAIL");
    const uint32_t inst_fail  = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
    ctx.check(!(status & SMB_ST_FAIL) && group_fail == 0 && inst_fail == 0 &&
                  monitor.fail_pin_cycles() == 0,
              "run failed: STATUS 0x%08x GROUP_FAIL %s INST_FAIL 0x%08x", status,
              mask_text(group_fail).c_str(), inst_fail);
  }
}

uint64_t run_built_in(Tb& tb, TestCtx& ctx, const RunConfig& config, RunMonitor& monitor,
                      bool faults_expected, uint64_t max_cycles) {
  program_run(tb, ctx, config);
  tb.clear_monitors();

  bool err = false;
  const uint64_t edge = cmd_write(tb, SMB_CMD_INVOKE, &err);
  ctx.check(!err, "INVOKE refused");
  const bool done = monitor.run_until_done(max_cycles);
  ctx.check(done, "mbist_done not seen within %llu cycles of the invoke",
            static_cast<unsigned long long>(max_cycles));
  monitor.run_cycles(8);

  RunExpect expect;
  expect.faults_expected = faults_expected;
  expect.invoke_edge     = edge;
  check_built_in_run(tb, ctx, config, monitor, expect);
  return edge;
}
