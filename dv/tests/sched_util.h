// ============================================================================
// sched_util.h : run setup and checks for scheduler tests
// ============================================================================
#ifndef SCHED_UTIL_H
#define SCHED_UTIL_H

#include <cstdint>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "../model/march_model.h"
#include "../model/sched_model.h"
#include "apb_checked.h"
#include "runner.h"
#include "tb.h"

// ----------------------------------------------------------------------------
// Run configuration
// ----------------------------------------------------------------------------
constexpr int kNoGroup = -1;

struct RunConfig {
  uint32_t budget                      = 0xFFFF;
  bool     group_enabled[kSchedGroups] = {};
  int      group_ctrl[kSchedGroups]    = {};
  int      group_prog[kSchedGroups]    = {};
  std::vector<int>      inst_group;    // kNoGroup when EN is clear
  std::vector<uint32_t> inst_weight;
  int      row_bits[4]  = {1, 1, 1, 1};
  int      bg_count[4]  = {1, 1, 1, 1};
  uint32_t bg_list[4]   = {0, 0, 0, 0};
  uint32_t lfsr_seed[4] = {1, 1, 1, 1};

  explicit RunConfig(int num_inst)
      : inst_group(num_inst, kNoGroup), inst_weight(num_inst, 0) {}

  void add_group(int group, int ctrl, int prog = SMB_PROG_MARCH_CP);
  void add_member(int inst, int group, uint32_t weight);
};

int      shape_index(const Tb& tb, int inst);
uint32_t group_weight(const RunConfig& config, int group);
uint32_t group_members(const RunConfig& config, int group);  // bit mask of instances
bool     group_has_shape(const Tb& tb, const RunConfig& config, int group, int shape);
uint64_t group_cmax(const Tb& tb, const RunConfig& config, int group);
std::vector<SchedGroup> sched_groups(const Tb& tb, const RunConfig& config);

// ROM lane of a group with a built-in program, as the March model runs it
LaneCfg rom_lane_cfg(const RunConfig& config, int group);

// ----------------------------------------------------------------------------
// Register access
// ----------------------------------------------------------------------------

// Programs every register of the run, including the unused entries, and
// EXP_SIG of every ROM member of an enabled group.
void program_run(Tb& tb, TestCtx& ctx, const RunConfig& config);

// Writes without idle cycles and returns the rising edge at which the write
// acted, which is the cycle before PREADY.
uint64_t write_edge(Tb& tb, uint16_t addr, uint32_t value, bool* err);
uint64_t cmd_write(Tb& tb, uint32_t value, bool* err);

// ----------------------------------------------------------------------------
// Run monitor
// ----------------------------------------------------------------------------
struct Poll {
  uint16_t addr;
  uint64_t issue;     // cycle the transfer started, no later than the sample
  uint64_t complete;  // cycle PREADY was seen, no earlier than the sample
  uint32_t value;
  bool     err;
};

class RunMonitor {
 public:
  RunMonitor(Tb& tb, TestCtx& ctx, uint32_t budget);

  // registers polled in turn while stepping
  void set_polls(const std::vector<uint16_t>& addrs) { poll_addrs_ = addrs; }

  void step();
  bool run_until_done(uint64_t max_cycles);        // until mbist_done and no poll in flight
  void run_cycles(uint64_t cycles);
  void finish_poll();                              // wait for the poll in flight

  const std::vector<Poll>& polls() const { return polls_; }
  uint64_t fail_pin_cycles() const { return fail_pin_cycles_; }
  uint32_t max_active_weight() const { return max_active_; }

 private:
  void collect();
  void tick();

  Tb&      tb_;
  TestCtx& ctx_;
  uint32_t budget_;
  std::vector<uint16_t> poll_addrs_;
  size_t   next_poll_    = 0;
  bool     in_flight_    = false;
  uint16_t flight_addr_  = 0;
  uint64_t flight_issue_ = 0;
  std::vector<Poll> polls_;
  uint64_t fail_pin_cycles_ = 0;
  uint32_t max_active_      = 0;
};

std::vector<uint16_t> default_polls();

// ----------------------------------------------------------------------------
// Observation at the macro pins
// ----------------------------------------------------------------------------
struct GroupObs {
  uint64_t start   = kSchedNever;  // s, from the first test op of the members
  uint64_t last_op = kSchedNever;
};

std::vector<uint64_t> test_op_cycles(const Tb& tb, int inst);
uint64_t first_test_op(const Tb& tb, int inst, uint64_t from = 0);
uint64_t last_test_op(const Tb& tb, int inst);
uint64_t count_test_ops(const Tb& tb, int inst, uint64_t from, uint64_t to);
uint64_t count_func_ops(const Tb& tb, int inst, uint64_t from);

// Start of every group from the pins. Lanes of one group start together, so
// a member whose first op is not at s plus its shape's offset is reported.
std::vector<GroupObs> observe_groups(const Tb& tb, TestCtx& ctx, const RunConfig& config);

// groups that started, earliest first
std::vector<int> start_order(const std::vector<GroupObs>& seen);

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
struct RunExpect {
  bool     faults_expected = false;  // skip the checks that nothing failed
  uint64_t invoke_edge     = 0;
};

// Start order and start window against the scheduler model, exact GROUP_DONE
// and the group bound against the polls, mbist_done, final status, banked
// order and the power budget at the pins.
void check_built_in_run(Tb& tb, TestCtx& ctx, const RunConfig& config, const RunMonitor& monitor,
                        const RunExpect& expect);

// Sum of the weights of instances with a test op in any window of `window`
// cycles never exceeds the budget.
void check_pin_budget(const Tb& tb, TestCtx& ctx, const RunConfig& config, uint64_t window);

// GROUP_DONE bit of `group` against the cycle it must be set in: a poll that
// finished before `done_cycle` must read clear and one issued at or after
// `bound_cycle` must read set.
void check_group_done_polls(TestCtx& ctx, const RunMonitor& monitor, int group,
                            uint64_t done_cycle, uint64_t bound_cycle);

// Programs the run, invokes it, polls until mbist_done and checks it with
// check_built_in_run. Returns the invoke edge.
uint64_t run_built_in(Tb& tb, TestCtx& ctx, const RunConfig& config, RunMonitor& monitor,
                      bool faults_expected = false, uint64_t max_cycles = 200000);

std::string mask_text(uint32_t mask);

#endif
