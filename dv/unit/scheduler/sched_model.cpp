// ============================================================================
// sched_model.cpp : scheduler reference model and port checks
// ============================================================================
#include "sched_model.h"

#include <cstdarg>
#include <cstdio>

// ----------------------------------------------------------------------------
// Limits taken from the specification
// ----------------------------------------------------------------------------
constexpr uint64_t kStartMax = 16;    // first start, beyond the weight scan
constexpr uint64_t kAbortMax = 16;    // abort to done
constexpr uint64_t kAbortDrain = 6;   // ops past the macro need this long

// Test tolerances. A group counts as surely startable once its controller
// and the budget have been free for kSettle cycles, which covers any release
// latency. It must then start within kPassOver cycles ahead of a higher
// group and something must start within kStall cycles.
constexpr uint64_t kSettle = 12;
constexpr int kPassOver = 3;
constexpr int kStall = 6;

// ----------------------------------------------------------------------------
// Configuration helpers
// ----------------------------------------------------------------------------
int SchedConfig::shape_of(int inst) const {
  int limit = 0;
  for (int s = 0; s < kShapes; ++s) {
    limit += num_of[s];
    if (inst < limit) return s;
  }
  return kShapes - 1;
}

uint32_t SchedConfig::group_weight(int group) const {
  uint32_t sum = 0;
  for (int i = 0; i < num_inst(); ++i)
    if (inst_en[i] && inst_group[i] == group) sum += inst_weight[i];
  return sum;
}

unsigned SchedConfig::group_lanes(int group) const {
  unsigned lanes = 0;
  for (int i = 0; i < num_inst(); ++i)
    if (inst_en[i] && inst_group[i] == group) lanes |= 1u << shape_of(i);
  return lanes;
}

std::vector<int> SchedConfig::members(int group) const {
  std::vector<int> list;
  for (int i = 0; i < num_inst(); ++i)
    if (inst_en[i] && inst_group[i] == group) list.push_back(i);
  return list;
}

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
static std::string format(const char* fmt, ...) {
  char buffer[512];
  va_list args;
  va_start(args, fmt);
  vsnprintf(buffer, sizeof buffer, fmt, args);
  va_end(args);
  return buffer;
}

void SchedModel::error(uint64_t cycle, const std::string& msg) {
  if (errors_.size() < 20) errors_.push_back(format("cycle %llu: ", (unsigned long long)cycle) + msg);
}

void SchedModel::reset() {
  phase_ = Phase::Idle;
  have_prev_ = false;
  acted_ = false;
  any_start_ = false;
  started_ = done_ = rule_error_ = 0;
  error_set_ = empty_set_ = runnable_set_ = 0;
  for (int c = 0; c < kCtrls; ++c) {
    running_[c] = -1;
    last_group_on_ctrl_[c] = -1;
    ctrl_free_cycle_[c] = 0;
    busy_low_since_[c] = 0;
    keep_group_[c] = -1;
  }
  for (int g = 0; g < kGroups; ++g) eligible_run_[g] = 0;
}

void SchedModel::accept_invoke(uint64_t cycle, const PortView& v) {
  accept_cycle_ = cycle;
  acted_ = false;
  any_start_ = false;
  first_start_seen_ = false;
  started_ = done_ = rule_error_ = 0;
  error_set_ = empty_set_ = runnable_set_ = 0;
  for (int g = 0; g < kGroups; ++g) {
    eligible_run_[g] = 0;
    if (!(cfg_->enable >> g & 1)) continue;
    if (cfg_->group_weight(g) > cfg_->budget)
      error_set_ |= 1u << g;
    else if (cfg_->members(g).empty())
      empty_set_ |= 1u << g;
    else
      runnable_set_ |= 1u << g;
  }
  for (int c = 0; c < kCtrls; ++c) {
    running_[c] = -1;
    last_group_on_ctrl_[c] = -1;
    keep_group_[c] = -1;
  }
  phase_ = v.repair_ready ? Phase::Active : Phase::Held;
  if (v.repair_ready) {
    acted_ = true;
    act_cycle_ = cycle;
  }
}

bool SchedModel::surely_eligible(uint64_t cycle, int group) const {
  if (phase_ != Phase::Active || !acted_) return false;
  if (cycle < act_cycle_ + cfg_->num_inst() + kSettle) return false;
  if (!(runnable_set_ >> group & 1) || (started_ >> group & 1)) return false;
  const int ctrl = cfg_->group_ctrl[group];
  for (int h = 0; h < group; ++h)
    if ((runnable_set_ >> h & 1) && cfg_->group_ctrl[h] == ctrl && !(done_ >> h & 1)) return false;
  if (running_[ctrl] >= 0) return false;
  if (last_group_on_ctrl_[ctrl] >= 0 && cycle < ctrl_free_cycle_[ctrl] + kSettle) return false;
  if (cycle < busy_low_since_[ctrl] + kSettle) return false;
  uint32_t held = cfg_->group_weight(group);
  for (int c = 0; c < kCtrls; ++c)
    if (running_[c] >= 0) held += cfg_->group_weight(running_[c]);
  for (int h = 0; h < kGroups; ++h)
    if ((done_ >> h & 1) && cycle < done_cycle_[h] + kSettle) held += cfg_->group_weight(h);
  return held <= cfg_->budget;
}

void SchedModel::observe(uint64_t n, const PortView& v) {
  const int ni = cfg_->num_inst();
  const PortView& p = prev_;

  // -------------------------------------------------------------- invariants
  if (v.run_busy && v.active_weight > cfg_->budget)
    error(n, format("active weight %u above budget %u", v.active_weight, cfg_->budget));
  if (!v.run_busy && v.active_weight != 0) error(n, "active weight not zero while idle");
  if (v.run_busy && v.run_done) error(n, "busy and done together");
  if (v.invoke_pending && !v.run_busy) error(n, "invoke pending without busy");

  for (int c = 0; c < kCtrls; ++c) {
    if ((v.ctl_busy >> c & 1) == 0 && have_prev_ && (p.ctl_busy >> c & 1)) busy_low_since_[c] = n;
  }

  if (!have_prev_) {
    prev_ = v;
    have_prev_ = true;
    return;
  }

  // -------------------------------------------------- events of the last cycle
  bool expect_clear = false;
  bool expect_ctl_abort = false;
  bool completed = false;
  const Phase phase_before = phase_;

  if (phase_ == Phase::Idle && p.cmd_invoke) {
    accept_invoke(n - 1, p);
    if (!v.run_busy) error(n, "busy did not rise after invoke");
    if (v.run_done || v.run_fail || v.run_aborted || v.run_error)
      error(n, "run status not cleared at invoke");
    if (v.group_done || v.group_fail || v.group_error || v.group_aborted || v.group_started)
      error(n, "group status not cleared at invoke");
    if (v.invoke_pending != !p.repair_ready) error(n, "invoke_pending wrong after invoke");
    expect_clear = p.repair_ready;
  } else if (phase_ == Phase::Held) {
    if (p.cmd_abort) {
      phase_ = Phase::Aborting;
      abort_cycle_ = n - 1;
      abort_ref_ = n - 1;
      expect_ctl_abort = true;
    } else if (p.repair_ready) {
      phase_ = Phase::Active;
      acted_ = true;
      act_cycle_ = n - 1;
      expect_clear = true;
    }
    if (v.invoke_pending != (phase_ == Phase::Held)) error(n, "invoke_pending wrong while held");
  } else if (phase_ == Phase::Active) {
    // completions reported by the controllers
    // A done with error ends a transparent group that broke a rule. It is
    // done and in GROUP_ERROR, never failed (section 22.3).
    for (int c = 0; c < kCtrls; ++c) {
      if (!(p.ctl_done >> c & 1) || running_[c] < 0) continue;
      const int g = running_[c];
      done_cycle_[g] = n - 1;
      ctrl_free_cycle_[c] = n - 1;
      running_[c] = -1;
      done_ |= 1u << g;
      if (!(v.group_done >> g & 1)) error(n, format("group %d not done after ctl_done[%d]", g, c));
      if (p.ctl_error >> c & 1) {
        if (!cfg_->group_tp[g]) error(n, format("harness: error from standard group %d", g));
        rule_error_ |= 1u << g;
        if (!(v.group_error >> g & 1)) error(n, format("group %d not in error after ctl_error[%d]", g, c));
        if (v.group_fail >> g & 1) error(n, format("group %d with a rule error shows fail", g));
        continue;
      }
      bool fail = false;
      for (int i : cfg_->members(g)) fail = fail || p.inst_fail[i];
      if ((v.group_fail >> g & 1) != fail)
        error(n, format("group %d fail %d, members say %d", g, (int)(v.group_fail >> g & 1), fail));
    }
    completed = acted_ && runnable_set_ != 0 && (done_ & runnable_set_) == runnable_set_;
    if (!completed && p.cmd_abort) {
      phase_ = Phase::Aborting;
      abort_cycle_ = n - 1;
      abort_ref_ = n - 1;
      expect_ctl_abort = true;
      // a controller defers when it showed defer in the cycle the abort acted
      for (int c = 0; c < kCtrls; ++c)
        keep_group_[c] = (running_[c] >= 0 && cfg_->group_tp[running_[c]] && (p.ctl_defer >> c & 1))
                             ? running_[c]
                             : -1;
    }
  } else if (phase_ == Phase::Aborting) {
    bool kept = false;
    for (int c = 0; c < kCtrls; ++c) {
      if (keep_group_[c] < 0) continue;
      const bool stay = p.ctl_abort || (p.ctl_busy >> c & 1);
      if (p.ctl_abort && stay) ++deferred_aborts_;
      if (!stay) keep_group_[c] = -1;
      kept = kept || stay;
    }
    if (kept) abort_ref_ = n;
  }

  // ------------------------------------------------------------ pulse outputs
  if (v.clear_fail != expect_clear) error(n, format("clear_fail %d, expected %d", v.clear_fail, expect_clear));
  if (v.ctl_abort != expect_ctl_abort)
    error(n, format("ctl_abort %d, expected %d", v.ctl_abort, expect_ctl_abort));
  if (phase_before == Phase::Idle && !p.cmd_invoke && p.cmd_abort && v.run_aborted != p.run_aborted)
    error(n, "abort while idle changed the status");

  // ------------------------------------------------------------- run done
  const bool done_rose = v.run_done && !p.run_done;
  if (v.run_busy != p.run_busy && !v.run_busy && !done_rose) error(n, "busy fell without done");
  if (done_rose && v.run_busy) error(n, "done rose with busy high");

  if (completed && !done_rose) error(n, "run_done did not rise after the last group finished");

  if (done_rose) {
    bool any_fail = false;
    for (int g = 0; g < kGroups; ++g)
      if (started_ >> g & 1)
        for (int i : cfg_->members(g)) any_fail = any_fail || p.inst_fail[i];
    if (v.run_fail != any_fail) error(n, format("run_fail %d, members say %d", v.run_fail, any_fail));

    if (phase_ == Phase::Aborting) {
      const uint64_t age = n - abort_ref_;
      if (age > kAbortMax) error(n, format("abort took %llu cycles", (unsigned long long)age));
      for (int c = 0; c < kCtrls; ++c)
        if (keep_group_[c] >= 0) error(n, format("done while controller %d still defers", c));
      if (any_start_ && n - abort_cycle_ < kAbortDrain)
        error(n, format("abort drain of %llu cycles is too short", (unsigned long long)(n - abort_cycle_)));
      if (!v.run_aborted) error(n, "aborted run without ABORTED");
      // Before the first start the scan may or may not have classified the
      // groups, so an error or empty group may show either way.
      const uint32_t unsure = any_start_ ? 0 : (error_set_ | empty_set_);
      const uint32_t expect_aborted = cfg_->enable & ~done_ & ~error_set_ & ~empty_set_;
      const uint32_t expect_error = error_set_ | rule_error_;
      const uint32_t mask = ~unsure;
      if ((v.group_aborted & mask) != (expect_aborted & mask))
        error(n, format("group_aborted %04x, expected %04x", v.group_aborted, expect_aborted));
      if ((v.group_done & mask) != ((done_ | empty_set_) & mask))
        error(n, format("group_done %04x, expected %04x", v.group_done, done_ | empty_set_));
      if ((v.group_error & mask) != (expect_error & mask))
        error(n, format("group_error %04x, expected %04x", v.group_error, expect_error));
      for (int g = 0; g < kGroups; ++g) {
        if (!(unsure >> g & 1)) continue;
        const int shown = (v.group_aborted >> g & 1) + (v.group_done >> g & 1) + (v.group_error >> g & 1);
        if (shown != 1) error(n, format("group %d shows %d outcomes", g, shown));
      }
      ++runs_aborted_;
    } else if (phase_ == Phase::Active) {
      if (v.run_aborted) error(n, "ABORTED set on a normal run");
      if (runnable_set_ != 0 && !completed) error(n, "run_done before every group finished");
      if (runnable_set_ == 0) {
        if (!acted_ || n < act_cycle_ + ni) error(n, "run_done before the weight scan");
        if (n > act_cycle_ + ni + kStartMax) error(n, "run with nothing to start finished late");
      }
      if (v.group_done != (done_ | empty_set_))
        error(n, format("group_done %04x, expected %04x", v.group_done, done_ | empty_set_));
      if (v.group_error != (error_set_ | rule_error_))
        error(n, format("group_error %04x, expected %04x", v.group_error, error_set_ | rule_error_));
      if (v.group_aborted != 0) error(n, "group_aborted set on a normal run");
      ++runs_done_;
    } else {
      error(n, "run_done rose with no run");
    }
    if (v.run_error != (v.group_error != 0)) error(n, "run_error does not match group_error");
    if (v.group_started != started_)
      error(n, format("group_started %04x, expected %04x", v.group_started, started_));
    phase_ = Phase::Idle;
  }

  if (phase_ == Phase::Aborting && !done_rose && n > abort_ref_ + kAbortMax)
    error(n, "no done after abort");

  // Status holds between runs.
  if (phase_ == Phase::Idle && phase_before == Phase::Idle && !p.cmd_invoke) {
    if (v.run_done != p.run_done || v.run_fail != p.run_fail || v.run_aborted != p.run_aborted ||
        v.run_error != p.run_error || v.group_done != p.group_done || v.group_fail != p.group_fail ||
        v.group_error != p.group_error || v.group_aborted != p.group_aborted ||
        v.group_started != p.group_started)
      error(n, "status changed while idle");
  }

  // --------------------------------------------------------------- starts
  if (v.ctl_start & (v.ctl_start - 1)) error(n, "two starts in one cycle");
  for (int c = 0; c < kCtrls; ++c) {
    if (!(v.ctl_start >> c & 1)) continue;
    const int g = v.ctl_group[c];
    if (phase_ != Phase::Active) {
      error(n, format("start of group %d outside a run", g));
      continue;
    }
    if (any_start_ && n < last_start_cycle_ + 2) error(n, "starts closer than two cycles");
    if (!(runnable_set_ >> g & 1)) error(n, format("group %d started but is not runnable", g));
    if (started_ >> g & 1) error(n, format("group %d started twice", g));
    if (cfg_->group_ctrl[g] != c) error(n, format("group %d started on controller %d", g, c));
    if (running_[c] >= 0 || (v.ctl_busy >> c & 1)) error(n, format("controller %d not idle", c));
    if ((int)v.ctl_lane_en[c] != (int)cfg_->group_lanes(g))
      error(n, format("group %d lanes %x, expected %x", g, v.ctl_lane_en[c], cfg_->group_lanes(g)));
    if (v.ctl_prog[c] != cfg_->group_prog[g]) error(n, format("group %d program wrong", g));
    if ((bool)(v.ctl_tp >> c & 1) != cfg_->group_tp[g]) error(n, format("group %d TRANSPARENT wrong", g));
    if ((bool)(v.ctl_ecc >> c & 1) != cfg_->group_ecc[g]) error(n, format("group %d ECC wrong", g));
    if ((bool)(v.ctl_ecc_corr >> c & 1) != cfg_->group_ecc_corr[g])
      error(n, format("group %d ECC_CORRECT wrong", g));
    for (int h = 0; h < g; ++h)
      if ((runnable_set_ >> h & 1) && cfg_->group_ctrl[h] == c && !(done_ >> h & 1))
        error(n, format("group %d started before group %d on controller %d", g, h, c));
    uint32_t held = cfg_->group_weight(g);
    for (int d = 0; d < kCtrls; ++d)
      if (running_[d] >= 0) held += cfg_->group_weight(running_[d]);
    if (held > cfg_->budget) error(n, format("start of group %d exceeds the budget", g));
    for (int h = 0; h < g; ++h)
      if (eligible_run_[h] >= kPassOver) error(n, format("group %d passed over group %d", g, h));
    if (!acted_ || n < act_cycle_ + ni) error(n, "start before the weight scan finished");

    if (!first_start_seen_) {
      first_start_seen_ = true;
      const int64_t latency = (int64_t)(n - act_cycle_);
      if (latency > ni + (int64_t)kStartMax) error(n, format("first start after %lld cycles", (long long)latency));
      first_start_latency_ = latency;
    } else {
      const int64_t spacing = (int64_t)(n - last_start_cycle_);
      if (min_spacing_ < 0 || spacing < min_spacing_) min_spacing_ = spacing;
    }
    any_start_ = true;
    last_start_cycle_ = n;
    started_ |= 1u << g;
    running_[c] = g;
    last_group_on_ctrl_[c] = g;
    start_cycle_[g] = n;
    start_order_.push_back(g);
  }

  // --------------------------------------------------------- status per cycle
  if (phase_ == Phase::Active) {
    for (int g = 0; g < kGroups; ++g) {
      const bool shown = v.group_started >> g & 1;
      if (started_ >> g & 1) {
        if (!shown && start_cycle_[g] < n) error(n, format("group_started[%d] missing", g));
      } else if (shown) {
        error(n, format("group_started[%d] without a start", g));
      }
      const bool done_shown = v.group_done >> g & 1;
      if ((runnable_set_ | error_set_) >> g & 1) {
        if (done_shown != (bool)(done_ >> g & 1)) error(n, format("group_done[%d] is %d", g, done_shown));
      }
      const bool error_shown = v.group_error >> g & 1;
      if ((runnable_set_ >> g & 1) && error_shown != (bool)(rule_error_ >> g & 1))
        error(n, format("group_error[%d] is %d", g, error_shown));
    }
  }

  // Collar selects. test_active covers the group from its start to its
  // done, or to the end of a deferred abort, and the collar select follows
  // one cycle later and falls with it. restored marks the first cycle out of
  // test of a transparent member.
  for (int i = 0; i < ni; ++i) {
    bool expect = false;
    if (cfg_->inst_en[i]) {
      const int g = cfg_->inst_group[i];
      const int c = cfg_->group_ctrl[g];
      if (phase_ == Phase::Active) expect = running_[c] == g;
      if (phase_ == Phase::Aborting) expect = keep_group_[c] == g;
    }
    if (v.inst_test_active[i] != expect) {
      error(n, format("inst_test_active[%d] is %d", i, (int)v.inst_test_active[i]));
      break;
    }
    if (v.inst_test_sel[i] != (v.inst_test_active[i] && p.inst_test_active[i])) {
      error(n, format("inst_test_sel[%d] is %d", i, (int)v.inst_test_sel[i]));
      break;
    }
    const bool fell = p.inst_test_active[i] && !v.inst_test_active[i];
    if (v.inst_restored[i] != (fell && cfg_->tp_member(i))) {
      error(n, format("inst_restored[%d] is %d", i, (int)v.inst_restored[i]));
      break;
    }
    if (v.inst_restored[i]) ++restored_pulses_;
    if (expect && v.inst_ctrl_sel[i] != cfg_->group_ctrl[cfg_->inst_group[i]])
      error(n, format("inst_ctrl_sel[%d] wrong", i));
  }

  // spare fail summary, once the collars have been cleared
  bool spare_now = false, spare_prev = false;
  for (int i = 0; i < ni; ++i) {
    spare_now = spare_now || v.inst_spare_fail[i];
    spare_prev = spare_prev || p.inst_spare_fail[i];
  }
  const bool clearing = phase_ == Phase::Held || (phase_before == Phase::Idle && p.cmd_invoke) ||
                        (acted_ && n <= act_cycle_ + 3);
  if (!clearing && !was_clearing_ && spare_now == spare_prev && v.spare_fail_any != spare_prev)
    error(n, "spare_fail_any does not match the collars");
  was_clearing_ = clearing;

  // ------------------------------------------------- priority and liveness
  bool stalled = false;
  for (int g = 0; g < kGroups; ++g) {
    eligible_run_[g] = surely_eligible(n, g) ? eligible_run_[g] + 1 : 0;
    if (eligible_run_[g] >= kStall && (!any_start_ || n >= last_start_cycle_ + kStall)) stalled = true;
  }
  if (stalled) error(n, "a startable group is waiting with no start");

  prev_ = v;
}
