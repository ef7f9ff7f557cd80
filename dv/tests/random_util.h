// ============================================================================
// random_util.h : constrained-random runs checked against the models
// ============================================================================
#ifndef RANDOM_UTIL_H
#define RANDOM_UTIL_H

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../model/march_model.h"
#include "apb_checked.h"
#include "runner.h"
#include "tb.h"

// ----------------------------------------------------------------------------
// Configuration
// ----------------------------------------------------------------------------
struct RandomGroup {
  int      group = 0;
  int      ctrl  = 0;
  int      prog  = reg::PROG_USER;
  std::vector<int>      members;
  std::vector<uint32_t> weights;          // per member
  int      bg_count = 1;
  int      bg_kind[kMaxBg] = {};
  uint32_t seed = 1;
  std::vector<uint32_t> ucode;
};

struct RandomConfig {
  Topo     topo[4] = {};
  uint32_t budget  = 0xFFFF;
  std::vector<RandomGroup> groups;
  std::vector<int>     empty_groups;      // enabled groups without members
};

// Program generator switches
struct RandomProgramRules {
  int    min_instr     = 2;
  int    max_instr     = 12;
  int    waits         = 0;               // WAITs placed in the program
  bool   want_exact    = false;           // retry until every lane is fetch-exact
  double end_chance    = 0.92;            // otherwise the program runs past word 63
  uint64_t max_cost    = 24000;           // largest lane cost accepted
};

Topo random_topo(std::mt19937_64& random, Shape shape, int max_row_bits);
uint32_t random_element(std::mt19937_64& random, bool mark, bool read_first);
std::vector<uint32_t> random_program(std::mt19937_64& random, const RandomProgramRules& rules);
void random_backgrounds(std::mt19937_64& random, RandomGroup& group);
std::vector<int> random_members(const Tb& tb, std::mt19937_64& random,
                                   const std::vector<int>& free_insts, int max_shapes);

LaneCfg random_lane_cfg(const RandomConfig& config, const RandomGroup& group, Shape shape);
std::vector<Shape> random_group_shapes(const Tb& tb, const RandomGroup& group);
bool random_group_exact(const Tb& tb, const RandomConfig& config, const RandomGroup& group);
uint64_t random_group_cmax(const Tb& tb, const RandomConfig& config, const RandomGroup& group);

// fills `group.ucode` for a user program that fits the rules on every lane
void random_pick_program(const Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                     RandomGroup& group, RandomProgramRules rules);

// one random fault on a tested cell of the instance, described in `text`
Fault random_fault(std::mt19937_64& random, const MacroModel& mem, const Topo& programmed,
                      std::string* text);

// ----------------------------------------------------------------------------
// Trials
// ----------------------------------------------------------------------------
std::mt19937_64 random_trial_random(const TestCtx& ctx, uint64_t salt, int trial);
std::vector<int> random_every_instance(const Tb& tb);

// random TOPO for every shape, faults cleared; half the time the macros are
// rebuilt with the programmed layout flags
void random_layout(Tb& tb, std::mt19937_64& random, RandomConfig& config, int max_row_bits);
RandomGroup random_group(const Tb& tb, std::mt19937_64& random, int group, int ctrl,
                        const std::vector<int>& pool, int max_shapes);
// March C+, ROM read or a user program
void random_program_kind(const Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                            RandomGroup& group);
// groups on different controllers with disjoint members, now and then an
// enabled group without members
RandomConfig random_config(Tb& tb, std::mt19937_64& random, int min_groups, int max_groups,
                          int max_shapes);
// one fault on each member picked with probability `share`
std::vector<std::string> random_add_faults(Tb& tb, std::mt19937_64& random, const RandomConfig& config,
                                       double share);

std::string random_program_text(const std::vector<uint32_t>& words);
std::string random_config_text(const Tb& tb, const RandomConfig& config);
void random_report(const Tb& tb, TestCtx& ctx, int trial, const RandomConfig& config,
               const std::vector<std::string>& faults);

// Full programming writes every register a run reads, EXP_SIG of every ROM
// member included. Sparse programming writes only values that differ from the
// reset values, so the run relies on them.
void trial_program(Tb& tb, TestCtx& ctx, const RandomConfig& config, bool sparse = false);

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------
constexpr uint64_t kRandomReleaseMax = 8;

struct RandomRelease {
  int      ctrl;
  uint64_t edge;
  uint64_t arrival;                       // earliest arrival of a waiting lane
  bool     accepted;
};

struct RandomGroupState {
  std::map<int, MacroModel> before;
  std::map<int, LaneResult> plain;        // per shape, ops only, nothing frozen
  bool     exact    = true;
  uint64_t cmax     = 0;
  uint64_t executed = 0;                  // instructions executed by all lanes
  bool     started  = false;
  uint64_t s        = 0;
  std::map<int, uint64_t> exp_sig;        // per ROM member, as programmed
  std::map<int, uint64_t> signature;      // per ROM member, from the reads of its macro
};

class RandomRun {
 public:
  RandomRun(Tb& tb, TestCtx& ctx, const RandomConfig& config);

  // snapshot, clear monitors, CMD.INVOKE; returns the edge of the write
  uint64_t invoke();
  void step();
  void run_cycles(uint64_t cycles);
  bool run_until_done(uint64_t max_cycles);
  uint64_t watchdog() const;

  // holds: the pin acts from the current cycle, the register from its edge
  void set_pin_hold(int ctrl, bool on);
  void queue_hold_register(int ctrl, bool on);
  // a release through CMD, judged against mbist_paused in the grant cycle
  void queue_release(int ctrl);
  bool apb_idle() const { return queue_.empty() && !in_flight_; }

  bool hold_at(int ctrl, uint64_t cycle) const;
  unsigned paused_at(uint64_t cycle) const;
  uint64_t last_test_op(int inst, uint64_t before) const;

  // the checks after done
  void check();

  Tb&      tb;
  TestCtx& ctx;
  RandomConfig config;
  std::vector<RandomGroupState> state;
  uint64_t invoke_edge = 0;
  std::vector<RandomRelease> releases;
  int      refused_releases = 0;
  uint64_t done_cycle = 0;

 private:
  struct ApbJob {
    bool     release;
    int      ctrl;
    uint32_t value;
  };
  struct Event {
    uint64_t cycle;
    bool     on;
  };

  void detect_starts();
  void service_apb();
  uint64_t frozen_count(int ctrl, uint64_t from, uint64_t to) const;
  void check_group(size_t index, uint64_t* expected_done, uint64_t* done_low, uint64_t* done_high,
                   bool* exact);

  std::vector<Event> pin_events_[NUM_CTRL];
  std::vector<Event> reg_events_[NUM_CTRL];
  uint32_t hold_value_ = 0;
  std::vector<ApbJob> queue_;
  bool     in_flight_ = false;
  ApbJob   flight_{};
  std::vector<unsigned> paused_;          // per cycle from paused_base_
  uint64_t paused_base_ = 0;
  std::vector<size_t> seen_ops_;
  uint64_t inst_fail_  = 0;
  uint64_t spare_fail_ = 0;
  uint32_t group_fail_ = 0;
};

// test ops of an instance at the pins, functional ones left out
std::vector<PinOp> random_test_ops(const Tb& tb, int inst);

#endif
