// ============================================================================
// tests_sequence.cpp : waits, back-to-back runs and reset mid-run
// ============================================================================
#include <algorithm>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "random_util.h"

namespace {

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};
constexpr uint64_t kNever = ~0ull;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

}  // namespace

// ============================================================================
// Wait for release at random places
// ============================================================================
SMB_TEST(random_wait_release, CFG_REDUCED) {
  int refused = 0;
  for (int trial = 0; trial < 50; ++trial) {
    std::mt19937_64 random = random_trial_random(ctx, 0x5204, trial);
    RandomConfig config;
    random_layout(tb, random, config, 4);

    // at least two lanes, of different depths
    RandomGroup plan;
    do {
      plan = random_group(tb, random, static_cast<int>(random() % 16),
                          static_cast<int>(random() % NUM_CTRL), random_every_instance(tb), 4);
    } while (random_group_shapes(tb, plan).size() < 2);
    const std::vector<Shape> shapes = random_group_shapes(tb, plan);
    config.topo[static_cast<int>(shapes[0])].row_bits = 1;
    config.topo[static_cast<int>(shapes[1])].row_bits = 4;

    RandomProgramRules rules;
    rules.waits = 1 + trial % 2;
    rules.want_exact = random() & 1;
    rules.end_chance = 1.0;
    rules.max_cost = 12000;
    config.groups.push_back(plan);
    random_pick_program(tb, random, config, config.groups[0], rules);
    const int ctrl = plan.ctrl;

    const int before = ctx.failures();
    trial_program(tb, ctx, config);
    RandomRun run(tb, ctx, config);
    run.invoke();

    // a release before anything waits
    run.queue_release(ctrl);

    uint64_t release_at = kNever;
    uint64_t early_at = kNever;
    size_t accepted = 0;
    const uint64_t limit = tb.cycle() + run.watchdog();
    bool finished = false;
    while (tb.cycle() < limit) {
      const bool paused = (run.paused_at(tb.cycle() - 1) >> ctrl) & 1u;
      if (paused && release_at == kNever && run.apb_idle())
        release_at = tb.cycle() + random() % 31;
      if (tb.cycle() >= release_at) {
        run.queue_release(ctrl);
        release_at = kNever;
      }
      if (run.releases.size() > accepted) {
        accepted = run.releases.size();
        if (random() & 1) early_at = tb.cycle() + 1 + random() % 6;
      }
      if (tb.cycle() >= early_at && release_at == kNever) {
        run.queue_release(ctrl);
        early_at = kNever;
      }
      if (tb.done() && tb.done_rise_cycle() > run.invoke_edge && run.apb_idle() &&
          release_at == kNever && early_at == kNever) {
        finished = true;
        break;
      }
      run.step();
    }
    if (ctx.check(finished, "run with waits did not finish within %llu cycles",
                  ull(run.watchdog()))) {
      run.run_until_done(100);
      ctx.check(!run.releases.empty(), "no release was accepted in a program with a WAIT");
      run.check();
    }
    refused += run.refused_releases;
    if (ctx.failures() != before) {
      std::string text;
      for (const RandomRelease& release : run.releases)
        text += " [edge " + std::to_string(release.edge) + " arrival " +
                std::to_string(release.arrival) + "]";
      ctx.note("releases:%s, %d refused", text.c_str(), run.refused_releases);
      random_report(tb, ctx, trial, config, {});
      return;
    }
  }
  ctx.check(refused > 0, "no early release was tried");
}

// ============================================================================
// Invokes in a row without reset
// ============================================================================
SMB_TEST(random_back_to_back_runs, CFG_REDUCED) {
  std::mt19937_64 random = random_trial_random(ctx, 0x5205, 0);
  RandomConfig config;
  std::vector<std::string> placed;
  bool previous = false;
  bool previous_fail = false;
  for (int trial = 0; trial < 50; ++trial) {
    // now and then the same configuration again, untouched
    const bool again = previous && random() % 5 == 0;
    if (!again) {
      config = random_config(tb, random, 1, 3, 3);
      placed = random_add_faults(tb, random, config, 0.4);
      trial_program(tb, ctx, config);
    }
    std::set<int> members;
    for (const RandomGroup& group : config.groups) members.insert(group.members.begin(), group.members.end());
    uint64_t member_mask = 0;
    for (int inst : members) member_mask |= 1ull << inst;

    // the previous result stays until the invoke
    tb.tick(static_cast<int>(random() % 40));
    if (previous) {
      const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
      ctx.check((status & reg::ST_DONE) && ((status & reg::ST_FAIL) != 0) == previous_fail &&
                    tb.done() && tb.fail() == previous_fail,
                "trial %d: STATUS 0x%08x (pins done %d fail %d) before the invoke, previous "
                "fail %d", trial, status, tb.done(), tb.fail(), previous_fail);
    }

    const int before = ctx.failures();
    RandomRun run(tb, ctx, config);
    run.invoke();

    // status of the previous run is gone from the invoke on
    ctx.check(!tb.done() && !tb.fail() && tb.busy(),
              "trial %d: pins done %d fail %d busy %d in the cycle after the invoke", trial,
              tb.done(), tb.fail(), tb.busy());
    const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS);
    const uint32_t cleared = reg::ST_DONE | reg::ST_FAIL | reg::ST_ABORTED | reg::ST_ERROR |
                             reg::ST_SPARE_FAIL;
    ctx.check((status & cleared) == 0 && (status & reg::ST_BUSY),
              "trial %d: STATUS 0x%08x right after the invoke", trial, status);
    const uint64_t inst_fail = apb_read_ok(tb, ctx, reg::INST_FAIL_LO) |
                               (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::INST_FAIL_HI)) << 32);
    const uint64_t spare_fail = apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO) |
                                (static_cast<uint64_t>(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI)) << 32);
    ctx.check(((inst_fail | spare_fail) & ~member_mask) == 0,
              "trial %d: INST_FAIL 0x%llx SPARE_FAIL 0x%llx outside the members 0x%llx after "
              "the invoke", trial, ull(inst_fail), ull(spare_fail), ull(member_mask));

    if (run.run_until_done(run.watchdog())) run.check();
    if (ctx.failures() != before) {
      random_report(tb, ctx, trial, config, placed);
      return;
    }
    previous = true;
    previous_fail = tb.fail();
  }
}

// ============================================================================
// Reset in the middle of a run
// ============================================================================
namespace {

void check_reset_values(Tb& tb, TestCtx& ctx, const std::vector<int>& ctrls,
                        const std::vector<int>& groups) {
  struct Expected {
    uint16_t addr;
    uint32_t value;
  };
  std::vector<Expected> list = {{reg::STATUS, reg::ST_REPAIR_READY},
                                {reg::HOLD, 0},
                                {reg::BUDGET, 0xFFFF},
                                {reg::ACTIVE_WEIGHT, 0},
                                {reg::GROUP_ENABLE, 0},
                                {reg::GROUP_DONE, 0},
                                {reg::GROUP_FAIL, 0},
                                {reg::GROUP_ERROR, 0},
                                {reg::GROUP_ABORTED, 0},
                                {reg::GROUP_STARTED, 0},
                                {reg::INST_FAIL_LO, 0},
                                {reg::SPARE_FAIL_LO, 0}};
  for (Shape shape : kShapes)
    list.push_back({reg::topo(static_cast<int>(shape)), reg::topo_value(default_topo(shape))});
  for (int inst = 0; inst < tb.num_inst(); ++inst) list.push_back({reg::inst_cfg(inst), 0});
  for (int rom = 0; rom < NUM_D; ++rom)
    for (uint16_t offset = 0; offset < 0x10; offset += 4)
      list.push_back({static_cast<uint16_t>(reg::ROM_BASE + 0x10 * rom + offset), 0});
  for (int group : groups) list.push_back({reg::group_cfg(group), 0});
  for (int c = 0; c < NUM_CTRL; ++c) {
    list.push_back({reg::bg_count(c), 1});
    list.push_back({reg::lfsr_seed(c), 1});
    list.push_back({reg::bg_list(c), 0});
    list.push_back({reg::ctrl_status(c), 0});
  }
  for (const Expected& item : list) {
    const uint32_t value = apb_read_ok(tb, ctx, item.addr);
    ctx.check(value == item.value, "register 0x%04x is 0x%08x after reset, expected 0x%08x",
              item.addr, value, item.value);
  }
  for (int c : ctrls)
    for (int k = 0; k < kUcodeDepth; ++k) {
      const uint32_t word = apb_read_ok(tb, ctx, reg::ucode(c, k));
      if (!ctx.check(word == 0, "UCODE[%d][%d] is 0x%08x after reset", c, k, word)) break;
    }
}

}  // namespace

namespace {

void reset_trials(Tb& tb, TestCtx& ctx, uint64_t salt, int trials, int shortest, int longest) {
  for (int trial = 0; trial < trials; ++trial) {
    std::mt19937_64 random = random_trial_random(ctx, salt, trial);
    RandomConfig config = random_config(tb, random, 1, 2, 3);
    std::vector<std::string> placed = random_add_faults(tb, random, config, 0.3);
    const int before = ctx.failures();
    trial_program(tb, ctx, config);

    // into the run: before the start, or at a random point of the longest group
    RandomRun run(tb, ctx, config);
    run.invoke();
    uint64_t cmax = 0;
    for (const RandomGroupState& st : run.state) cmax = std::max(cmax, st.cmax);
    const bool early = random() % 4 == 0;
    const uint64_t target = early ? tb.cycle() + random() % 8 : kNever;
    while (tb.cycle() < run.invoke_edge + 400 && !run.state[0].started && !early) run.step();
    const uint64_t at = early ? target : tb.cycle() + random() % std::max<uint64_t>(cmax * 3 / 4, 1);
    while (tb.cycle() < at && !tb.done()) run.step();
    if (random() & 1) apb_write_ok(tb, ctx, reg::HOLD, 1u << config.groups[0].ctrl);
    const bool was_busy = tb.busy();

    const uint64_t low = tb.cycle();
    const int length = shortest + static_cast<int>(random() % (longest - shortest + 1));
    tb.reset(length);
    tb.tick(70);

    // nothing at the pins from the reset on, and every register back at its reset value
    for (int inst = 0; inst < tb.num_inst(); ++inst) {
      for (const PinOp& op : tb.pin_ops(inst))
        if (!op.func && op.cycle >= low + 3) {
          ctx.fail("inst %d: test op in cycle %llu after rst_n fell in cycle %llu", inst,
                   ull(op.cycle), ull(low));
          break;
        }
      for (uint64_t cycle : tb.dyn_fail_cycles(inst))
        if (cycle >= low + 6) {
          ctx.fail("inst %d: dyn_fail in cycle %llu after rst_n fell in cycle %llu", inst,
                   ull(cycle), ull(low));
          break;
        }
    }
    ctx.check(!tb.busy() && !tb.done() && !tb.fail() && tb.paused() == 0 && tb.repair_ready(),
              "pins after reset: busy %d done %d fail %d paused 0x%x repair_ready %d", tb.busy(),
              tb.done(), tb.fail(), tb.paused(), tb.repair_ready());
    std::vector<int> ctrls;
    std::vector<int> groups;
    for (const RandomGroup& group : config.groups) {
      ctrls.push_back(group.ctrl);
      groups.push_back(group.group);
    }
    check_reset_values(tb, ctx, ctrls, groups);
    if (ctx.failures() != before) {
      ctx.note("rst_n low for %d cycles from cycle %llu, %llu cycles after the invoke edge, "
               "busy %d", length, ull(low), ull(low - run.invoke_edge), was_busy);
      random_report(tb, ctx, trial, config, placed);
      return;
    }

    // a new run that relies on the reset values
    RandomConfig next = random_config(tb, random, 1, 2, 3);
    placed = random_add_faults(tb, random, next, 0.3);
    trial_program(tb, ctx, next, true);
    RandomRun again(tb, ctx, next);
    again.invoke();
    if (again.run_until_done(again.watchdog())) again.check();
    if (ctx.failures() != before) {
      ctx.note("after rst_n low for %d cycles from cycle %llu, %llu cycles after the invoke "
               "edge", length, ull(low), ull(low - run.invoke_edge));
      random_report(tb, ctx, trial, next, placed);
      return;
    }
  }
}

}  // namespace

SMB_TEST(random_reset_during_run, CFG_REDUCED) { reset_trials(tb, ctx, 0x5206, 30, 2, 8); }

// The shortest reset the synchronizer passes: one cycle with rst_n low gives
// exactly one reset edge in the clk domain.
SMB_TEST(reset_one_cycle_pulse, CFG_REDUCED) { reset_trials(tb, ctx, 0x5207, 4, 1, 1); }
