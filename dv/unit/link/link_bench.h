// ============================================================================
// link_bench.h : clocks, routes and fuse controllers of the link bench
// ============================================================================
#ifndef LINK_BENCH_H
#define LINK_BENCH_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <queue>
#include <random>
#include <vector>

#include "link_board.h"

class Vtb_link_top;
class VerilatedContext;

namespace fuse_link {

constexpr Time kMarginPs  = 100;   // data margin of the link route
constexpr Time kTilePs    = 1876;  // 533 MHz
constexpr Time kForever   = INT64_MAX / 4;

// How the data bits of a route are delayed against its request. The
// margin is the request delay plus the sender's period less kMarginPs.
enum class DataDelay {
  kRandom,  // every bit anywhere from zero to the margin
  kMax,     // every bit at the margin
  kSplit,   // every bit at zero or at the margin
  kLate     // every bit at the margin plus data_late
};

struct UnitSetup {
  Role role           = Role::kIdle;
  Time period         = kTilePs;
  Time phase          = 0;  // time of the first rising edge
  bool link_en        = true;
  bool bypass_en      = false;
  uint32_t insert_words = 0;
  int insert_percent  = 50;  // chance to insert in a free cycle
  int take_delay_max  = 0;   // cycles a received word may wait
  int drop_percent    = 0;   // relay words dropped instead of forwarded
};

struct BenchSetup {
  std::array<UnitSetup, kUnits> units;
  std::array<int, kUnits> upstream = {{-1, -1, -1}};  // unit that feeds each unit
  Time wire_delay_min = 10;
  Time wire_delay_max = 1500;
  DataDelay data      = DataDelay::kRandom;
  Time data_late      = 0;
  Time skew_limit     = 0;  // nonzero: data skew of every route below it
  bool strict         = true;
  uint32_t seed       = 1;
};

// the delay of one wire of a route and the value at its far end
class DelayLine {
 public:
  void setup(Time delay) { delay_ = delay; }
  // the time the change arrives, or -1 for no change
  Time drive(Time now, bool value);
  bool at(Time now);

 private:
  Time delay_ = 0;
  bool driven_ = false;
  bool value_ = false;
  std::deque<std::pair<Time, bool>> changes_;
};

struct Route {
  DelayLine req;
  DelayLine ack;
  std::array<DelayLine, kWordBits> data;
};

class Bench {
 public:
  explicit Bench(const BenchSetup& setup);
  ~Bench();

  Board& board() { return board_; }
  Vtb_link_top& top() { return *top_; }
  Time now() const { return now_; }
  Time period(int unit) const { return setup_.units[unit].period; }

  void run_until(Time end);
  // every unit idle for a while and every insert loaded, false at the limit
  bool drain(Time limit);
  bool inserts_done() const;

  // the controllers insert words only once the traffic is started
  void start_traffic() { traffic_ = true; }
  void schedule_pin(int unit, Time when, bool high);
  void stop_clock(int unit) { clock_on_[unit] = false; }
  void set_check(uint8_t mask);
  // drives a unit's m_link_ack from the bench, -1 gives it back to its route
  void force_ack(int unit, int value) { forced_ack_[unit] = value; }

  // rising edges of a unit after its controller has acted
  std::function<void(int unit)> on_rise;
  // reset pin edges, before the pin changes
  std::function<void(int unit, bool high)> on_pin;

  const std::vector<Time>& load_times(int unit) const { return load_times_[unit]; }
  bool active(int unit) const;
  bool pin(int unit) const { return pin_[unit]; }

  // pins of one unit
  struct Pins {
    uint8_t* clk;
    uint8_t* rst_n_pin;
    uint8_t* bypass_en;
    uint8_t* link_en;
    uint8_t* rst_n;
    uint8_t* s_link_req;
    uint64_t* s_link_data;
    uint8_t* s_link_ack;
    uint8_t* m_link_req;
    uint64_t* m_link_data;
    uint8_t* m_link_ack;
    uint8_t* rx_valid;
    uint64_t* rx_word;
    uint8_t* rx_take;
    uint8_t* rx_forward;
    uint8_t* tx_valid;
    uint64_t* tx_word;
    uint8_t* tx_ready;
  };
  const Pins& pins(int unit) const { return pins_[unit]; }
  void eval();

 private:
  struct Controller {
    bool holding = false;
    bool forward = false;
    int wait     = 0;
    Time shown   = 0;  // when the word came up on rx_valid
  };

  void step();
  void record(int unit);
  void control(int unit);
  void route_inputs();
  void drive_routes();
  Time next_time() const;

  BenchSetup setup_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_link_top> top_;
  std::array<Pins, kUnits> pins_;
  Board board_;
  std::mt19937 rng_;

  Time now_ = 0;
  bool traffic_ = false;
  std::array<Time, kUnits> next_edge_;
  std::array<bool, kUnits> clock_on_;
  std::array<bool, kUnits> pin_;
  std::array<int, kUnits> forced_ack_;
  std::array<int, kUnits> downstream_;
  std::array<Route, kUnits> routes_;  // the route into each unit
  std::priority_queue<Time, std::vector<Time>, std::greater<Time>> arrivals_;
  std::multimap<Time, std::pair<int, bool>> pin_events_;
  std::array<Controller, kUnits> controllers_;
  std::array<std::vector<Time>, kUnits> load_times_;
};

}  // namespace fuse_link

#endif
