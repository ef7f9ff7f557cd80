// ============================================================================
// tests_sched.cpp : banked, concurrent and power-limited scheduling
// ============================================================================
#include <algorithm>
#include <random>

#include "sched_util.h"

namespace {

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
std::vector<int> pin_start_order(const Tb& tb, TestCtx& ctx, const RunConfig& config,
                                 std::vector<GroupObs>* seen_out = nullptr) {
  const std::vector<GroupObs> seen = observe_groups(tb, ctx, config);
  const std::vector<int> order = start_order(seen);
  if (seen_out != nullptr) *seen_out = seen;
  return order;
}

std::string order_text(const std::vector<int>& order) {
  std::string text;
  for (int g : order) text += " " + std::to_string(g);
  return text;
}

// Every poll of GROUP_STARTED must leave the groups in `never` clear.
void check_never_started(TestCtx& ctx, const RunMonitor& monitor, uint32_t never) {
  for (const Poll& poll : monitor.polls()) {
    if (poll.addr != SMB_GROUP_STARTED || poll.err) continue;
    ctx.check((poll.value & never) == 0, "GROUP_STARTED %s at cycle %llu sets groups %s",
              mask_text(poll.value).c_str(), static_cast<unsigned long long>(poll.complete),
              mask_text(never).c_str());
  }
}

}  // namespace

// ============================================================================
// Banked groups on one controller
// ============================================================================
SMB_TEST(sched_banked_one_controller, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);

  RunConfig config(tb.num_inst());
  config.budget      = 200;
  config.row_bits[0] = 2;
  config.bg_count[0] = 2;
  config.bg_list[0]  = SMB_BG_ENTRY(0, SMB_BG_SOLID) | SMB_BG_ENTRY(1, SMB_BG_CHECKER);
  config.add_group(1, 0);
  config.add_member(a + 0, 1, 20);
  config.add_member(c + 0, 1, 10);
  config.add_group(4, 0);
  config.add_member(b + 0, 4, 30);
  config.add_group(6, 0);
  config.add_member(a + 1, 6, 15);
  config.add_member(b + 1, 6, 15);
  config.add_member(d + 0, 6, 5);
  config.add_group(11, 0, SMB_PROG_ROM_READ);
  config.add_member(d + 1, 11, 5);
  config.add_group(13, 0);
  config.add_member(c + 1, 13, 10);
  config.add_member(a + 2, 13, 10);

  // an instance outside every group keeps its functional path
  const int outside = a + 3;
  tb.func_traffic(1ull << outside, 0.3);

  RunMonitor monitor(tb, ctx, config.budget);
  run_built_in(tb, ctx, config, monitor);
  tb.func_traffic(0, 0.0);

  const std::vector<int> order = pin_start_order(tb, ctx, config);
  const std::vector<int> expected = {1, 4, 6, 11, 13};
  ctx.check(order == expected, "banked start order [%s ], expected [%s ]",
            order_text(order).c_str(), order_text(expected).c_str());

  ctx.check(first_test_op(tb, outside) == kSchedNever, "instance %d outside every group saw a test op",
            outside);
  ctx.check(count_func_ops(tb, outside, 0) > 0, "no functional op reached instance %d", outside);
  ctx.check(tb.func_mismatches() == 0, "%llu functional path mismatches",
            static_cast<unsigned long long>(tb.func_mismatches()));
}

// ============================================================================
// Concurrent groups on four controllers
// ============================================================================
SMB_TEST(sched_concurrent_controllers, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);

  RunConfig config(tb.num_inst());
  config.row_bits[0] = 2;
  config.bg_count[1] = 2;
  config.bg_list[1]  = SMB_BG_ENTRY(0, SMB_BG_ROW_STRIPE) | SMB_BG_ENTRY(1, SMB_BG_COL_STRIPE);
  config.add_group(0, 0);
  config.add_member(a + 0, 0, 10);
  config.add_member(b + 0, 0, 10);
  config.add_group(1, 1);
  config.add_member(a + 1, 1, 10);
  config.add_member(c + 0, 1, 5);
  config.add_group(2, 2);
  config.add_member(a + 2, 2, 10);
  config.add_member(d + 0, 2, 5);
  config.add_group(3, 3);
  config.add_member(a + 3, 3, 10);
  config.add_member(b + 1, 3, 5);
  config.add_member(c + 1, 3, 5);
  config.add_member(d + 1, 3, 5);
  const uint32_t total = 75;
  config.budget = total;

  RunMonitor monitor(tb, ctx, config.budget);
  run_built_in(tb, ctx, config, monitor);

  // all four run at the same time
  std::vector<GroupObs> seen;
  const std::vector<int> order = pin_start_order(tb, ctx, config, &seen);
  ctx.check(order.size() == 4, "%zu groups started, expected 4", order.size());
  uint64_t last_start = 0;
  uint64_t first_end  = kSchedNever;
  for (int g : order) {
    last_start = std::max(last_start, seen[g].start);
    first_end  = std::min(first_end, seen[g].last_op);
  }
  ctx.check(last_start < first_end, "groups do not overlap: last start %llu, first end %llu",
            static_cast<unsigned long long>(last_start),
            static_cast<unsigned long long>(first_end));
  ctx.check(monitor.max_active_weight() == total,
            "ACTIVE_WEIGHT peaked at %u while all groups ran, expected %u",
            monitor.max_active_weight(), total);
}

// ============================================================================
// Budget contention on fixed seeds
// ============================================================================
namespace {

// Draws a mix whose start order the specification fixes, or returns false.
bool draw_contention_mix(const Tb& tb, std::mt19937_64& rng, RunConfig* config_out) {
  RunConfig config(tb.num_inst());
  auto pick = [&](int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(rng);
  };

  for (int shape = 0; shape < 4; ++shape) config.row_bits[shape] = pick(1, 2);
  for (int c = 0; c < kSchedCtrls; ++c) {
    config.bg_count[c]  = pick(1, 2);
    config.bg_list[c]   = SMB_BG_ENTRY(0, pick(0, 3)) | SMB_BG_ENTRY(1, pick(0, 4));
    config.lfsr_seed[c] = static_cast<uint32_t>(rng());
  }

  // groups
  std::vector<int> numbers(kSchedGroups);
  for (int g = 0; g < kSchedGroups; ++g) numbers[g] = g;
  std::shuffle(numbers.begin(), numbers.end(), rng);
  const int count = pick(3, 6);
  numbers.resize(count);
  for (int g : numbers) config.add_group(g, pick(0, kSchedCtrls - 1));

  // members, each group keeps at least one
  std::vector<int> insts(tb.num_inst());
  for (int i = 0; i < tb.num_inst(); ++i) insts[i] = i;
  std::shuffle(insts.begin(), insts.end(), rng);
  for (int k = 0; k < tb.num_inst(); ++k) {
    const int inst = insts[k];
    int group = kNoGroup;
    if (k < count) {
      group = numbers[k];
    } else if (pick(0, 9) < 8) {
      group = numbers[pick(0, count - 1)];
    }
    if (group != kNoGroup) config.add_member(inst, group, static_cast<uint32_t>(pick(1, 63)));
  }

  // a group of ROM instances alone may run the ROM read program
  for (int g : numbers) {
    bool rom_only = true;
    for (int shape = 0; shape < 3; ++shape) rom_only &= !group_has_shape(tb, config, g, shape);
    if (rom_only && pick(0, 1) == 1) config.group_prog[g] = SMB_PROG_ROM_READ;
  }

  // budget: every group fits alone, not all fit together
  uint32_t largest = 0, total = 0;
  for (int g : numbers) {
    largest = std::max(largest, group_weight(config, g));
    total += group_weight(config, g);
  }
  if (total <= largest) return false;
  config.budget = largest + static_cast<uint32_t>(pick(0, static_cast<int>(total - largest) - 1));

  const SchedEnvelope model = sched_envelope(sched_groups(tb, config), config.budget,
                                             sched_default_timing(tb.num_inst()), 64, rng());
  if (!model.robust) return false;

  // at least one start must wait for headroom rather than for its controller
  bool headroom_wait = false;
  for (int g : model.early.order) {
    uint64_t ctrl_ready = static_cast<uint64_t>(tb.num_inst());
    for (int other : model.early.order) {
      if (other == g) break;
      if (config.group_ctrl[other] == config.group_ctrl[g]) {
        ctrl_ready = std::max(ctrl_ready, model.early.done[other] + 1);
      }
    }
    if (model.early.start[g] > ctrl_ready + kSchedStartMax) headroom_wait = true;
  }
  if (!headroom_wait) return false;

  *config_out = config;
  return true;
}

}  // namespace

SMB_TEST(sched_budget_contention_seeds, CFG_REDUCED) {
  const uint64_t seeds[] = {11, 23, 37, 41, 59, 73, 89, 97, 101, 131, 157, 173};

  for (uint64_t seed : seeds) {
    std::mt19937_64 rng(seed);
    RunConfig config(tb.num_inst());
    bool found = false;
    for (int attempt = 0; attempt < 500 && !found; ++attempt) {
      found = draw_contention_mix(tb, rng, &config);
    }
    if (!ctx.check(found, "seed %llu: no mix with a fixed start order",
                   static_cast<unsigned long long>(seed))) {
      continue;
    }

    const int failures_before = ctx.failures();
    RunMonitor monitor(tb, ctx, config.budget);
    run_built_in(tb, ctx, config, monitor);

    const SchedResult model = sched_run(sched_groups(tb, config), config.budget,
                                        tb.num_inst(), 1);
    ctx.note("seed %llu: budget %u, start order [%s ]", static_cast<unsigned long long>(seed),
             config.budget, order_text(model.order).c_str());
    ctx.check(monitor.max_active_weight() <= config.budget, "seed %llu: ACTIVE_WEIGHT %u above %u",
              static_cast<unsigned long long>(seed), monitor.max_active_weight(), config.budget);
    if (ctx.failures() != failures_before) {
      for (int g = 0; g < kSchedGroups; ++g) {
        if (!config.group_enabled[g]) continue;
        ctx.note("  group %d ctrl %d prog %d weight %u members %s cmax %llu", g,
                 config.group_ctrl[g], config.group_prog[g], group_weight(config, g),
                 mask_text(group_members(config, g)).c_str(),
                 static_cast<unsigned long long>(group_cmax(tb, config, g)));
      }
    }
  }
}

// ============================================================================
// Weight equal to and above the budget
// ============================================================================
SMB_TEST(sched_budget_equal_and_over, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);

  // group 2 takes the whole budget, group 5 is over it, group 7 waits for 2
  {
    RunConfig config(tb.num_inst());
    config.budget = 40;
    config.add_group(2, 0);
    config.add_member(a + 0, 2, 20);
    config.add_member(b + 0, 2, 20);
    config.add_group(5, 1);
    config.add_member(a + 1, 5, 41);
    config.add_group(7, 2);
    config.add_member(c + 0, 7, 10);

    RunMonitor monitor(tb, ctx, config.budget);
    run_built_in(tb, ctx, config, monitor);

    const std::vector<int> order = pin_start_order(tb, ctx, config);
    const std::vector<int> expected = {2, 7};
    ctx.check(order == expected, "start order [%s ], expected [%s ]", order_text(order).c_str(),
              order_text(expected).c_str());
    ctx.check(first_test_op(tb, a + 1) == kSchedNever,
              "instance %d of the over-budget group saw a test op", a + 1);
    check_never_started(ctx, monitor, 1u << 5);
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_ERROR) && (status & SMB_ST_DONE) && !(status & SMB_ST_FAIL),
              "STATUS 0x%08x, expected DONE and ERROR without FAIL", status);
    ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_ERROR, "GROUP_ERROR") == (1u << 5),
              "GROUP_ERROR is not group 5 alone");
  }

  // group weights past eight bits: 800 fits a budget of 800, 801 does not
  {
    RunConfig config(tb.num_inst());
    config.budget = 800;
    config.add_group(0, 0);
    for (int k = 0; k < 4; ++k) config.add_member(a + k, 0, 200);
    config.add_group(1, 1);
    config.add_member(b + 0, 1, 255);
    config.add_member(b + 1, 1, 255);
    config.add_member(c + 0, 1, 255);
    config.add_member(c + 1, 1, 36);

    RunMonitor monitor(tb, ctx, config.budget);
    run_built_in(tb, ctx, config, monitor);

    for (int inst : {b + 0, b + 1, c + 0, c + 1}) {
      ctx.check(first_test_op(tb, inst) == kSchedNever,
                "instance %d of the group weighing 801 saw a test op", inst);
    }
    check_never_started(ctx, monitor, 1u << 1);
    ctx.check(monitor.max_active_weight() == 800, "ACTIVE_WEIGHT peaked at %u, expected 800",
              monitor.max_active_weight());
    ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_ERROR, "GROUP_ERROR") == (1u << 1),
              "GROUP_ERROR is not group 1 alone");
  }

  // a later invoke clears ERROR
  {
    RunConfig config(tb.num_inst());
    config.budget = 10;
    config.add_group(3, 3);
    config.add_member(c + 1, 3, 10);
    RunMonitor monitor(tb, ctx, config.budget);
    run_built_in(tb, ctx, config, monitor);
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check(!(status & SMB_ST_ERROR), "STATUS.ERROR kept after a clean invoke: 0x%08x", status);
  }
}

// ============================================================================
// Start latency of groups that can start at invoke
// ============================================================================
SMB_TEST(sched_start_latency_at_invoke, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);

  RunConfig config(tb.num_inst());
  for (int g = 0; g < kSchedCtrls; ++g) {
    config.add_group(g, g);
    config.add_member(a + g, g, 1);
  }

  RunMonitor monitor(tb, ctx, config.budget);
  const uint64_t edge = run_built_in(tb, ctx, config, monitor);

  std::vector<GroupObs> seen;
  const std::vector<int> order = pin_start_order(tb, ctx, config, &seen);
  std::string starts;
  for (int g : order) starts += " " + std::to_string(seen[g].start - edge);
  // first start within NUM_INST + 16, each further one within 2 cycles
  uint64_t limit = edge + tb.num_inst() + kSchedStartMax;
  for (int g : order) {
    ctx.check(seen[g].start <= limit,
              "group %d starts %llu cycles after the invoke edge, limit %llu (starts:%s)", g,
              static_cast<unsigned long long>(seen[g].start - edge),
              static_cast<unsigned long long>(limit - edge), starts.c_str());
    limit = seen[g].start + 2;
  }
}
