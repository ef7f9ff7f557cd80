// ============================================================================
// ra_bench.h : clocking and per-slice drivers of the RA bench
// ============================================================================
#ifndef RA_BENCH_H
#define RA_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "bits.h"
#include "mem_model.h"
#include "repair_model.h"

class Vtb_ra_top;

// inputs of one slice for one cycle
struct SliceCycle {
  bool     clear     = false;
  bool     group_end = false;
  bool     abort     = false;
  bool     valid     = false;
  bool     main      = false;
  uint32_t addr      = 0;
  Bits     vec;
};

// what the slice showed after a group end
struct GroupEnd {
  ra::RaResult result;
  bool busy_at_first = false;       // busy in the cycle after group_end
  int  busy_cycles   = 0;           // cycles with busy high
  bool timed_out     = false;       // busy still high after kFinalMax cycles
};

class RaBench;

// Runs a queue of cycles and group-end waits on one slice.
class SliceDriver {
 public:
  SliceDriver(RaBench& bench, Shape shape) : bench_(bench), shape_(shape) {}

  Shape shape() const { return shape_; }
  // repair register on the pins from the next queued cycle on
  void set_rep(const ra::RepairRegister& rep) { rep_ = rep; }

  void cycle(const SliceCycle& c) { actions_.push_back({false, c, rep_, nullptr}); }
  void idle(int cycles);
  void await(std::function<void(const GroupEnd&)> done);
  bool done() const { return actions_.empty(); }

  ra::RaResult outputs() const;
  bool busy() const;

  // before and after the inputs settle in each cycle
  void apply();
  void observe();

 private:
  struct Action {
    bool        wait;
    SliceCycle  inputs;
    ra::RepairRegister rep;
    std::function<void(const GroupEnd&)> done;
  };

  RaBench& bench_;
  Shape    shape_;
  ra::RepairRegister rep_;
  ra::RepairRegister pins_rep_;
  std::deque<Action> actions_;
  bool     waiting_ = false;
  GroupEnd pending_;
  int      waited_ = 0;
};

class RaBench {
 public:
  RaBench();
  ~RaBench();

  SliceDriver& slice(Shape shape) { return shape == Shape::A ? a_ : b_; }
  Vtb_ra_top& top() { return *top_; }

  void reset();
  // one clock cycle of both slices
  void tick();
  // until both queues are empty, false when max_cycles ran out first
  bool run(uint64_t max_cycles);
  uint64_t cycle() const { return cycle_; }

 private:
  std::unique_ptr<Vtb_ra_top> top_;
  SliceDriver a_;
  SliceDriver b_;
  uint64_t cycle_ = 0;
};

#endif
