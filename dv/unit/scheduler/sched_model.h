// ============================================================================
// sched_model.h : scheduler reference model and port checks
// ============================================================================
#pragma once

#include <cstdint>
#include <string>
#include <vector>

// ----------------------------------------------------------------------------
// Configuration and port view
// ----------------------------------------------------------------------------
constexpr int kGroups = 16;
constexpr int kCtrls = 4;
constexpr int kShapes = 4;

struct SchedConfig {
  int num_of[kShapes] = {0, 0, 0, 0};
  uint32_t budget = 0xFFFF;
  uint32_t enable = 0;
  int group_ctrl[kGroups] = {};
  int group_prog[kGroups] = {};
  bool group_tp[kGroups] = {};
  bool group_ecc[kGroups] = {};
  bool group_ecc_corr[kGroups] = {};
  std::vector<bool> inst_en;
  std::vector<int> inst_group;
  std::vector<int> inst_weight;

  int num_inst() const { return num_of[0] + num_of[1] + num_of[2] + num_of[3]; }
  int shape_of(int inst) const;
  uint32_t group_weight(int group) const;
  unsigned group_lanes(int group) const;
  std::vector<int> members(int group) const;
  bool tp_member(int inst) const { return inst_en[inst] && group_tp[inst_group[inst]]; }
};

// Everything seen on the scheduler ports in one cycle.
struct PortView {
  bool cmd_invoke = false, cmd_abort = false, repair_ready = false;
  std::vector<bool> inst_fail, inst_spare_fail;
  unsigned ctl_busy = 0, ctl_done = 0, ctl_error = 0, ctl_defer = 0;

  unsigned ctl_start = 0, ctl_tp = 0, ctl_ecc = 0, ctl_ecc_corr = 0;
  int ctl_group[kCtrls] = {}, ctl_prog[kCtrls] = {};
  unsigned ctl_lane_en[kCtrls] = {};
  bool ctl_abort = false;
  std::vector<bool> inst_test_active, inst_test_sel, inst_restored;
  std::vector<int> inst_ctrl_sel;
  bool clear_fail = false;
  bool run_busy = false, run_done = false, run_fail = false, run_aborted = false;
  bool run_error = false, invoke_pending = false, spare_fail_any = false;
  uint32_t active_weight = 0;
  uint32_t group_done = 0, group_fail = 0, group_error = 0, group_aborted = 0;
  uint32_t group_started = 0;
};

// ----------------------------------------------------------------------------
// Model
// ----------------------------------------------------------------------------
// Checks every cycle against the scheduling rules of the specification. Where
// the specification leaves a latency open, the check accepts a window.
class SchedModel {
 public:
  explicit SchedModel(const SchedConfig* cfg) : cfg_(cfg) {}

  void reset();
  void observe(uint64_t cycle, const PortView& v);

  const std::vector<std::string>& errors() const { return errors_; }
  // measured values
  int64_t first_start_latency() const { return first_start_latency_; }
  int64_t min_start_spacing() const { return min_spacing_; }
  std::vector<int> start_order() const { return start_order_; }
  int runs_done() const { return runs_done_; }
  int runs_aborted() const { return runs_aborted_; }
  int restored_pulses() const { return restored_pulses_; }
  int deferred_aborts() const { return deferred_aborts_; }

 private:
  enum class Phase { Idle, Held, Active, Aborting };

  void error(uint64_t cycle, const std::string& msg);
  bool surely_eligible(uint64_t cycle, int group) const;
  void accept_invoke(uint64_t cycle, const PortView& v);

  const SchedConfig* cfg_;
  std::vector<std::string> errors_;

  Phase phase_ = Phase::Idle;
  bool have_prev_ = false;
  PortView prev_;

  uint64_t accept_cycle_ = 0, act_cycle_ = 0, abort_cycle_ = 0;
  bool acted_ = false;
  bool first_start_seen_ = false;
  uint64_t last_start_cycle_ = 0;
  bool any_start_ = false;

  uint32_t error_set_ = 0, empty_set_ = 0, runnable_set_ = 0;
  uint32_t started_ = 0, done_ = 0, rule_error_ = 0;
  int running_[kCtrls] = {-1, -1, -1, -1};
  uint64_t start_cycle_[kGroups] = {};
  uint64_t done_cycle_[kGroups] = {};
  uint64_t ctrl_free_cycle_[kCtrls] = {};
  uint64_t busy_low_since_[kCtrls] = {};
  int last_group_on_ctrl_[kCtrls] = {-1, -1, -1, -1};
  int eligible_run_[kGroups] = {};
  bool was_clearing_ = false;

  // Controllers whose transparent group keeps its members after an abort:
  // tentatively all that ran one, then those that showed defer in the
  // ctl_abort cycle or the cycle before, until their busy drops.
  int keep_group_[kCtrls] = {-1, -1, -1, -1};
  uint64_t abort_ref_ = 0;

  int64_t first_start_latency_ = -1;
  int64_t min_spacing_ = -1;
  std::vector<int> start_order_;
  int runs_done_ = 0, runs_aborted_ = 0;
  int restored_pulses_ = 0, deferred_aborts_ = 0;
};
