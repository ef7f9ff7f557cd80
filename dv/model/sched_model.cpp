// ============================================================================
// sched_model.cpp : scheduler start-order and lane cost model
// ============================================================================
#include "sched_model.h"

#include <algorithm>
#include <deque>
#include <random>

// ============================================================================
// Lane costs
// ============================================================================
namespace {

constexpr int kColBits[4]   = {3, 2, 2, 3};
constexpr int kRowBits[4]   = {10, 9, 7, 9};
constexpr int kSpareRows[4] = {2, 1, 0, 0};
constexpr int kShapeD       = 3;
constexpr int kProgMarchCp  = 0;

}  // namespace

int shape_col_bits(int shape) { return kColBits[shape]; }
int shape_row_bits(int shape) { return kRowBits[shape]; }

uint64_t main_pass_words(int shape, int row_bits) {
  return 1ull << (row_bits + kColBits[shape]);
}

// The spare pass of shape A covers both spare rows (one row bit), shape B
// its single spare row.
uint64_t spare_pass_words(int shape) {
  if (kSpareRows[shape] == 0) return 0;
  return static_cast<uint64_t>(kSpareRows[shape]) << kColBits[shape];
}

uint64_t march_cp_pass_cost(uint64_t words, int backgrounds) {
  return static_cast<uint64_t>(backgrounds) * (14 * words + 1) + 1;
}

uint64_t march_cp_lane_cost(int shape, int row_bits, int backgrounds) {
  uint64_t cost = march_cp_pass_cost(main_pass_words(shape, row_bits), backgrounds);
  if (spare_pass_words(shape) != 0) cost += march_cp_pass_cost(spare_pass_words(shape), backgrounds);
  return cost;
}

// up (r0) then END, one background whatever BG_COUNT says
uint64_t rom_read_lane_cost(int shape, int row_bits) {
  uint64_t cost = main_pass_words(shape, row_bits) + 1;
  if (spare_pass_words(shape) != 0) cost += spare_pass_words(shape) + 1;
  return cost;
}

// The ROM collar drives nothing for a write, so under March C+ the first ROM
// operation at the pins is the first read of the second element.
uint64_t first_pin_op_offset(int shape, int row_bits, int prog) {
  if (shape == kShapeD && prog == kProgMarchCp) return main_pass_words(shape, row_bits);
  return 0;
}

// ============================================================================
// Start-order model
// ============================================================================
SchedTiming sched_default_timing(int num_inst) {
  SchedTiming timing;
  timing.first_min   = static_cast<uint64_t>(num_inst);
  timing.first_max   = static_cast<uint64_t>(num_inst) + kSchedStartMax;
  timing.restart_min = 1;
  timing.restart_max = kSchedStartMax;
  return timing;
}

namespace {

struct Running {
  int      group;
  uint64_t free_at;  // earliest s of a start that this completion enables
};

template <typename RestartFn>
SchedResult simulate(const std::vector<SchedGroup>& groups, uint32_t budget, uint64_t first,
                     RestartFn restart) {
  SchedResult result;
  std::fill(std::begin(result.start), std::end(result.start), kSchedNever);
  std::fill(std::begin(result.done), std::end(result.done), kSchedNever);

  // classify
  std::deque<int> pending[kSchedCtrls];
  int pending_count = 0;
  for (int g = 0; g < kSchedGroups && g < static_cast<int>(groups.size()); ++g) {
    const SchedGroup& group = groups[g];
    if (!group.enabled) continue;
    if (group.weight > budget) {
      result.error_mask |= 1u << g;
      continue;
    }
    if (!group.has_members) {
      result.empty_mask |= 1u << g;
      continue;
    }
    pending[group.ctrl].push_back(g);
    ++pending_count;
  }

  // admission loop
  std::vector<Running> running;
  uint64_t now = first;
  uint64_t last_start = kSchedNever;
  while (pending_count > 0) {
    if (last_start != kSchedNever) now = std::max(now, last_start + kSchedAdmitGap);

    uint32_t active = 0;
    bool ctrl_busy[kSchedCtrls] = {false, false, false, false};
    for (const Running& run : running) {
      if (run.free_at > now) {
        active += groups[run.group].weight;
        ctrl_busy[groups[run.group].ctrl] = true;
      }
    }

    int pick = -1;
    for (int c = 0; c < kSchedCtrls; ++c) {
      if (ctrl_busy[c] || pending[c].empty()) continue;
      const int head = pending[c].front();
      if (groups[head].weight > budget - active) continue;
      if (pick < 0 || head < pick) pick = head;
    }

    if (pick >= 0) {
      const SchedGroup& group = groups[pick];
      pending[group.ctrl].pop_front();
      --pending_count;
      result.order.push_back(pick);
      result.start[pick] = now;
      result.done[pick]  = now + group.duration;
      result.max_active  = std::max(result.max_active, active + group.weight);
      running.push_back({pick, result.done[pick] + restart()});
      last_start = now;
      continue;
    }

    uint64_t next = kSchedNever;
    for (const Running& run : running) {
      if (run.free_at > now) next = std::min(next, run.free_at);
    }
    if (next == kSchedNever) {
      result.stuck = true;
      break;
    }
    now = next;
  }
  return result;
}

}  // namespace

SchedResult sched_run(const std::vector<SchedGroup>& groups, uint32_t budget, uint64_t first,
                      uint64_t restart) {
  return simulate(groups, budget, first, [restart]() { return restart; });
}

SchedResult sched_run_jittered(const std::vector<SchedGroup>& groups, uint32_t budget,
                               const SchedTiming& timing, uint64_t seed) {
  std::mt19937_64 rng(seed);
  std::uniform_int_distribution<uint64_t> first_dist(timing.first_min, timing.first_max);
  std::uniform_int_distribution<uint64_t> restart_dist(timing.restart_min, timing.restart_max);
  const uint64_t first = first_dist(rng);
  return simulate(groups, budget, first, [&]() { return restart_dist(rng); });
}

SchedEnvelope sched_envelope(const std::vector<SchedGroup>& groups, uint32_t budget,
                             const SchedTiming& timing, int trials, uint64_t seed) {
  SchedEnvelope envelope;
  envelope.early = sched_run(groups, budget, timing.first_min, timing.restart_min);
  envelope.late  = sched_run(groups, budget, timing.first_max, timing.restart_max);
  for (int g = 0; g < kSchedGroups; ++g) {
    envelope.start_min[g] = std::min(envelope.early.start[g], envelope.late.start[g]);
    envelope.start_max[g] = envelope.early.start[g] == kSchedNever
                                ? kSchedNever
                                : std::max(envelope.early.start[g], envelope.late.start[g]);
  }
  envelope.robust = envelope.early.order == envelope.late.order && !envelope.early.stuck &&
                    !envelope.late.stuck;

  // mixed corners and random draws
  std::vector<SchedResult> others;
  others.push_back(sched_run(groups, budget, timing.first_min, timing.restart_max));
  others.push_back(sched_run(groups, budget, timing.first_max, timing.restart_min));
  for (int trial = 0; trial < trials; ++trial) {
    others.push_back(sched_run_jittered(groups, budget, timing, seed * 7919 + trial));
  }
  for (const SchedResult& other : others) {
    if (other.order != envelope.early.order || other.stuck) envelope.robust = false;
    for (int g = 0; g < kSchedGroups; ++g) {
      if (other.start[g] == kSchedNever) continue;
      envelope.start_min[g] = std::min(envelope.start_min[g], other.start[g]);
      envelope.start_max[g] = std::max(envelope.start_max[g], other.start[g]);
    }
  }
  return envelope;
}
