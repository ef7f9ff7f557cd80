// ============================================================================
// link_bench.cpp : clocks, routes and fuse controllers of the link bench
// ============================================================================
#include "link_bench.h"

#include <algorithm>

#include "Vtb_link_top.h"
#include "coverage_dump.h"
#include "verilated.h"

namespace fuse_link {

// ----------------------------------------------------------------------------
// Delay lines
// ----------------------------------------------------------------------------
Time DelayLine::drive(Time now, bool value) {
  if (value == driven_) return -1;
  driven_ = value;
  changes_.push_back({now + delay_, value});
  return now + delay_;
}

// The bench asks for ever later times, so arrived changes are dropped.
bool DelayLine::at(Time now) {
  while (!changes_.empty() && changes_.front().first <= now) {
    value_ = changes_.front().second;
    changes_.pop_front();
  }
  return value_;
}

// ----------------------------------------------------------------------------
// Setup
// ----------------------------------------------------------------------------
#define LINK_PINS(k)                                                                               \
  Pins {                                                                                           \
    &top_->clk_##k, &top_->rst_n_pin_##k, &top_->bypass_en_##k, &top_->link_en_##k,               \
        &top_->rst_n_##k, &top_->s_link_req_##k, &top_->s_link_data_##k, &top_->s_link_ack_##k,  \
        &top_->m_link_req_##k, &top_->m_link_data_##k, &top_->m_link_ack_##k, &top_->rx_valid_##k, \
        &top_->rx_word_##k, &top_->rx_take_##k, &top_->rx_forward_##k, &top_->tx_valid_##k,        \
        &top_->tx_word_##k, &top_->tx_ready_##k                                                    \
  }

namespace {

std::vector<Role> roles_of(const BenchSetup& setup) {
  std::vector<Role> roles;
  for (const auto& u : setup.units) roles.push_back(u.role);
  return roles;
}

}  // namespace

Bench::Bench(const BenchSetup& setup)
    : setup_(setup),
      context_(new VerilatedContext),
      top_(new Vtb_link_top(context_.get())),
      board_(roles_of(setup), std::vector<int>(setup.upstream.begin(), setup.upstream.end()), setup.strict),
      rng_(setup.seed) {
  pins_ = {{LINK_PINS(0), LINK_PINS(1), LINK_PINS(2)}};

  // every unit starts with its reset pin low
  for (int unit = 0; unit < kUnits; ++unit) {
    const UnitSetup& u = setup.units[unit];
    const Pins& p = pins_[unit];
    *p.clk = 0;
    *p.rst_n_pin = 0;
    *p.bypass_en = u.bypass_en;
    *p.link_en = u.link_en;
    *p.rx_take = 0;
    *p.rx_forward = 0;
    *p.tx_valid = 0;
    next_edge_[unit] = u.phase;
    clock_on_[unit] = u.role != Role::kIdle || u.link_en;
    pin_[unit] = false;
    forced_ack_[unit] = -1;
    downstream_[unit] = -1;
  }
  for (int unit = 0; unit < kUnits; ++unit) {
    if (setup.upstream[unit] >= 0) downstream_[setup.upstream[unit]] = unit;
  }

  // routes, each with its own delays
  std::uniform_int_distribution<Time> wire(setup.wire_delay_min, setup.wire_delay_max);
  std::bernoulli_distribution coin(0.5);
  for (int unit = 0; unit < kUnits; ++unit) {
    const int sender = setup.upstream[unit];
    if (sender < 0) continue;
    Route& route = routes_[unit];
    const Time req = wire(rng_);
    route.req.setup(req);
    route.ack.setup(wire(rng_));
    Time skew = setup.units[sender].period - kMarginPs;
    if (setup.skew_limit > 0) skew = std::min(skew, setup.skew_limit);
    std::uniform_int_distribution<Time> spread(0, req + skew);
    for (auto& bit : route.data) {
      switch (setup.data) {
        case DataDelay::kRandom: bit.setup(spread(rng_)); break;
        case DataDelay::kMax: bit.setup(req + skew); break;
        case DataDelay::kSplit: bit.setup(coin(rng_) ? req + skew : 0); break;
        case DataDelay::kLate: bit.setup(req + skew + setup.data_late); break;
      }
    }
  }

  top_->check_en = 0;
  eval();
}

Bench::~Bench() {
  top_->final();
  smb_write_coverage(context_.get());
}

void Bench::eval() {
  context_->time(uint64_t(now_));
  top_->eval();
}

void Bench::set_check(uint8_t mask) {
  top_->check_en = mask;
  eval();
}

bool Bench::active(int unit) const { return *pins_[unit].rst_n && *pins_[unit].link_en; }

void Bench::schedule_pin(int unit, Time when, bool high) { pin_events_.insert({when, {unit, high}}); }

// ----------------------------------------------------------------------------
// Event loop
// ----------------------------------------------------------------------------
Time Bench::next_time() const {
  Time next = kForever;
  for (int unit = 0; unit < kUnits; ++unit) {
    if (clock_on_[unit]) next = std::min(next, next_edge_[unit]);
  }
  if (!arrivals_.empty()) next = std::min(next, arrivals_.top());
  if (!pin_events_.empty()) next = std::min(next, pin_events_.begin()->first);
  return next;
}

void Bench::run_until(Time end) {
  while (next_time() <= end) step();
  now_ = std::max(now_, end);
}

// Clock edges sample the inputs from before the event time. Route arrivals
// and pin changes at the same time apply after the edges, and the fuse
// controllers act last, as registered logic would.
void Bench::step() {
  now_ = next_time();
  while (!arrivals_.empty() && arrivals_.top() <= now_) arrivals_.pop();

  std::vector<int> rising;
  bool edges = false;
  for (int unit = 0; unit < kUnits; ++unit) {
    if (!clock_on_[unit] || next_edge_[unit] != now_) continue;
    const Time half = setup_.units[unit].period / 2;
    if (*pins_[unit].clk) {
      *pins_[unit].clk = 0;
      next_edge_[unit] = now_ + setup_.units[unit].period - half;
    } else {
      record(unit);
      rising.push_back(unit);
      next_edge_[unit] = now_ + half;
    }
    edges = true;
  }
  for (int unit : rising) *pins_[unit].clk = 1;
  if (edges) eval();

  while (!pin_events_.empty() && pin_events_.begin()->first <= now_) {
    const auto event = pin_events_.begin()->second;
    pin_events_.erase(pin_events_.begin());
    if (pin_[event.first] == event.second) continue;
    if (on_pin) on_pin(event.first, event.second);
    pin_[event.first] = event.second;
    *pins_[event.first].rst_n_pin = event.second;
  }
  route_inputs();
  eval();

  for (int unit : rising) control(unit);
  if (!rising.empty()) eval();

  drive_routes();
  for (int unit : rising) {
    if (on_rise) on_rise(unit);
  }
}

// ----------------------------------------------------------------------------
// Routes
// ----------------------------------------------------------------------------
void Bench::route_inputs() {
  for (int unit = 0; unit < kUnits; ++unit) {
    const Pins& p = pins_[unit];
    Route& in = routes_[unit];
    if (setup_.upstream[unit] >= 0) {
      *p.s_link_req = in.req.at(now_);
      uint64_t data = 0;
      for (int bit = 0; bit < kWordBits; ++bit) data |= uint64_t(in.data[bit].at(now_)) << bit;
      *p.s_link_data = data;
    } else {
      *p.s_link_req = 0;
      *p.s_link_data = 0;
    }
    const int next = downstream_[unit];
    if (forced_ack_[unit] >= 0) {
      *p.m_link_ack = uint8_t(forced_ack_[unit]);
    } else {
      *p.m_link_ack = next >= 0 ? routes_[next].ack.at(now_) : 0;
    }
  }
}

// The outputs are sampled after every event, which is where the bypass can
// change them without a clock.
void Bench::drive_routes() {
  for (int unit = 0; unit < kUnits; ++unit) {
    const int sender = setup_.upstream[unit];
    if (sender < 0) continue;
    Route& in = routes_[unit];
    const Pins& from = pins_[sender];
    std::vector<Time> times;
    times.push_back(in.req.drive(now_, *from.m_link_req));
    times.push_back(in.ack.drive(now_, *pins_[unit].s_link_ack));
    for (int bit = 0; bit < kWordBits; ++bit) {
      times.push_back(in.data[bit].drive(now_, (*from.m_link_data >> bit) & 1));
    }
    for (Time t : times) {
      if (t >= 0) arrivals_.push(t);
    }
  }
}

// ----------------------------------------------------------------------------
// Transactions
// ----------------------------------------------------------------------------
// The values before a rising edge decide what the edge does.
void Bench::record(int unit) {
  const Pins& p = pins_[unit];
  if (!*p.link_en) return;
  if (!*p.rst_n) {
    board_.reset_applied(unit);
    return;
  }
  if (*p.tx_ready) board_.freed(unit);

  // the scoreboard loads its own copy of a forwarded word
  const bool take = *p.rx_valid && *p.rx_take;
  const bool forward = take && *p.rx_forward;
  if (take) board_.taken(unit, *p.rx_word, forward, controllers_[unit].shown, 64 * setup_.units[unit].period);
  if (*p.tx_ready && (forward || *p.tx_valid)) {
    board_.loaded(unit, *p.tx_word);
    load_times_[unit].push_back(now_);
  }
}

// A fuse controller that takes every word after a random wait, forwards the
// words of other units as a relay, and inserts its own words.
void Bench::control(int unit) {
  const Pins& p = pins_[unit];
  const UnitSetup& u = setup_.units[unit];
  Controller& c = controllers_[unit];
  *p.rx_take = 0;
  *p.rx_forward = 0;
  *p.tx_valid = 0;
  if (!active(unit)) {
    c.holding = false;
    return;
  }

  std::uniform_int_distribution<int> percent(0, 99);
  if (*p.rx_valid) {
    if (!c.holding) {
      const WordId id = decode_word(*p.rx_word);
      c.holding = true;
      c.shown = now_;
      c.forward = u.role == Role::kRelay && id.origin != unit && percent(rng_) >= u.drop_percent;
      c.wait = std::uniform_int_distribution<int>(0, u.take_delay_max)(rng_);
    }
    if (c.wait > 0) {
      c.wait--;
    } else if (!c.forward || *p.tx_ready) {
      *p.rx_take = 1;
      *p.rx_forward = c.forward;
      c.holding = false;
    }
  }

  if (traffic_ && !*p.rx_take && *p.tx_ready && board_.inserted(unit) < u.insert_words &&
      percent(rng_) < u.insert_percent) {
    *p.tx_valid = 1;
    *p.tx_word = make_word(unit, board_.inserted(unit));
  }
}

// ----------------------------------------------------------------------------
// Drain
// ----------------------------------------------------------------------------
bool Bench::inserts_done() const {
  for (int unit = 0; unit < kUnits; ++unit) {
    if (board_.inserted(unit) < setup_.units[unit].insert_words) return false;
  }
  return true;
}

bool Bench::drain(Time limit) {
  Time slowest = 0;
  for (const auto& u : setup_.units) slowest = std::max(slowest, u.period);
  Time quiet_since = -1;
  while (now_ < limit) {
    run_until(now_ + slowest);
    bool quiet = inserts_done() && arrivals_.empty();
    for (int unit = 0; unit < kUnits && quiet; ++unit) {
      const Pins& p = pins_[unit];
      if (setup_.units[unit].role == Role::kIdle) continue;
      quiet = !*p.rx_valid && !*p.m_link_req && !*p.s_link_ack && (!active(unit) || *p.tx_ready);
    }
    if (!quiet) {
      quiet_since = -1;
    } else if (quiet_since < 0) {
      quiet_since = now_;
    } else if (now_ - quiet_since >= 64 * slowest) {
      return true;
    }
  }
  return false;
}

}  // namespace fuse_link
