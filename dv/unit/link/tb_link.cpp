// ============================================================================
// tb_link.cpp : fuse link unit testbench
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <functional>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_link_top.h"
#include "coverage_dump.h"
#include "link_bench.h"
#include "verilated.h"

using namespace fuse_link;

namespace {

struct Failure {
  std::string msg;
};

[[noreturn]] void fail(const std::string& msg) { throw Failure{msg}; }

void expect(bool ok, const std::string& msg) {
  if (!ok) fail(msg);
}

bool verbose = false;

// ----------------------------------------------------------------------------
// Clock sets
// ----------------------------------------------------------------------------
// Periods in picoseconds. The slowest clock is four times the fastest, the
// ratio limit of the ring.
constexpr Time kEqual[kUnits] = {kTilePs, kTilePs, kTilePs};
constexpr Time kSpread[kUnits] = {kTilePs, 4690, 4 * kTilePs};
constexpr Time kSpreadReverse[kUnits] = {4 * kTilePs, 4690, kTilePs};

void set_clocks(BenchSetup& setup, const Time (&periods)[kUnits], std::mt19937& rng) {
  for (int unit = 0; unit < kUnits; ++unit) {
    setup.units[unit].period = periods[unit];
    setup.units[unit].phase = std::uniform_int_distribution<Time>(0, periods[unit] - 1)(rng);
  }
}

Time slowest(const BenchSetup& setup) {
  Time slow = 0;
  for (const auto& u : setup.units) {
    if (u.role != Role::kIdle) slow = std::max(slow, u.period);
  }
  return slow;
}

Time fastest(const BenchSetup& setup) {
  Time fast = kForever;
  for (const auto& u : setup.units) {
    if (u.role != Role::kIdle) fast = std::min(fast, u.period);
  }
  return fast;
}

// ----------------------------------------------------------------------------
// Topologies
// ----------------------------------------------------------------------------
// A ring of three: unit 0 takes every word off the ring as the primary does,
// units 1 and 2 forward or drop the words of the others, and all insert.
BenchSetup ring_setup(const Time (&periods)[kUnits], uint32_t seed, uint32_t words) {
  BenchSetup setup;
  std::mt19937 rng(seed * 7919u);
  setup.seed = seed;
  set_clocks(setup, periods, rng);
  setup.upstream = {{2, 0, 1}};
  for (int unit = 0; unit < kUnits; ++unit) {
    UnitSetup& u = setup.units[unit];
    u.role = unit == 0 ? Role::kSink : Role::kRelay;
    u.bypass_en = unit != 0;
    u.insert_words = words;
    u.insert_percent = 10 + 30 * unit;
    u.take_delay_max = 12;
    u.drop_percent = 20;
  }
  return setup;
}

// Unit 0 sends to unit 1, and unit 2 is unused.
BenchSetup chain_setup(Time sender, Time receiver, uint32_t seed, uint32_t words) {
  BenchSetup setup;
  std::mt19937 rng(seed * 104729u);
  setup.seed = seed;
  const Time periods[kUnits] = {sender, receiver, kTilePs};
  set_clocks(setup, periods, rng);
  setup.upstream = {{-1, 0, -1}};
  setup.units[0].role = Role::kRelay;
  setup.units[0].insert_words = words;
  setup.units[0].insert_percent = 60;
  setup.units[1].role = Role::kSink;
  setup.units[1].take_delay_max = 8;
  setup.units[2].link_en = false;
  return setup;
}

// ----------------------------------------------------------------------------
// Traffic runs
// ----------------------------------------------------------------------------
// The reset pin stays low for at least three cycles of the tile, so that
// the synchronized reset always follows it.
struct Resets {
  std::vector<int> tiles;  // tiles that are reset, one at a time
  int next_loads = 0;      // words loaded after an edge that count as in flight
  int hold_min   = 3;      // pin low time in cycles of the tile
  int hold_max   = 40;
  int gap_min    = 100;    // cycles of the slowest clock between resets
  int gap_max    = 1500;
};

struct RunResult {
  Anomalies anomalies;
  int resets = 0;
  int words  = 0;
};

uint8_t ring_links(const BenchSetup& setup) {
  uint8_t mask = 0;
  const int senders[kUnits] = {0, 1, 2};
  const int receivers[kUnits] = {1, 2, 0};
  for (int link = 0; link < kUnits; ++link) {
    if (setup.upstream[receivers[link]] == senders[link]) mask |= uint8_t(1u << link);
  }
  return mask;
}

// The links of the checkers that touch a tile
uint8_t links_of(int tile) { return uint8_t((1u << tile) | (1u << ((tile + 2) % kUnits))); }

// Every unit has seen its synchronized reset before the first one leaves it.
void release_all(Bench& bench, const BenchSetup& setup, std::mt19937& rng) {
  const Time start = 4 * slowest(setup);
  Time end = 0;
  for (int unit = 0; unit < kUnits; ++unit) {
    if (!setup.units[unit].link_en && setup.units[unit].role == Role::kIdle) continue;
    const Time period = setup.units[unit].period;
    const Time when = start + std::uniform_int_distribution<Time>(0, 5 * period)(rng);
    bench.schedule_pin(unit, when, true);
    end = std::max(end, when + 8 * period);
  }
  bench.run_until(end);
  bench.start_traffic();
}

void check_board(const std::string& name, Board& board) {
  board.finish();
  if (board.errors().empty()) return;
  std::string text = name + ":";
  for (const auto& e : board.errors()) text += " " + e + ";";
  fail(text);
}

void report(const std::string& name, const Board& board, const RunResult& result) {
  if (!verbose) return;
  printf("  %s: %d words at the sink, %d resets, %d lost, %d repeated, %d mixed\n", name.c_str(),
         board.words_at_sink(), result.resets, result.anomalies.lost, result.anomalies.repeated,
         result.anomalies.mixed);
}

// The link properties run on every link that no reset touches.
RunResult run_traffic(const std::string& name, BenchSetup setup, const Resets& resets = Resets()) {
  std::mt19937 rng(setup.seed * 31337u);
  setup.strict = resets.tiles.empty();
  Bench bench(setup);
  release_all(bench, setup, rng);

  uint8_t checks = ring_links(setup);
  for (int tile : resets.tiles) checks &= uint8_t(~links_of(tile));
  bench.set_check(checks);

  RunResult result;
  bench.board().set_next_loads(resets.next_loads);
  bench.on_pin = [&](int tile, bool) { bench.board().reset_edge(tile, bench.now()); };

  // traffic, with one reset at a time until most words are sent
  const Time slow = slowest(setup);
  uint32_t total = 0;
  for (const auto& u : setup.units) total += u.insert_words;
  const Time limit = bench.now() + Time(total + 100) * 64 * slow;
  Time next_reset = bench.now() + std::uniform_int_distribution<Time>(resets.gap_min, resets.gap_max)(rng) * slow;
  while (!bench.inserts_done() && bench.now() < limit) {
    bench.run_until(bench.now() + 16 * slow);
    uint32_t sent = 0;
    for (int unit = 0; unit < kUnits; ++unit) sent += bench.board().inserted(unit);
    if (resets.tiles.empty() || bench.now() < next_reset || sent * 10 > total * 9) continue;

    const int tile = resets.tiles[std::uniform_int_distribution<size_t>(0, resets.tiles.size() - 1)(rng)];
    const Time period = setup.units[tile].period;
    const Time fall = bench.now() + std::uniform_int_distribution<Time>(0, period)(rng);
    const Time rise = fall + std::uniform_int_distribution<Time>(resets.hold_min * period, resets.hold_max * period)(rng);
    bench.schedule_pin(tile, fall, false);
    bench.schedule_pin(tile, rise, true);
    result.resets++;
    next_reset = rise + std::uniform_int_distribution<Time>(resets.gap_min, resets.gap_max)(rng) * slow;
  }
  expect(bench.inserts_done(), name + ": inserts did not finish");
  expect(bench.drain(bench.now() + 4096 * slow), name + ": the units did not drain");

  Board& board = bench.board();
  check_board(name, board);
  result.anomalies = board.anomalies();
  result.words = board.words_at_sink();
  expect(result.words > 0, name + ": no word reached the sink");
  report(name, board, result);
  return result;
}

std::string tag(const char* what, uint32_t seed) { return std::string(what) + " seed " + std::to_string(seed); }

// ----------------------------------------------------------------------------
// Standalone tile
// ----------------------------------------------------------------------------
// With link_en low every output stays zero whatever the inputs and the
// reset pin do.
void test_standalone() {
  VerilatedContext context;
  Vtb_link_top top(&context);
  std::mt19937_64 rng(5);
  top.link_en_0 = 0;
  top.bypass_en_0 = 1;
  top.check_en = 0;
  for (int cycle = 0; cycle < 4000; ++cycle) {
    for (int level = 1; level >= 0; --level) {
      top.clk_0 = uint8_t(level);
      top.rst_n_pin_0 = cycle < 4 ? 0 : uint8_t((rng() % 16) != 0);
      top.s_link_req_0 = rng() & 1;
      top.s_link_data_0 = rng() & kWordMask;
      top.m_link_ack_0 = rng() & 1;
      top.rx_take_0 = rng() & 1;
      top.rx_forward_0 = rng() & 1;
      top.tx_valid_0 = rng() & 1;
      top.tx_word_0 = rng() & kWordMask;
      top.eval();
      const bool zero = !top.s_link_ack_0 && !top.m_link_req_0 && top.m_link_data_0 == 0 && !top.rx_valid_0 &&
                        top.rx_word_0 == 0 && !top.tx_ready_0;
      expect(zero, "an output is nonzero with link_en low in cycle " + std::to_string(cycle));
    }
  }
  smb_write_coverage(&context);
}

// ----------------------------------------------------------------------------
// Reset values and the settle rule
// ----------------------------------------------------------------------------
// The sender is held by the bench's acknowledge. A stale acknowledge that is
// high across the reset must keep the request low until the synchronizer has
// passed the low level, and in no case may the request rise in the first
// four cycles after the reset.
void test_settle() {
  for (int stale = 0; stale <= 1; ++stale) {
    BenchSetup setup = chain_setup(kTilePs, kTilePs, 11 + stale, 4);
    setup.upstream = {{-1, -1, -1}};
    setup.units[0].insert_percent = 100;
    setup.units[1].role = Role::kIdle;
    setup.units[1].link_en = false;
    Bench bench(setup);
    const Time period = kTilePs;
    const Bench::Pins& p = bench.pins(0);
    bench.force_ack(0, stale);
    bench.start_traffic();

    // in reset, with the pin low and no bypass
    bench.run_until(10 * period);
    expect(!*p.rst_n, "the synchronized reset is not low");
    expect(!*p.m_link_req && !*p.s_link_ack && *p.m_link_data == 0 && !*p.tx_ready && !*p.rx_valid,
           "an output is not at its reset value");

    // count the cycles after the synchronized reset rises
    int cycle = -1;
    int req_cycle = -1;
    int ack_low_cycle = stale ? -1 : 0;
    bench.on_rise = [&](int unit) {
      if (unit != 0) return;
      if (cycle >= 0 || *p.rst_n) cycle++;
      if (req_cycle < 0 && *p.m_link_req) req_cycle = cycle;
    };
    bench.schedule_pin(0, 12 * period + period / 3, true);
    bench.run_until(40 * period);
    if (stale) {
      expect(req_cycle < 0, "the request rose while a stale acknowledge was high");
      ack_low_cycle = cycle;
      bench.force_ack(0, 0);
      bench.run_until(80 * period);
    }
    // The acknowledge is low in the synchronizer output two edges after the
    // pin, and the request can rise at the edge after that cycle at the
    // earliest.
    expect(req_cycle >= 4, "the request rose in cycle " + std::to_string(req_cycle) + " after the reset");
    expect(req_cycle >= ack_low_cycle + 3, "the request rose " + std::to_string(req_cycle - ack_low_cycle) +
                                               " cycles after the acknowledge fell");

    // the handshake then runs on the bench's acknowledge
    bench.force_ack(0, 1);
    bench.run_until(bench.now() + 10 * period);
    expect(!*p.m_link_req, "the request stayed high after the acknowledge");
    expect(!*p.tx_ready, "the output register was freed with the acknowledge high");
    bench.force_ack(0, 0);
    bench.run_until(bench.now() + 10 * period);
    expect(*p.tx_ready || *p.m_link_req, "the output register was not freed");

    // a reset in mid-handshake zeroes the output register
    bench.run_until(bench.now() + 40 * period);
    expect(*p.m_link_req && *p.m_link_data != 0, "no word waits for its acknowledge");
    bench.schedule_pin(0, bench.now() + period / 2, false);
    bench.run_until(bench.now() + 4 * period);
    expect(!*p.rst_n && !*p.m_link_req && *p.m_link_data == 0 && !*p.tx_ready, "the reset left the output register");
  }
}

// ----------------------------------------------------------------------------
// Word rate
// ----------------------------------------------------------------------------
// A sender with a word always ready and a receiver that takes every word at
// once pass a word in at most 16 cycles of the slower clock. Route delays
// stay below 0.4 of the faster period, as the count assumes short routes.
void test_rate() {
  const std::pair<Time, Time> clocks[] = {
      {kTilePs, kTilePs}, {kTilePs, kTilePs}, {kTilePs, kTilePs}, {kTilePs, 4 * kTilePs},
      {4 * kTilePs, kTilePs}, {kTilePs, 4690}, {kTilePs, kTilePs + 37},
  };
  uint32_t seed = 0;
  for (const auto& clock : clocks) {
    ++seed;
    BenchSetup setup = chain_setup(clock.first, clock.second, seed, 200);
    setup.units[0].insert_percent = 100;
    setup.units[1].take_delay_max = 0;
    setup.wire_delay_max = std::min(clock.first, clock.second) * 4 / 10;
    const std::string name = tag("rate", seed);
    std::mt19937 rng(seed);
    Bench bench(setup);
    release_all(bench, setup, rng);
    bench.set_check(ring_links(setup));
    expect(bench.drain(bench.now() + 300 * 64 * slowest(setup)), name + ": the units did not drain");
    check_board(name, bench.board());

    const auto& loads = bench.load_times(0);
    expect(loads.size() == 200, name + ": not every word was loaded");
    const Time limit = 16 * std::max(clock.first, clock.second);
    Time worst = 0;
    for (size_t k = 1; k < loads.size(); ++k) worst = std::max(worst, loads[k] - loads[k - 1]);
    expect(worst <= limit, name + ": a word took " + std::to_string(worst) + " ps, above " + std::to_string(limit));
    if (verbose) printf("  %s: %.2f slow cycles per word at most\n", name.c_str(), double(worst) / std::max(clock.first, clock.second));
  }
}

// ----------------------------------------------------------------------------
// Ring traffic
// ----------------------------------------------------------------------------
void test_ring_equal() {
  for (uint32_t seed = 1; seed <= 3; ++seed) run_traffic(tag("ring equal", seed), ring_setup(kEqual, seed, 1500));
}

void test_ring_spread() {
  for (uint32_t seed = 1; seed <= 3; ++seed) {
    run_traffic(tag("ring spread", seed), ring_setup(kSpread, seed, 1500));
    run_traffic(tag("ring spread reversed", seed), ring_setup(kSpreadReverse, seed, 1500));
  }
}

// every data bit of every route as late as the margin allows, or split
// between no delay and the margin
void test_ring_margin() {
  for (uint32_t seed = 1; seed <= 2; ++seed) {
    for (DataDelay data : {DataDelay::kMax, DataDelay::kSplit}) {
      for (const auto* periods : {&kSpread, &kSpreadReverse, &kEqual}) {
        BenchSetup setup = ring_setup(*periods, seed, 800);
        setup.data = data;
        setup.wire_delay_max = 3000;
        run_traffic(tag(data == DataDelay::kMax ? "margin max" : "margin split", seed), setup);
      }
    }
  }
}

// The same route with the data a few receiver cycles beyond the margin must
// show up in the scoreboard, which shows that the delays reach the capture.
void test_late_data_detected() {
  for (uint32_t seed = 1; seed <= 2; ++seed) {
    BenchSetup setup = chain_setup(kTilePs, kTilePs, seed, 200);
    setup.data = DataDelay::kLate;
    setup.data_late = 8 * kTilePs;
    setup.strict = true;
    std::mt19937 rng(seed);
    Bench bench(setup);
    release_all(bench, setup, rng);
    bench.drain(bench.now() + 200 * 64 * kTilePs);
    bench.board().finish();
    expect(!bench.board().errors().empty(), tag("late data", seed) + ": data beyond the margin went unnoticed");
  }
}

// ----------------------------------------------------------------------------
// Resets of one end
// ----------------------------------------------------------------------------
// A sender reset can lose the word in its output register or, through an
// acknowledge that the receiver raises late for that word, the first word it
// loads after the reset. It can repeat nothing, and a word captured while the
// register is zeroed counts as the lost word. So every reset loses at most
// one word.
void test_reset_sender() {
  const std::pair<Time, Time> clocks[] = {{kTilePs, kTilePs}, {4 * kTilePs, kTilePs}, {kTilePs, 4 * kTilePs}};
  uint32_t seed = 0;
  for (const auto& clock : clocks) {
    ++seed;
    BenchSetup setup = chain_setup(clock.first, clock.second, seed, 3000);
    setup.units[1].take_delay_max = 20;
    Resets resets;
    resets.tiles = {0};
    resets.gap_min = 20;
    resets.gap_max = 200;
    const std::string name = tag("sender reset", seed);
    const RunResult r = run_traffic(name, setup, resets);
    expect(r.anomalies.repeated == 0, name + ": a word was repeated");
    expect(r.anomalies.lost <= r.resets,
           name + ": " + std::to_string(r.anomalies.lost) + " words lost in " + std::to_string(r.resets) + " resets");
    expect(r.anomalies.mixed <= r.anomalies.lost, name + ": a mixed word replaced no lost word");
    expect(r.resets >= 20, name + ": too few resets");
  }
}

// A receiver reset can repeat the word that the sender still holds, which
// the receiver took before the reset. It can lose nothing.
void test_reset_receiver() {
  const std::pair<Time, Time> clocks[] = {{kTilePs, kTilePs}, {4 * kTilePs, kTilePs}, {kTilePs, 4 * kTilePs}};
  uint32_t seed = 10;
  for (const auto& clock : clocks) {
    ++seed;
    BenchSetup setup = chain_setup(clock.first, clock.second, seed, 3000);
    setup.units[1].take_delay_max = 20;
    Resets resets;
    resets.tiles = {1};
    resets.gap_min = 20;
    resets.gap_max = 200;
    const std::string name = tag("receiver reset", seed);
    const RunResult r = run_traffic(name, setup, resets);
    expect(r.anomalies.lost == 0 && r.anomalies.mixed == 0, name + ": a word was lost");
    expect(r.anomalies.repeated <= r.resets, name + ": more repeats than resets");
    expect(r.resets >= 20, name + ": too few resets");
  }
}

// ----------------------------------------------------------------------------
// Ring resets and the bypass
// ----------------------------------------------------------------------------
// Any tile is reset in mid-traffic. The secondaries pass the link through
// while their pin is low and the primary stalls the ring. The scoreboard
// holds every word outside the reset edges to the strict rules. The data
// skew of a route is held to half the margin, so that a word through a
// bypassed tile still meets the margin of its sender.
void test_ring_reset() {
  uint32_t seed = 20;
  for (const auto* periods : {&kEqual, &kSpread, &kSpreadReverse}) {
    for (int round = 0; round < 2; ++round) {
      ++seed;
      BenchSetup setup = ring_setup(*periods, seed, 2500);
      setup.skew_limit = (fastest(setup) - kMarginPs) / 2;
      Resets resets;
      resets.tiles = {0, 1, 2};
      resets.next_loads = 2;
      resets.hold_max = round % 2 == 0 ? 40 : 400;
      run_traffic(tag("ring reset", seed), setup, resets);
    }
  }
}

// A secondary held in reset with its clock stopped passes the link through,
// and the two other units run a strict ring around it.
void test_bypass_held() {
  for (uint32_t seed = 1; seed <= 3; ++seed) {
    for (int held = 1; held <= 2; ++held) {
      BenchSetup setup = ring_setup(seed == 2 ? kSpread : kEqual, seed, 1500);
      setup.skew_limit = (fastest(setup) - kMarginPs) / 2;
      setup.units[held].insert_words = 0;
      const std::string name = tag(held == 1 ? "bypass held 1" : "bypass held 2", seed);
      std::mt19937 rng(seed);
      Bench bench(setup);
      const int feeder = setup.upstream[held];
      const int next = (held + 1) % kUnits;
      std::vector<int> upstream = {setup.upstream[0], setup.upstream[1], setup.upstream[2]};
      upstream[next] = feeder;
      upstream[held] = -1;
      bench.board().set_upstream(upstream);

      // the held tile sees a few clock edges in reset before its clock stops
      for (int unit = 0; unit < kUnits; ++unit) {
        if (unit != held) bench.schedule_pin(unit, (6 + 2 * unit) * setup.units[unit].period, true);
      }
      bench.run_until(20 * slowest(setup));
      bench.stop_clock(held);
      bench.start_traffic();
      bench.set_check(uint8_t(~links_of(held)) & 7);

      const Bench::Pins& p = bench.pins(held);
      bench.on_rise = [&](int) {
        const bool through = *p.m_link_req == *p.s_link_req && *p.m_link_data == *p.s_link_data &&
                             *p.s_link_ack == *p.m_link_ack;
        if (!through || *p.rx_valid || *p.tx_ready) fail(name + ": the held tile does not pass the link through");
      };
      expect(bench.drain(bench.now() + 1500 * 64 * slowest(setup)), name + ": the units did not drain");
      check_board(name, bench.board());
      expect(bench.board().words_at_sink() > 500, name + ": too few words reached the sink");
    }
  }
}

// ----------------------------------------------------------------------------
// Registry
// ----------------------------------------------------------------------------
using Test = std::pair<std::string, std::function<void()>>;

const std::vector<Test>& registry() {
  static const std::vector<Test> tests = {
      {"standalone", test_standalone},
      {"settle", test_settle},
      {"rate", test_rate},
      {"ring_equal", test_ring_equal},
      {"ring_spread", test_ring_spread},
      {"ring_margin", test_ring_margin},
      {"late_data_detected", test_late_data_detected},
      {"reset_sender", test_reset_sender},
      {"reset_receiver", test_reset_receiver},
      {"ring_reset", test_ring_reset},
      {"bypass_held", test_bypass_held},
  };
  return tests;
}

}  // namespace

int main(int argc, char** argv) {
  // plain names or --test NAME select tests, --list prints the names and
  // --verbose prints the word and reset counts of every run
  std::vector<std::string> only;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--list") {
      for (auto& t : registry()) printf("%s\n", t.first.c_str());
      return 0;
    }
    if (arg == "--test" && k + 1 < argc) {
      only.push_back(argv[++k]);
    } else if (arg == "--verbose") {
      verbose = true;
    } else if ((arg == "--seed" || arg == "--trace") && k + 1 < argc) {
      ++k;
    } else if (arg.rfind("--", 0) != 0) {
      only.push_back(arg);
    }
  }
  int passed = 0, failed = 0;
  for (auto& t : registry()) {
    if (!only.empty() && std::find(only.begin(), only.end(), t.first) == only.end()) continue;
    int fds[2];
    if (pipe(fds) != 0) return 2;
    fflush(stdout);
    const pid_t pid = fork();
    if (pid == 0) {
      close(fds[0]);
      std::string msg;
      int rc = 0;
      try {
        t.second();
      } catch (const Failure& f) {
        msg = f.msg;
        rc = 1;
      } catch (const std::exception& e) {
        msg = std::string("exception: ") + e.what();
        rc = 1;
      }
      fflush(stdout);
      if (!msg.empty() && write(fds[1], msg.data(), msg.size()) < 0) rc = 1;
      close(fds[1]);
      _exit(rc);
    }
    close(fds[1]);
    std::string msg;
    char buf[256];
    ssize_t n;
    while ((n = read(fds[0], buf, sizeof buf)) > 0) msg.append(buf, size_t(n));
    close(fds[0]);
    int status = 0;
    waitpid(pid, &status, 0);
    const bool ok = WIFEXITED(status) && WEXITSTATUS(status) == 0;
    if (ok) {
      printf("PASS %s\n", t.first.c_str());
      passed++;
    } else {
      if (msg.empty()) msg = "simulation stopped (assertion or crash)";
      printf("FAIL %s: %s\n", t.first.c_str(), msg.c_str());
      failed++;
    }
  }
  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
