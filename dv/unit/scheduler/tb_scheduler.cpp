// ============================================================================
// tb_scheduler.cpp : unit testbench of the group scheduler
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vsmb_scheduler.h"
#include "coverage_dump.h"
#include "sched_model.h"
#include "verilated.h"

#if defined(SMB_CFG_FULL)
static const int kNum[kShapes] = {24, 16, 6, 2};
#else
static const int kNum[kShapes] = {4, 2, 2, 2};
#endif

// ----------------------------------------------------------------------------
// Port packing
// ----------------------------------------------------------------------------
template <typename T>
static void put_bits(T& port, int lo, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const T mask = (T)1 << (lo + b);
    port = (value >> b & 1) ? (port | mask) : (port & ~mask);
  }
}
template <std::size_t N>
static void put_bits(VlWide<N>& port, int lo, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lo + b;
    const uint32_t mask = 1u << (bit % 32);
    port[bit / 32] = (value >> b & 1) ? (port[bit / 32] | mask) : (port[bit / 32] & ~mask);
  }
}
template <typename T>
static uint64_t get_bits(const T& port, int lo, int width) {
  return ((uint64_t)port >> lo) & ((width >= 64) ? ~0ull : ((1ull << width) - 1));
}
template <std::size_t N>
static uint64_t get_bits(const VlWide<N>& port, int lo, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) value |= (uint64_t)(port[(lo + b) / 32] >> ((lo + b) % 32) & 1) << b;
  return value;
}

// ----------------------------------------------------------------------------
// Harness: the scheduler, four fake controllers and fake collar fail flags
// ----------------------------------------------------------------------------
// A transparent group shows defer through its test pass, from half its run
// to the last 8 cycles before done. An abort that finds defer keeps the
// controller busy for `restore` cycles more, with no done.
struct FakeController {
  bool running = false;
  bool deferred = false;
  int group = -1;
  uint64_t start = 0, done_at = 0, busy_until = 0;
  uint64_t defer_from = 0, defer_until = 0;
};

class Harness {
 public:
  explicit Harness(uint64_t seed) : rng(seed), model(&cfg) {
    for (int s = 0; s < kShapes; ++s) cfg.num_of[s] = kNum[s];
    ni = cfg.num_inst();
    cfg.inst_en.assign(ni, false);
    cfg.inst_group.assign(ni, 0);
    cfg.inst_weight.assign(ni, 0);
    fail.assign(ni, false);
    spare.assign(ni, false);
    fail_offset.assign(ni, -1);
    spare_offset.assign(ni, -1);
    for (int g = 0; g < kGroups; ++g) duration[g] = 20;
    context.reset(new VerilatedContext);
    context->randReset(2);
    context->randSeed((int)(seed & 0x7fffffff));
    top.reset(new Vsmb_scheduler(context.get()));
    reset(4);
  }

  // configuration ------------------------------------------------------------
  void add(int inst, int group, int weight) {
    cfg.inst_en[inst] = true;
    cfg.inst_group[inst] = group;
    cfg.inst_weight[inst] = weight;
  }
  void group(int g, int ctrl, int prog = 0, bool tp = false) {
    cfg.enable |= 1u << g;
    cfg.group_ctrl[g] = ctrl;
    cfg.group_prog[g] = prog;
    cfg.group_tp[g] = tp;
    cfg.group_ecc[g] = false;
    cfg.group_ecc_corr[g] = false;
    rule_error[g] = false;
  }
  void ecc_group(int g, bool correct) {
    cfg.group_ecc[g] = true;
    cfg.group_ecc_corr[g] = correct;
  }
  void clear_config() {
    cfg.enable = 0;
    for (int g = 0; g < kGroups; ++g) {
      cfg.group_tp[g] = false;
      cfg.group_ecc[g] = false;
      cfg.group_ecc_corr[g] = false;
      rule_error[g] = false;
    }
    for (int i = 0; i < ni; ++i) cfg.inst_en[i] = false;
  }

  // time ---------------------------------------------------------------------
  void reset(int cycles) {
    top->rst_n = 0;
    for (int k = 0; k < cycles; ++k) edge(false);
    top->rst_n = 1;
    for (auto& f : ctrl) f = FakeController();
    for (auto& at : stray_done_at) at = 0;
    last_defer = 0;
    model.reset();
  }

  void tick(int count = 1) {
    for (int k = 0; k < count; ++k) edge(true);
  }

  // The first cycle is skipped because the done of an earlier run is still
  // shown in the cycle that carries a new invoke.
  bool run_until_done(int limit) {
    for (int k = 0; k < limit; ++k) {
      tick();
      if (k > 0 && view.run_done && !view.run_busy) return true;
    }
    return false;
  }

  void check(bool cond, const char* fmt, ...) {
    if (cond) return;
    char buffer[512];
    va_list args;
    va_start(args, fmt);
    vsnprintf(buffer, sizeof buffer, fmt, args);
    va_end(args);
    if (messages.size() < 20) messages.push_back(buffer);
  }

  bool passed() const { return messages.empty() && model.errors().empty(); }
  std::string first_message() const {
    if (!model.errors().empty()) return model.errors().front();
    return messages.empty() ? std::string() : messages.front();
  }

  // state --------------------------------------------------------------------
  std::mt19937_64 rng;
  SchedConfig cfg;
  SchedModel model;
  int ni = 0;
  uint64_t cycle = 0;
  PortView view;
  bool invoke = false, abort = false, repair_ready = true;
  bool log_busy = false;
  bool use_model = true;
  int duration[kGroups];
  bool rule_error[kGroups] = {};
  int restore_max = 40;
  int busy_tail_max = 0;
  std::vector<bool> fail, spare;
  std::vector<int> fail_offset, spare_offset;
  FakeController ctrl[kCtrls];
  unsigned last_defer = 0;
  uint64_t stray_done_at[kCtrls] = {};  // one ctl_done pulse outside any group, 0 for none
  std::vector<std::string> messages;

  void finish() {
    top->final();
    smb_write_coverage(context.get());
  }

 private:
  void drive() {
    Vsmb_scheduler& t = *top;
    t.cfg_budget = cfg.budget;
    t.cfg_group_enable = cfg.enable;
    for (int g = 0; g < kGroups; ++g) {
      put_bits(t.cfg_group_ctrl, 2 * g, 2, cfg.group_ctrl[g]);
      put_bits(t.cfg_group_prog, 2 * g, 2, cfg.group_prog[g]);
      put_bits(t.cfg_group_tp, g, 1, cfg.group_tp[g]);
      put_bits(t.cfg_group_ecc, g, 1, cfg.group_ecc[g]);
      put_bits(t.cfg_group_ecc_corr, g, 1, cfg.group_ecc_corr[g]);
    }
    for (int i = 0; i < ni; ++i) {
      put_bits(t.cfg_inst_en, i, 1, cfg.inst_en[i]);
      put_bits(t.cfg_inst_group, 4 * i, 4, cfg.inst_group[i]);
      put_bits(t.cfg_inst_weight, 8 * i, 8, cfg.inst_weight[i]);
      put_bits(t.inst_fail, i, 1, fail[i]);
      put_bits(t.inst_spare_fail, i, 1, spare[i]);
    }
    t.cmd_invoke = invoke;
    t.cmd_abort = abort;
    t.repair_ready = repair_ready;
    t.log_busy = log_busy;
    // no margin sweep in these runs
    t.mgn_busy = 0;
    t.cfg_group_margin = 0;
    unsigned busy = 0, done = 0, error = 0, defer = 0;
    for (int c = 0; c < kCtrls; ++c) {
      const FakeController& f = ctrl[c];
      if (cycle <= f.busy_until && cycle > f.start) busy |= 1u << c;
      if (f.running && cycle == f.done_at) done |= 1u << c;
      if (cycle == stray_done_at[c]) done |= 1u << c;
      if (f.running && cycle == f.done_at && rule_error[f.group]) error |= 1u << c;
      if ((f.running || f.deferred) && cycle >= f.defer_from && cycle < f.defer_until) defer |= 1u << c;
    }
    t.ctl_busy = busy;
    t.ctl_done = done;
    t.ctl_error = error;
    t.ctl_defer = defer;
  }

  void sample() {
    const Vsmb_scheduler& t = *top;
    PortView& v = view;
    v.cmd_invoke = invoke;
    v.cmd_abort = abort;
    v.repair_ready = repair_ready;
    v.inst_fail = fail;
    v.inst_spare_fail = spare;
    v.ctl_busy = t.ctl_busy;
    v.ctl_done = t.ctl_done;
    v.ctl_error = t.ctl_error;
    v.ctl_defer = t.ctl_defer;
    v.ctl_start = t.ctl_start;
    v.ctl_tp = t.ctl_tp;
    v.ctl_ecc = t.ctl_ecc;
    v.ctl_ecc_corr = t.ctl_ecc_corr;
    for (int c = 0; c < kCtrls; ++c) {
      v.ctl_group[c] = (int)get_bits(t.ctl_group, 4 * c, 4);
      v.ctl_prog[c] = (int)get_bits(t.ctl_prog, 2 * c, 2);
      v.ctl_lane_en[c] = (unsigned)get_bits(t.ctl_lane_en, 4 * c, 4);
    }
    v.ctl_abort = t.ctl_abort;
    v.inst_test_active.assign(ni, false);
    v.inst_test_sel.assign(ni, false);
    v.inst_restored.assign(ni, false);
    v.inst_ctrl_sel.assign(ni, 0);
    for (int i = 0; i < ni; ++i) {
      v.inst_test_active[i] = get_bits(t.inst_test_active, i, 1);
      v.inst_test_sel[i] = get_bits(t.inst_test_sel, i, 1);
      v.inst_restored[i] = get_bits(t.inst_restored, i, 1);
      v.inst_ctrl_sel[i] = (int)get_bits(t.inst_ctrl_sel, 2 * i, 2);
    }
    v.clear_fail = t.clear_fail;
    v.run_busy = t.run_busy;
    v.run_done = t.run_done;
    v.run_fail = t.run_fail;
    v.run_aborted = t.run_aborted;
    v.run_error = t.run_error;
    v.invoke_pending = t.invoke_pending;
    v.spare_fail_any = t.spare_fail_any;
    v.active_weight = t.active_weight;
    v.group_done = t.group_done;
    v.group_fail = t.group_fail;
    v.group_error = t.group_error;
    v.group_aborted = t.group_aborted;
    v.group_started = t.group_started;
  }

  // The fake controller answers a start with busy from the next cycle and a
  // done pulse after the programmed duration. An abort drops it at once,
  // unless it found defer in the cycle before the abort.
  // Fail flags rise only while the group runs and at least six cycles before
  // its done, because the collar stickies settle that early, and never in a
  // group that ends with a rule error.
  void advance() {
    const PortView& v = view;
    for (int c = 0; c < kCtrls; ++c) {
      FakeController& f = ctrl[c];
      if (f.running && cycle == f.done_at) f.running = false;
      if (f.deferred && cycle >= f.busy_until) f.deferred = false;
      if (v.ctl_start >> c & 1) {
        f.running = true;
        f.deferred = false;
        f.group = v.ctl_group[c];
        f.start = cycle;
        f.done_at = cycle + duration[f.group];
        const int tail = busy_tail_max ? (int)(rng() % (busy_tail_max + 1)) : 0;
        f.busy_until = f.done_at + tail;
        const bool test_pass = cfg.group_tp[f.group] && !rule_error[f.group];
        f.defer_from = test_pass ? cycle + duration[f.group] / 2 : 0;
        f.defer_until = test_pass ? f.done_at - 8 : 0;
      }
      const unsigned found = last_defer;
      if (v.ctl_abort && f.running) {
        f.running = false;
        if (found >> c & 1) {
          f.deferred = true;
          f.busy_until = cycle + 1 + rng() % (restore_max + 1);
          f.defer_from = 0;
          f.defer_until = f.busy_until > 2 ? f.busy_until - 2 : 0;
        } else {
          f.busy_until = cycle + (rng() % 3);
          f.defer_until = 0;
        }
      }
    }
    last_defer = v.ctl_defer;
    for (int i = 0; i < ni; ++i) {
      if (v.clear_fail) {
        fail[i] = false;
        spare[i] = false;
        continue;
      }
      if (!cfg.inst_en[i]) continue;
      const int g = cfg.inst_group[i];
      const FakeController& f = ctrl[cfg.group_ctrl[g]];
      if (!f.running || f.group != g || rule_error[g]) continue;
      const uint64_t at = cycle + 1;
      if (fail_offset[i] >= 0 && at == f.start + fail_offset[i] && at + 6 <= f.done_at) fail[i] = true;
      if (spare_offset[i] >= 0 && at == f.start + spare_offset[i] && at + 6 <= f.done_at) spare[i] = true;
    }
  }

  void edge(bool observe) {
    drive();
    top->clk = 0;
    top->eval();
    if (observe) {
      sample();
      if (use_model) model.observe(cycle, view);
      advance();
    }
    top->clk = 1;
    top->eval();
    ++cycle;
    invoke = false;
    abort = false;
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vsmb_scheduler> top;
};

// ----------------------------------------------------------------------------
// Test helpers
// ----------------------------------------------------------------------------
using TestFn = std::function<void(Harness&)>;
struct Test {
  const char* name;
  TestFn body;
};

static int first_of(int shape) {
  int first = 0;
  for (int s = 0; s < shape; ++s) first += kNum[s];
  return first;
}

static void invoke_and_finish(Harness& h, int limit = 4000) {
  h.invoke = true;
  h.check(h.run_until_done(limit), "run did not finish");
}

static void expect_order(Harness& h, const std::vector<int>& order) {
  const std::vector<int> seen = h.model.start_order();
  std::string text;
  for (int g : seen) text += std::to_string(g) + " ";
  h.check(seen == order, "start order %s", text.c_str());
}

// ----------------------------------------------------------------------------
// Directed tests
// ----------------------------------------------------------------------------
static void test_single_group(Harness& h) {
  h.group(0, 0);
  h.add(first_of(0), 0, 10);
  h.add(first_of(2), 0, 5);
  h.duration[0] = 40;
  invoke_and_finish(h);
  expect_order(h, {0});
  h.check(h.view.group_done == 0x1, "group_done %04x", h.view.group_done);
  h.check(!h.view.run_fail && !h.view.run_error && !h.view.run_aborted, "bad run status");
  std::printf("  first start %lld cycles after the invoke pulse (NI = %d)\n",
              (long long)h.model.first_start_latency(), h.ni);
}

static void test_concurrent(Harness& h) {
  for (int g = 0; g < 4; ++g) {
    h.group(g, 3 - g);
    h.add(g, g, 20);
    h.duration[g] = 60;
  }
  invoke_and_finish(h);
  expect_order(h, {0, 1, 2, 3});
  h.check(h.model.min_start_spacing() == 2, "spacing %lld", (long long)h.model.min_start_spacing());
  std::printf("  admission spacing %lld cycles\n", (long long)h.model.min_start_spacing());
}

// Every combination of ECC and ECC_CORRECT, with and without TRANSPARENT, on
// the controllers in turn, and a second run that swaps them, so a start never
// keeps the bits of the group before it.
static void test_ecc_fields(Harness& h) {
  const bool ecc[] = {false, true, true, true};
  const bool corr[] = {false, false, true, true};
  for (int run = 0; run < 2; ++run) {
    h.clear_config();
    for (int g = 0; g < 4; ++g) {
      const int k = run == 0 ? g : 3 - g;
      h.group(g, g, 0, k == 3);
      if (ecc[k]) h.ecc_group(g, corr[k]);
      h.add(g, g, 20);
      h.duration[g] = 40;
    }
    invoke_and_finish(h);
  }
  expect_order(h, {0, 1, 2, 3, 0, 1, 2, 3});
}

static void test_banked(Harness& h) {
  const int groups[] = {2, 3, 5, 9, 14};
  int inst = 0;
  for (int g : groups) {
    h.group(g, 1, g % 3);
    h.add(inst++ % h.ni, g, 7);
    h.duration[g] = 25;
  }
  invoke_and_finish(h);
  expect_order(h, {2, 3, 5, 9, 14});
}

static void test_budget_contention(Harness& h) {
  // 0 and 2 fill the budget exactly, 1 must wait for 0 to finish
  h.cfg.budget = 100;
  h.group(0, 0);
  h.group(1, 1);
  h.group(2, 2);
  h.add(0, 0, 60);
  h.add(1, 1, 50);
  h.add(2, 2, 40);
  h.duration[0] = 50;
  h.duration[1] = 30;
  h.duration[2] = 200;
  invoke_and_finish(h);
  expect_order(h, {0, 2, 1});
}

static void test_error_and_empty(Harness& h) {
  h.cfg.budget = 300;
  h.group(0, 0);
  h.group(1, 1);
  h.group(2, 2);
  h.group(3, 3);
  h.add(0, 0, 100);
  h.add(1, 1, 200);
  h.add(2, 1, 150);
  h.add(3, 3, 0);
  invoke_and_finish(h);
  expect_order(h, {0, 3});
  h.check(h.view.group_error == 0x2, "group_error %04x", h.view.group_error);
  h.check(h.view.run_error, "run_error missing");
  h.check(h.view.group_done == 0xD, "group_done %04x", h.view.group_done);
}

static void test_nothing_enabled(Harness& h) {
  h.add(0, 0, 10);
  invoke_and_finish(h, 200);
  h.check(h.view.group_done == 0 && h.view.group_started == 0, "status not empty");
}

static void test_fails(Harness& h) {
  h.group(0, 0);
  h.group(1, 1);
  h.add(0, 0, 1);
  h.add(1, 0, 1);
  h.add(first_of(1), 1, 1);
  h.duration[0] = 60;
  h.duration[1] = 60;
  h.fail_offset[1] = 20;
  h.spare_offset[first_of(1)] = 10;
  invoke_and_finish(h);
  h.check(h.view.group_fail == 0x1, "group_fail %04x", h.view.group_fail);
  h.check(h.view.run_fail, "run_fail missing");
  h.check(h.view.spare_fail_any, "spare_fail_any missing");

  // the next run starts clean
  h.fail_offset[1] = -1;
  h.spare_offset[first_of(1)] = -1;
  h.tick(3);
  invoke_and_finish(h);
  h.check(h.view.group_fail == 0 && !h.view.run_fail, "fail not cleared by the next run");
  h.check(!h.view.spare_fail_any, "spare fail not cleared by the next run");
}

static void setup_four_busy(Harness& h) {
  for (int g = 0; g < 8; ++g) {
    h.group(g, g % 4);
    h.add(g % h.ni, g, 10);
    h.duration[g] = 80;
  }
}

static void test_abort_running(Harness& h) {
  setup_four_busy(h);
  h.invoke = true;
  h.tick(h.ni + 40);
  h.abort = true;
  h.check(h.run_until_done(40), "no done after abort");
  h.check(h.view.run_aborted, "ABORTED missing");
  h.check(h.view.group_aborted == 0xFF, "group_aborted %04x", h.view.group_aborted);
}

static void test_abort_with_done(Harness& h) {
  setup_four_busy(h);
  h.invoke = true;
  h.tick(h.ni + 20);
  // abort in the cycle the first controller reports done
  while (h.cycle != h.ctrl[0].done_at) h.tick();
  h.abort = true;
  h.check(h.run_until_done(40), "no done after abort");
  h.check(h.view.group_done == 0x1, "group_done %04x", h.view.group_done);
  h.check(h.view.group_aborted == 0xFE, "group_aborted %04x", h.view.group_aborted);
}

static void test_abort_with_last_done(Harness& h) {
  h.group(4, 2);
  h.add(0, 4, 10);
  h.duration[4] = 30;
  h.invoke = true;
  h.tick(h.ni + 12);
  while (h.cycle != h.ctrl[2].done_at) h.tick();
  h.abort = true;
  h.check(h.run_until_done(3), "run did not end with its last group");
  h.check(!h.view.run_aborted && h.view.group_done == 0x10, "last group not reported done");
}

static void test_abort_held(Harness& h) {
  setup_four_busy(h);
  h.repair_ready = false;
  h.invoke = true;
  h.tick(10);
  h.check(h.view.invoke_pending, "invoke not held");
  h.abort = true;
  h.check(h.run_until_done(20), "no done after abort of a held invoke");
  h.check(h.view.run_aborted && !h.view.invoke_pending, "held invoke not cancelled");
  h.repair_ready = true;
  h.tick(40);
  h.check(h.view.group_started == 0, "group started after cancel");
}

static void test_abort_idle(Harness& h) {
  setup_four_busy(h);
  invoke_and_finish(h);
  h.tick(2);
  h.abort = true;
  h.tick(30);
  h.check(!h.view.run_aborted && h.view.run_done, "abort while idle changed the status");
}

static void test_abort_in_scan(Harness& h) {
  setup_four_busy(h);
  h.invoke = true;
  h.tick(h.ni / 2 + 1);
  h.abort = true;
  h.check(h.run_until_done(20), "no done after abort in the scan");
  h.check(h.view.group_aborted == 0xFF && h.view.group_started == 0, "scan abort status");
}

static void test_held_invoke(Harness& h) {
  setup_four_busy(h);
  h.repair_ready = false;
  h.invoke = true;
  h.tick(30);
  h.check(h.view.invoke_pending && h.view.run_busy, "invoke not held");
  h.check(h.model.start_order().empty(), "start while held");
  h.repair_ready = true;
  h.check(h.run_until_done(2000), "held run did not finish");
  expect_order(h, {0, 1, 2, 3, 4, 5, 6, 7});
}

static void test_two_done_one_cycle(Harness& h) {
  h.cfg.budget = 100;
  h.group(0, 0);
  h.group(1, 1);
  h.group(2, 2);
  h.add(0, 0, 40);
  h.add(1, 1, 40);
  h.add(2, 2, 100);
  h.duration[0] = 42;
  h.duration[1] = 40;  // starts two cycles after group 0, so both end together
  h.duration[2] = 20;
  invoke_and_finish(h);
  expect_order(h, {0, 1, 2});
}

// A done from a controller that runs no group is ignored: it frees no
// weight, so a group that does not fit beside the running one keeps waiting.
static void test_stray_done(Harness& h) {
  h.cfg.budget = 100;
  h.group(0, 0);
  h.group(1, 1);
  h.group(2, 2);
  h.add(0, 0, 60);
  h.add(1, 1, 60);
  h.add(2, 2, 60);
  h.duration[0] = 20;
  h.duration[1] = 200;
  h.duration[2] = 20;
  h.invoke = true;
  h.tick();
  for (int k = 0; k < 400 && !h.ctrl[1].running; ++k) h.tick();
  h.check(h.ctrl[1].running, "group 1 never started");
  h.stray_done_at[0] = h.cycle + 10;
  h.stray_done_at[3] = h.cycle + 20;
  h.check(h.run_until_done(2000), "run did not finish");
  expect_order(h, {0, 1, 2});
  h.check(h.ctrl[2].start > h.ctrl[1].done_at, "group 2 started in cycle %llu, before group 1's done in cycle %llu",
          (unsigned long long)h.ctrl[2].start, (unsigned long long)h.ctrl[1].done_at);
  h.check(h.view.group_done == 0x7, "group_done %04x", h.view.group_done);
}

static void test_invoke_after_done(Harness& h) {
  h.group(0, 0);
  h.add(0, 0, 10);
  invoke_and_finish(h);
  // earliest invoke the register file can deliver after the lock drops
  h.invoke = true;
  h.tick(2);
  h.check(h.view.run_busy && !h.view.run_done, "invoke after done not taken");
  h.check(h.run_until_done(400), "second run did not finish");
  h.check(h.model.runs_done() == 2, "runs %d", h.model.runs_done());
}

static void test_reset_mid_run(Harness& h) {
  setup_four_busy(h);
  h.fail_offset[0] = 5;
  h.invoke = true;
  h.tick(h.ni + 30);
  h.reset(3);
  h.tick();
  h.check(!h.view.run_busy && !h.view.run_done && h.view.group_started == 0 &&
              h.view.active_weight == 0 && !h.view.clear_fail,
          "status not reset");
  for (int i = 0; i < h.ni; ++i) h.fail[i] = false;
  h.invoke = true;
  h.check(h.run_until_done(4000), "run after reset did not finish");
}

static void test_invoke_first_cycle(Harness& h) {
  h.group(0, 3);
  h.add(0, 0, 10);
  h.invoke = true;
  h.check(h.run_until_done(400), "invoke in the first cycle after reset lost");
}

// ----------------------------------------------------------------------------
// Done and the log
// ----------------------------------------------------------------------------
// Group 0 on controller 0 ends before group 1 on controller 1. log_busy is
// high from the invoke until `release` cycles after the last ctl_done
// (negative: before it), and an abort comes `abort_at` cycles after that done
// when not negative. The model expects done right after the last controller
// done, so it is left out and the run is checked here.
struct LogWait {
  uint64_t last_done = 0;       // cycle of the last ctl_done
  uint64_t done_rise = 0;       // first cycle with run_done high
  uint64_t group_done_set = 0;  // first cycle with group_done[1] set
  bool busy_gap = false;        // run_busy low before done rose
  bool abort_pulse = false;     // ctl_abort seen
};

static LogWait log_wait_run(Harness& h, int release, int abort_at) {
  h.clear_config();
  h.group(0, 0);
  h.group(1, 1);
  h.add(0, 0, 10);
  h.add(first_of(1), 1, 10);
  h.duration[0] = 30;
  h.duration[1] = 50;

  LogWait w;
  const uint64_t invoke_cycle = h.cycle;
  h.invoke = true;
  while (h.cycle < invoke_cycle + 2000 && !w.done_rise) {
    if (!w.last_done && h.ctrl[0].start > invoke_cycle && h.ctrl[1].start > invoke_cycle)
      w.last_done = std::max(h.ctrl[0].done_at, h.ctrl[1].done_at);
    h.log_busy = !w.last_done || (int64_t)h.cycle < (int64_t)w.last_done + release;
    if (abort_at >= 0 && w.last_done && h.cycle == w.last_done + abort_at) h.abort = true;
    h.tick();

    const uint64_t n = h.cycle - 1;
    if (n <= invoke_cycle) continue;
    if (h.view.ctl_abort) w.abort_pulse = true;
    if (!w.group_done_set && (h.view.group_done >> 1 & 1)) w.group_done_set = n;
    if (h.view.run_done) {
      w.done_rise = n;
      h.check(!h.view.run_busy, "release %+d: run_busy high in the cycle run_done rose", release);
    } else if (n > invoke_cycle + 1 && !h.view.run_busy) {
      w.busy_gap = true;
    }
  }
  h.log_busy = false;
  h.tick(3);
  return w;
}

// run_done rises in the cycle after the first cycle, from the last ctl_done
// on, in which log_busy is low, so a log that drains in time keeps the fixed
// done cycle.
static void test_done_waits_for_log(Harness& h) {
  h.use_model = false;
  for (int release : {-8, -1, 0, 1, 2, 9, 40}) {
    const LogWait w = log_wait_run(h, release, -1);
    if (!w.last_done || !w.done_rise) {
      h.check(false, "release %+d: run did not finish", release);
      continue;
    }
    const uint64_t want = w.last_done + (uint64_t)std::max(release, 0) + 1;
    h.check(w.done_rise == want, "release %+d: run_done rose %lld cycles after the last ctl_done, expected %lld",
            release, (long long)(w.done_rise - w.last_done), (long long)(want - w.last_done));
    h.check(w.group_done_set == w.last_done + 1, "release %+d: group_done[1] set %lld cycles after its ctl_done",
            release, (long long)(w.group_done_set - w.last_done));
    h.check(!w.busy_gap, "release %+d: run_busy fell before run_done rose", release);
    h.check(!h.view.run_aborted && h.view.group_done == 0x3 && h.view.group_aborted == 0,
            "release %+d: run status aborted %d, group_done %04x, group_aborted %04x", release, h.view.run_aborted,
            h.view.group_done, h.view.group_aborted);
  }
}

// An abort when every group is done and done waits only for the log has no
// effect. The log drains within the abort's 16-cycle bound,
// as it does at the top level.
static void test_abort_during_log_wait(Harness& h) {
  h.use_model = false;
  for (int abort_at : {1, 3, 6}) {
    const int release = 8;
    const LogWait w = log_wait_run(h, release, abort_at);
    if (!w.last_done || !w.done_rise) {
      h.check(false, "abort at %+d: run did not finish", abort_at);
      continue;
    }
    h.check(w.done_rise == w.last_done + release + 1,
            "abort at %+d: run_done rose %lld cycles after the last ctl_done, expected %d", abort_at,
            (long long)(w.done_rise - w.last_done), release + 1);
    h.check(!w.abort_pulse, "abort at %+d: ctl_abort pulsed with every group done", abort_at);
    h.check(!h.view.run_aborted && h.view.group_done == 0x3 && h.view.group_aborted == 0,
            "abort at %+d: run status aborted %d, group_done %04x, group_aborted %04x", abort_at,
            h.view.run_aborted, h.view.group_done, h.view.group_aborted);
  }
}

// ----------------------------------------------------------------------------
// Transparent groups
// ----------------------------------------------------------------------------
static int tp_members(const Harness& h) {
  int count = 0;
  for (int i = 0; i < h.ni; ++i) count += h.cfg.tp_member(i);
  return count;
}

// A transparent group and a standard one end normally. Each transparent
// member pulses restored once.
static void test_transparent_done(Harness& h) {
  h.group(0, 0, 0, true);
  h.group(1, 1);
  h.add(0, 0, 10);
  h.add(first_of(1), 0, 10);
  h.add(first_of(2), 0, 10);
  h.add(first_of(3), 0, 10);
  h.add(1, 1, 10);
  h.duration[0] = 90;
  h.duration[1] = 60;
  invoke_and_finish(h);
  h.check(h.view.group_done == 0x3 && h.view.group_error == 0 && !h.view.run_error, "group_done %04x",
          h.view.group_done);
  h.check(h.model.restored_pulses() == tp_members(h), "%d restored pulses for %d transparent members",
          h.model.restored_pulses(), tp_members(h));
}

// A rule error ends group 0 done and in GROUP_ERROR, never failed, and frees
// controller 0 and the budget, so group 1 and then group 2 start. Its members
// are still restored.
static void test_transparent_error(Harness& h) {
  h.cfg.budget = 40;
  h.group(0, 0, 2, true);
  h.group(1, 0);
  h.group(2, 1);
  h.add(0, 0, 30);
  h.add(first_of(2), 0, 10);
  h.add(1, 1, 30);
  h.add(2, 2, 10);
  h.rule_error[0] = true;
  h.duration[0] = 30;
  h.duration[1] = 40;
  h.duration[2] = 20;
  h.fail_offset[0] = 5;
  invoke_and_finish(h);
  expect_order(h, {0, 1, 2});
  h.check(h.view.group_error == 0x1 && h.view.run_error, "group_error %04x", h.view.group_error);
  h.check(h.view.group_done == 0x7 && h.view.group_fail == 0 && h.view.group_aborted == 0,
          "group_done %04x, group_fail %04x", h.view.group_done, h.view.group_fail);
  h.check(h.model.restored_pulses() == 2, "%d restored pulses", h.model.restored_pulses());
}

// Group 0 is transparent on controller 0 and group 1 standard on controller
// 1. An abort at `at` cycles after the start of group 0 finds it in its test
// pass from half its run on, and then its members stay in test until
// controller 0 drops busy.
static void abort_transparent_at(Harness& h, int at) {
  h.clear_config();
  h.group(0, 0, 0, true);
  h.group(1, 1);
  h.add(0, 0, 10);
  h.add(first_of(2), 0, 10);
  h.add(1, 1, 10);
  h.duration[0] = 80;
  h.duration[1] = 200;
  h.invoke = true;
  for (int k = 0; k < 400 && !(h.ctrl[0].start > 0 && h.ctrl[0].running); ++k) h.tick();
  const uint64_t start = h.ctrl[0].start;
  while (h.cycle < start + at) h.tick();
  h.abort = true;
  h.check(h.run_until_done(200), "at %d: no done after abort", at);
  h.check(h.view.run_aborted && h.view.group_aborted == 0x3, "at %d: group_aborted %04x", at,
          h.view.group_aborted);
  h.tick(3);
}

static void test_abort_transparent(Harness& h) {
  const int before = h.model.deferred_aborts();
  abort_transparent_at(h, 60);
  h.check(h.model.deferred_aborts() > before, "abort in the test pass was not deferred");
  const int deferred = h.model.deferred_aborts();
  abort_transparent_at(h, 12);
  h.check(h.model.deferred_aborts() == deferred, "abort in the prediction pass was deferred");
  h.check(h.model.restored_pulses() == 4, "%d restored pulses", h.model.restored_pulses());
}

// Aborts around the cycles where defer rises (40) and falls (72), with the
// controller taking defer from the cycle before the abort.
static void test_abort_defer_edges(Harness& h) {
  for (int at : {37, 38, 39, 40, 41, 69, 70, 71, 72, 73}) abort_transparent_at(h, at);
  h.check(h.model.deferred_aborts() > 0, "no deferred abort");
}

// ----------------------------------------------------------------------------
// Random runs
// ----------------------------------------------------------------------------
static void random_runs(Harness& h, int runs, int busy_tail_max, bool transparent = false) {
  std::mt19937_64& rng = h.rng;
  h.busy_tail_max = busy_tail_max;
  for (int r = 0; r < runs; ++r) {
    h.clear_config();
    h.cfg.budget = 50 + rng() % 500;
    const int used = 1 + rng() % 10;
    for (int k = 0; k < used; ++k) {
      const int g = rng() % kGroups;
      h.group(g, rng() % kCtrls, rng() % 3);
      h.duration[g] = 8 + rng() % 120;
      if (transparent) {
        h.cfg.group_tp[g] = rng() % 2;
        h.rule_error[g] = h.cfg.group_tp[g] && rng() % 4 == 0;
      }
      // The ECC bits follow from the run and group numbers, which leaves the
      // random stream of the other fields as it was.
      if ((r + 3 * g) % 4 >= 2) h.ecc_group(g, (r + g) % 2 == 1);
    }
    for (int i = 0; i < h.ni; ++i) {
      if (rng() % 4 == 0) continue;
      h.add(i, rng() % kGroups, rng() % 120);
      h.fail_offset[i] = (rng() % 5 == 0) ? (int)(rng() % 60) : -1;
      h.spare_offset[i] = (rng() % 7 == 0) ? (int)(rng() % 60) : -1;
    }
    h.repair_ready = rng() % 8 != 0;
    h.invoke = true;
    const int abort_at = (rng() % 4 == 0) ? (int)(rng() % 400) : -1;
    bool finished = false;
    for (int k = 0; k < 20000 && !finished; ++k) {
      if (!h.repair_ready && k == 20) h.repair_ready = true;
      if (k == abort_at) h.abort = true;
      h.tick();
      finished = k > 0 && h.view.run_done && !h.view.run_busy;
    }
    h.check(finished, "random run %d did not finish", r);
    if (std::getenv("SCHED_DEBUG")) {
      std::printf("run %d budget %u enable %04x order", r, h.cfg.budget, h.cfg.enable);
      for (int g : h.model.start_order()) std::printf(" %d", g);
      std::printf("\n");
      for (int g = 0; g < kGroups; ++g)
        if (h.cfg.enable >> g & 1)
          std::printf("  group %d ctrl %d weight %u lanes %x\n", g, h.cfg.group_ctrl[g], h.cfg.group_weight(g),
                      h.cfg.group_lanes(g));
    }
    h.tick(rng() % 3);
    if (!h.passed()) return;
  }
}

// ----------------------------------------------------------------------------
// Runner
// ----------------------------------------------------------------------------
int main(int argc, char** argv) {
  uint64_t seed = 1;
  std::vector<std::string> only;
  for (int k = 1; k < argc; ++k) {
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc)
      seed = std::strtoull(argv[++k], nullptr, 0);
    else if (!std::strcmp(argv[k], "--test") && k + 1 < argc)
      only.push_back(argv[++k]);
    else
      only.push_back(argv[k]);
  }

  std::vector<Test> tests = {
      {"single_group", test_single_group},
      {"concurrent", test_concurrent},
      {"ecc_fields", test_ecc_fields},
      {"banked", test_banked},
      {"budget_contention", test_budget_contention},
      {"error_and_empty", test_error_and_empty},
      {"nothing_enabled", test_nothing_enabled},
      {"fails", test_fails},
      {"abort_running", test_abort_running},
      {"abort_with_done", test_abort_with_done},
      {"abort_with_last_done", test_abort_with_last_done},
      {"abort_held", test_abort_held},
      {"abort_idle", test_abort_idle},
      {"abort_in_scan", test_abort_in_scan},
      {"held_invoke", test_held_invoke},
      {"two_done_one_cycle", test_two_done_one_cycle},
      {"stray_done", test_stray_done},
      {"invoke_after_done", test_invoke_after_done},
      {"reset_mid_run", test_reset_mid_run},
      {"invoke_first_cycle", test_invoke_first_cycle},
      {"done_waits_for_log", test_done_waits_for_log},
      {"abort_during_log_wait", test_abort_during_log_wait},
      {"transparent_done", test_transparent_done},
      {"transparent_error", test_transparent_error},
      {"abort_transparent", test_abort_transparent},
      {"abort_defer_edges", test_abort_defer_edges},
      {"random_a", [](Harness& h) { random_runs(h, 60, 0); }},
      {"random_b", [](Harness& h) { random_runs(h, 60, 2); }},
      {"random_c", [](Harness& h) { random_runs(h, 60, 8); }},
      {"random_tp", [](Harness& h) { random_runs(h, 120, 4, true); }},
  };

  int passed = 0, failed = 0;
  for (std::size_t index = 0; index < tests.size(); ++index) {
    const Test& test = tests[index];
    if (!only.empty()) {
      bool wanted = false;
      for (const auto& name : only) wanted = wanted || name == test.name;
      if (!wanted) continue;
    }

    // Each test runs in its own process, so an assertion stop counts as a
    // failure of that test only.
    int pipe_fd[2];
    if (pipe(pipe_fd) != 0) return 2;
    std::fflush(stdout);
    const pid_t pid = fork();
    if (pid == 0) {
      close(pipe_fd[0]);
      Harness h(seed * 1000 + index);
      test.body(h);
      h.finish();
      const std::string msg = h.passed() ? "" : h.first_message();
      if (!msg.empty() && write(pipe_fd[1], msg.data(), msg.size()) < 0) _exit(3);
      close(pipe_fd[1]);
      std::fflush(stdout);
      _exit(h.passed() ? 0 : 1);
    }
    close(pipe_fd[1]);
    std::string msg;
    char buffer[256];
    ssize_t got;
    while ((got = read(pipe_fd[0], buffer, sizeof buffer)) > 0) msg.append(buffer, got);
    close(pipe_fd[0]);
    int status = 0;
    waitpid(pid, &status, 0);
    const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
    if (ok) {
      std::printf("PASS %s\n", test.name);
      ++passed;
    } else {
      if (msg.empty()) msg = "stopped (assertion or crash)";
      std::printf("FAIL %s: %s\n", test.name, msg.c_str());
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
