// ============================================================================
// sched_model.h : scheduler start-order and lane cost model
// ============================================================================
#ifndef SCHED_MODEL_H
#define SCHED_MODEL_H

#include <cstdint>
#include <vector>

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kSchedGroups     = 16;
constexpr int      kSchedCtrls      = 4;
constexpr uint64_t kSchedAdmitGap   = 2;
constexpr uint64_t kSchedStartMax   = 16;
constexpr uint64_t kSchedDoneDelay  = 8;
constexpr uint64_t kSchedReleaseMax = 8;
constexpr uint64_t kSchedFetchStall = 8;
constexpr uint64_t kSchedNever      = ~0ull;

// ----------------------------------------------------------------------------
// Lane costs of the built-in programs
// ----------------------------------------------------------------------------
// shape index as in the register map: 0 A, 1 B, 2 C, 3 D
int      shape_col_bits(int shape);
int      shape_row_bits(int shape);
uint64_t main_pass_words(int shape, int row_bits);
uint64_t spare_pass_words(int shape);

uint64_t march_cp_pass_cost(uint64_t words, int backgrounds);
uint64_t march_cp_lane_cost(int shape, int row_bits, int backgrounds);
uint64_t rom_read_lane_cost(int shape, int row_bits);

// offset from s of the first operation that reaches the pins of a member
uint64_t first_pin_op_offset(int shape, int row_bits, int prog);

// ----------------------------------------------------------------------------
// Start-order model
// ----------------------------------------------------------------------------
struct SchedGroup {
  bool     enabled     = false;
  int      ctrl        = 0;
  uint32_t weight      = 0;
  bool     has_members = false;
  uint64_t duration    = 0;  // s to GROUP_DONE, Cmax + 7 for a built-in program
};

// Latency ranges that the specification leaves open. A start that can happen
// at invoke lands first_min..first_max after the invoke's edge, and a start
// enabled by a completion lands restart_min..restart_max after GROUP_DONE.
struct SchedTiming {
  uint64_t first_min   = 0;
  uint64_t first_max   = 0;
  uint64_t restart_min = 1;
  uint64_t restart_max = kSchedStartMax;
};

SchedTiming sched_default_timing(int num_inst);

struct SchedResult {
  std::vector<int> order;                 // started groups, first start first
  uint64_t start[kSchedGroups];           // s, relative to the invoke's edge
  uint64_t done[kSchedGroups];            // GROUP_DONE cycle, same origin
  uint32_t error_mask       = 0;
  uint32_t empty_mask       = 0;
  uint32_t max_active       = 0;
  bool     stuck            = false;      // pending groups that can never start
};

// One schedule with fixed latencies: `first` for starts at invoke, `restart`
// for starts after a completion.
SchedResult sched_run(const std::vector<SchedGroup>& groups, uint32_t budget,
                      uint64_t first, uint64_t restart);

// One schedule with a latency drawn per start from the ranges of `timing`.
SchedResult sched_run_jittered(const std::vector<SchedGroup>& groups, uint32_t budget,
                               const SchedTiming& timing, uint64_t seed);

// Earliest and latest start and done of every group over the latency ranges.
// `robust` is false when some latency choice changes the start order, in which
// case the order of the mix is not fixed by the specification.
struct SchedEnvelope {
  SchedResult early;
  SchedResult late;
  uint64_t    start_min[kSchedGroups];
  uint64_t    start_max[kSchedGroups];
  bool        robust = true;
};

SchedEnvelope sched_envelope(const std::vector<SchedGroup>& groups, uint32_t budget,
                             const SchedTiming& timing, int trials, uint64_t seed);

#endif
