// ============================================================================
// tests_random.cpp : random programs, faults and concurrent groups
// ============================================================================
#include <algorithm>
#include <numeric>
#include <random>
#include <string>
#include <vector>

#include "random_util.h"

namespace {

// one group with a random user program, optionally with one fault per member
void single_group_trials(Tb& tb, TestCtx& ctx, uint64_t salt, int trials, bool faults) {
  for (int trial = 0; trial < trials; ++trial) {
    std::mt19937_64 random = random_trial_random(ctx, salt, trial);
    RandomConfig config;
    random_layout(tb, random, config, 4);
    const int group = static_cast<int>(random() % 16);
    const int ctrl = static_cast<int>(random() % NUM_CTRL);
    RandomGroup plan = random_group(tb, random, group, ctrl, random_every_instance(tb), 4);
    RandomProgramRules rules;
    rules.want_exact = trial % 2 == 0;
    config.groups.push_back(plan);
    random_pick_program(tb, random, config, config.groups[0], rules);

    std::vector<std::string> placed;
    if (faults) placed = random_add_faults(tb, random, config, 1.0);

    const int before = ctx.failures();
    trial_program(tb, ctx, config);
    RandomRun run(tb, ctx, config);
    run.invoke();
    if (run.run_until_done(run.watchdog())) run.check();
    if (ctx.failures() != before) {
      random_report(tb, ctx, trial, config, placed);
      return;
    }
  }
}

// ----------------------------------------------------------------------------
// Hold windows for the concurrent test
// ----------------------------------------------------------------------------
struct HoldWindow {
  int      ctrl;
  uint64_t from;
  uint64_t until;
  bool     soft;          // HOLD register instead of the pin
  bool     raised = false;
  bool     dropped = false;
};

// Windows sit well inside the op span of the group, so a freeze never meets
// the drain after the main-pass END.
void plan_windows(std::mt19937_64& random, std::vector<HoldWindow>& windows, int ctrl,
                  uint64_t s, uint64_t now, uint64_t cmax) {
  if (cmax < 240) return;
  const int count = static_cast<int>(random() % 3);
  uint64_t offset = std::max<uint64_t>(now + 4 - s, 8);
  uint64_t shift = 0;
  for (int k = 0; k < count; ++k) {
    const uint64_t length = 1 + random() % 40;
    const uint64_t room = cmax - 120;
    if (offset + length >= room) break;
    offset += random() % (room - offset - length);
    const bool soft = random() & 1;
    windows.push_back({ctrl, s + offset + shift, s + offset + shift + length, soft});
    shift += length + (soft ? 8 : 0);
    offset += length + 16;
  }
}

}  // namespace

// ============================================================================
// Random user programs
// ============================================================================
SMB_TEST(random_user_programs, CFG_REDUCED) { single_group_trials(tb, ctx, 0x5201, 80, false); }

// ============================================================================
// Random faults under random programs
// ============================================================================
SMB_TEST(random_faults_programs, CFG_REDUCED) {
  single_group_trials(tb, ctx, 0x5202, 80, true);
}

// ============================================================================
// Concurrent groups with hold windows
// ============================================================================
SMB_TEST(random_concurrent_groups, CFG_REDUCED) {
  for (int trial = 0; trial < 40; ++trial) {
    std::mt19937_64 random = random_trial_random(ctx, 0x5203, trial);
    const RandomConfig config = random_config(tb, random, 2, 4, 2);
    const std::vector<std::string> placed = random_add_faults(tb, random, config, 0.5);

    const int before = ctx.failures();
    trial_program(tb, ctx, config);
    RandomRun run(tb, ctx, config);
    run.invoke();

    // a controller without a group may be held at any time
    int idle_ctrl = -1;
    for (int c = 0; c < NUM_CTRL; ++c)
      if (std::none_of(config.groups.begin(), config.groups.end(),
                       [c](const RandomGroup& group) { return group.ctrl == c; }))
        idle_ctrl = c;
    const uint64_t idle_from = tb.cycle() + random() % 200;
    const uint64_t idle_until = idle_from + 1 + random() % 400;

    std::vector<HoldWindow> windows;
    std::vector<bool> planned(config.groups.size(), false);
    const uint64_t limit = tb.cycle() + run.watchdog();
    bool finished = false;
    while (tb.cycle() < limit) {
      for (size_t g = 0; g < config.groups.size(); ++g) {
        if (planned[g] || !run.state[g].started) continue;
        planned[g] = true;
        plan_windows(random, windows, config.groups[g].ctrl, run.state[g].s, tb.cycle(),
                     run.state[g].cmax);
      }
      for (HoldWindow& window : windows) {
        if (!window.raised && tb.cycle() >= window.from) {
          window.raised = true;
          window.soft ? run.queue_hold_register(window.ctrl, true) : run.set_pin_hold(window.ctrl, true);
        }
        if (window.raised && !window.dropped && tb.cycle() >= window.until) {
          window.dropped = true;
          window.soft ? run.queue_hold_register(window.ctrl, false) : run.set_pin_hold(window.ctrl, false);
        }
      }
      if (idle_ctrl >= 0 && tb.cycle() == idle_from) run.set_pin_hold(idle_ctrl, true);
      if (idle_ctrl >= 0 && tb.cycle() == idle_until) run.set_pin_hold(idle_ctrl, false);

      const bool all_dropped =
          std::all_of(windows.begin(), windows.end(), [](const HoldWindow& w) { return w.dropped; });
      if (tb.done() && tb.done_rise_cycle() > run.invoke_edge && all_dropped && run.apb_idle()) {
        finished = true;
        break;
      }
      run.step();
    }
    if (idle_ctrl >= 0) run.set_pin_hold(idle_ctrl, false);
    if (ctx.check(finished, "run did not finish within %llu cycles",
                  static_cast<unsigned long long>(run.watchdog()))) {
      run.run_until_done(100);
      run.check();
    }
    if (ctx.failures() != before) {
      std::string holds;
      for (const HoldWindow& window : windows)
        holds += " [ctrl " + std::to_string(window.ctrl) + (window.soft ? " HOLD " : " pin ") +
                 std::to_string(window.from) + ".." + std::to_string(window.until) + "]";
      ctx.note("holds:%s", holds.c_str());
      random_report(tb, ctx, trial, config, placed);
      return;
    }
  }
}
