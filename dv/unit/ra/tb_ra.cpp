// ============================================================================
// tb_ra.cpp : RA slice unit testbench
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdio>
#include <functional>
#include <initializer_list>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "coverage_dump.h"
#include "ra_bench.h"
#include "ra_maps.h"
#include "repair_model.h"
#include "verilated.h"

using namespace ra;

namespace {

constexpr int kTargetSeeds   = 1000;
constexpr int kRerunSeeds    = 300;
constexpr int kTargetPercent = 98;
constexpr uint64_t kRunLimit = 4000000;

// --target-seeds widens the target run outside make test
int target_seeds = kTargetSeeds;

// ----------------------------------------------------------------------------
// Stimulus helpers
// ----------------------------------------------------------------------------
Bits io_bits(std::initializer_list<int> ios) {
  Bits bits;
  for (int io : ios) bits.set(io, true);
  return bits;
}

FailRead main_read(const RaShape& s, uint32_t row, uint32_t col, std::initializer_list<int> ios) {
  return {true, (row << s.col_bits) | col, io_bits(ios)};
}

FailRead spare_read(const RaShape& s, int spare_row, uint32_t col, std::initializer_list<int> ios) {
  const uint32_t addr = s.spare_rows == 2 ? (uint32_t(spare_row) << s.col_bits) | col : col;
  return {false, addr, io_bits(ios)};
}

SliceCycle read_cycle(const FailRead& read) {
  SliceCycle c;
  c.valid = true;
  c.main = read.main;
  c.addr = read.addr;
  c.vec = read.vec;
  return c;
}

SliceCycle pulse(bool clear, bool group_end, bool abort) {
  SliceCycle c;
  c.clear = clear;
  c.group_end = group_end;
  c.abort = abort;
  return c;
}

RepairRegister repair(uint32_t row_en, uint32_t row0, uint32_t row1, uint32_t col_en, uint32_t col0,
                      uint32_t col1) {
  RepairRegister rep;
  rep.row_en = row_en;
  rep.row[0] = row0;
  rep.row[1] = row1;
  rep.col_en = col_en;
  rep.col[0] = col0;
  rep.col[1] = col1;
  return rep;
}

RaResult expect(RaState state, uint32_t row_en, uint32_t row0, uint32_t row1, uint32_t col_en,
                uint32_t col0, uint32_t col1, uint32_t row_bad = 0, uint32_t col_bad = 0) {
  RaResult r;
  r.state = state;
  r.row_en = row_en;
  r.row[0] = row0;
  r.row[1] = row1;
  r.col_en = col_en;
  r.col[0] = col0;
  r.col[1] = col1;
  r.row_bad = row_bad;
  r.col_bad = col_bad;
  return r;
}

// Errors on one group end that hold in every test: the time to the result,
// busy in the cycle after group_end when the slice has work, and the result
// against the allocation rule.
void check_group_end(const RaModel& model, const RaResult& rule, const GroupEnd& seen,
                     std::vector<std::string>& errors) {
  const RaShape& s = model.inputs().shape;
  if (seen.timed_out) errors.push_back("busy still high " + std::to_string(kFinalMax) +
                                       " cycles after group_end");
  if (model.has_work() && model.verdict() == TestVerdict::Open && !seen.busy_at_first)
    errors.push_back("busy low in the cycle after group_end with work left");
  if (!seen.result.same_fields(rule))
    errors.push_back("result " + seen.result.text(s) + ", allocation rule " + rule.text(s));
}

// whether a main-pass cell sits in a row or on an I/O of the repair register
bool fails_in_used_line(const RaInputs& in, const FailMap& fails) {
  for (const auto& entry : fails.cells) {
    for (int k = 0; k < in.shape.spare_rows; ++k)
      if (((in.rep.row_en >> k) & 1) && in.rep.row[k] == entry.first) return true;
    for (int k = 0; k < in.shape.spare_cols; ++k)
      if (((in.rep.col_en >> k) & 1) && entry.second.get(int(in.rep.col[k]))) return true;
  }
  return false;
}

std::string join(const std::vector<std::string>& errors) {
  std::string text;
  for (const auto& e : errors) text += (text.empty() ? "" : "; ") + e;
  return text;
}

// ----------------------------------------------------------------------------
// Directed cases
// ----------------------------------------------------------------------------
// One slice from reset, driven group by group, with the model alongside.
class Directed {
 public:
  Directed(RaBench& bench, Shape shape, const RepairRegister& rep = RepairRegister())
      : bench_(bench), driver_(bench.slice(shape)), model_(ra_inputs(shape)) {
    bench_.reset();
    clear(rep);
  }

  const RaShape& shape() const { return model_.inputs().shape; }
  RaModel& model() { return model_; }

  void clear(const RepairRegister& rep) {
    driver_.set_rep(rep);
    driver_.cycle(pulse(true, false, false));
    model_.clear(rep);
  }

  // repair register on the pins without a clear, the model keeps its own
  void set_pins(const RepairRegister& rep) { driver_.set_rep(rep); }

  void reads(const std::vector<FailRead>& stream, int gap = 0) {
    for (const FailRead& read : stream) {
      driver_.cycle(read_cycle(read));
      driver_.idle(gap);
      model_.feed(read.main, read.addr, read.vec);
    }
  }

  void abort() {
    driver_.cycle(pulse(false, false, true));
    model_.abort();
  }

  // outputs once busy is low, without a group end
  RaResult sample() {
    driver_.idle(1);
    RaResult seen;
    driver_.await([&seen](const GroupEnd& end) { seen = end.result; });
    if (!bench_.run(kRunLimit)) errors_.push_back("bench ran out of cycles");
    return seen;
  }

  // group end, compared with the model and, when given, a hand-derived result
  void group_end(const RaResult* wanted = nullptr) {
    driver_.idle(1);
    driver_.cycle(pulse(false, true, false));
    GroupEnd seen;
    bool ended = false;
    driver_.await([&](const GroupEnd& end) {
      seen = end;
      ended = true;
    });
    if (!bench_.run(kRunLimit) || !ended) {
      errors_.push_back("no result after group_end");
      return;
    }
    const RaResult rule = model_.finish();
    if (wanted && !rule.same_fields(*wanted))
      errors_.push_back("model " + rule.text(shape()) + ", expected " + wanted->text(shape()));
    check_group_end(model_, rule, seen, errors_);
    if (rule.state == RaState::Repaired || rule.state == RaState::Clean) {
      const std::string cover = check_repair(model_.inputs(), model_.fails(), rule);
      if (!cover.empty()) errors_.push_back("model result invalid: " + cover);
    }
    const bool solvable = exhaustive_repairable(model_.inputs(), model_.fails());
    if (solvable != (rule.state != RaState::Unrepairable))
      errors_.push_back(std::string("solver ") + (solvable ? "repairs" : "fails") +
                        ", rule model " + state_name(rule.state));
  }

  void require(bool ok, const std::string& what) {
    if (!ok) errors_.push_back(what);
  }

  std::string errors() const { return join(errors_); }

 private:
  RaBench& bench_;
  SliceDriver& driver_;
  RaModel model_;
  std::vector<std::string> errors_;
};

std::string test_single_cell(RaBench& bench, Shape shape) {
  Directed t(bench, shape);
  t.reads({main_read(t.shape(), 37, 1, {13})});
  const RaResult want = expect(RaState::Repaired, 0, 0, 0, 1, 13, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_must_repair_row(RaBench& bench, Shape shape) {
  Directed t(bench, shape);
  t.reads({main_read(t.shape(), 300, 2, {1, 2, 3})});
  const RaResult want = expect(RaState::Repaired, 1, 300, 0, 0, 0, 0);
  t.group_end(&want);
  t.require(t.model().committed_rows().size() == 1, "row 300 not committed in the model");
  return t.errors();
}

std::string test_stuck_io(RaBench& bench, Shape shape) {
  Directed t(bench, shape);
  std::vector<FailRead> reads;
  for (uint32_t row = 0; row < 12; ++row) reads.push_back(main_read(t.shape(), row * 37, row & 3, {40}));
  t.reads(reads, 1);
  const RaResult want = expect(RaState::Repaired, 0, 0, 0, 1, 40, 0);
  t.group_end(&want);
  t.require(t.model().committed_cols().size() == 1, "I/O 40 not committed in the model");
  return t.errors();
}

// I/O 11 is stuck in the spare rows and along the main array. Its column
// repair makes spare row 0 usable for the must-repair row.
std::string test_spare_row_stuck_io(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  std::vector<FailRead> reads;
  for (int k = 0; k < 2; ++k)
    for (uint32_t col = 0; col < 8; ++col) reads.push_back(spare_read(s, k, col, {11}));
  for (uint32_t row = 0; row < 5; ++row) reads.push_back(main_read(s, row, 0, {11}));
  reads.push_back(main_read(s, 20, 4, {1, 2, 3, 11}));
  t.reads(reads);
  const RaResult want = expect(RaState::Repaired, 1, 20, 0, 1, 11, 0);
  t.group_end(&want);
  return t.errors();
}

// Spare row 0 has failing I/O 11 alone. The row assignment adds it to the
// columns, which still fit the two good spare columns.
std::string test_spare_row_made_usable(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({spare_read(s, 0, 5, {11}), main_read(s, 20, 0, {1, 2, 3}), main_read(s, 30, 6, {5})}, 1);
  const RaResult want = expect(RaState::Repaired, 1, 20, 0, 3, 5, 11);
  t.group_end(&want);
  return t.errors();
}

std::string test_spare_row_b(RaBench& bench) {
  Directed t(bench, Shape::B);
  const RaShape& s = t.shape();
  t.reads({spare_read(s, 0, 2, {100}), spare_read(s, 0, 3, {100}), main_read(s, 7, 1, {4, 5, 6}),
           main_read(s, 9, 0, {100})});
  const RaResult want = expect(RaState::Repaired, 1, 7, 0, 1, 100, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_bad_spare_column(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 7, 3, {s.data_w}), main_read(s, 5, 0, {3}), main_read(s, 9, 1, {4})}, 2);
  const RaResult want = expect(RaState::Repaired, 1, 5, 0, 2, 0, 4, 0, 1);
  t.group_end(&want);
  return t.errors();
}

// Spare row 0 and spare column 0 are in use. Row 0 is not a candidate, so it
// reads as bad in row_bad.
std::string test_used_spares(RaBench& bench) {
  Directed t(bench, Shape::A, repair(1, 100, 0, 1, 33, 0));
  const RaShape& s = t.shape();
  t.reads({main_read(s, 7, 0, {12}), main_read(s, 8, 2, {12}), main_read(s, 9, 5, {50})});
  const RaResult want = expect(RaState::Repaired, 3, 100, 9, 3, 33, 12, 1, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_unrepairable(RaBench& bench, Shape shape) {
  Directed t(bench, shape);
  const RaShape& s = t.shape();
  std::vector<FailRead> reads;
  const int cells = s.spare_rows + s.spare_cols + 1;
  for (int i = 0; i < cells; ++i) reads.push_back(main_read(s, uint32_t(10 + 3 * i), 0, {2 * i + 1}));
  t.reads(reads, 1);
  const RaResult want = expect(RaState::Unrepairable, 0, 0, 0, 0, 0, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_table_overflow(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  std::vector<FailRead> reads;
  for (int i = 0; i <= s.cells; ++i) reads.push_back(main_read(s, uint32_t(50 + i), 0, {i}));
  t.reads(reads);
  const RaResult want = expect(RaState::Unrepairable, 0, 0, 0, 0, 0, 0);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::Overflow, "model did not overflow");
  return t.errors();
}

// Three single cells fit one row and two columns three ways, and the lowest
// row wins.
std::string test_candidate_order(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 7, 0, {32}), main_read(s, 5, 3, {31}), main_read(s, 2, 6, {30})}, 1);
  const RaResult want = expect(RaState::Repaired, 1, 2, 0, 3, 31, 32);
  t.group_end(&want);
  return t.errors();
}

// Rows 900 and 1000 come last of six table rows, so the valid pair is the
// last candidate of its size.
std::string test_last_candidate(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 10, 0, {3}), main_read(s, 20, 0, {3}), main_read(s, 30, 0, {4}),
           main_read(s, 40, 0, {4}), main_read(s, 900, 1, {50, 51}), main_read(s, 1000, 2, {60, 61})});
  const RaResult want = expect(RaState::Repaired, 3, 900, 1000, 3, 3, 4);
  t.group_end(&want);
  return t.errors();
}

// A full table of ten rows has no cover, so every candidate is tried.
std::string test_longest_allocation(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  std::vector<FailRead> reads;
  for (int i = 0; i < s.cells; ++i) reads.push_back(main_read(s, uint32_t(100 * i + 7), 0, {7 * i}));
  t.reads(reads);
  const RaResult want = expect(RaState::Unrepairable, 0, 0, 0, 0, 0, 0);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::Open, "model became unrepairable during the test");
  return t.errors();
}

// A stuck I/O over every word, a row fault and a single cell, in March C+
// order with a fail in every cycle.
std::string test_fails_every_cycle(RaBench& bench) {
  FaultMap map = empty_map(Shape::A);
  const int data_w = map.in.shape.data_w;
  for (int row = 0; row < kMapRows; ++row)
    for (int col = 0; col < 8; ++col) map.cells.push_back({false, row, col, 60, (row + col) & 1});
  for (int io : {20, 21, 22, 23}) map.cells.push_back({false, 5, io & 7, io, 1});
  map.cells.push_back({false, 9, 2, 7, 0});
  map.cells.push_back({true, 1, 3, data_w + 1, 1});

  Directed t(bench, Shape::A);
  t.reads(march_stream(map));
  const RaResult want = expect(RaState::Repaired, 3, 5, 9, 1, 60, 0, 0, 2);
  t.group_end(&want);
  t.require(t.model().fails() == map.expected(), "stream does not show the fault map");
  return t.errors();
}

// Committing I/O 50 leaves one column for row 10, committing row 10 leaves one
// row for I/O 7, and then row 13 is must-repair with no column left.
std::string test_cascade(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 10, 0, {5}), main_read(s, 10, 1, {6}), main_read(s, 11, 0, {7}),
           main_read(s, 12, 0, {7}), main_read(s, 13, 0, {9}), main_read(s, 1, 0, {50}),
           main_read(s, 2, 0, {50}), main_read(s, 3, 0, {50})});
  const RaResult want = expect(RaState::Repaired, 3, 10, 13, 3, 7, 50);
  t.group_end(&want);
  t.require(t.model().committed_rows().size() == 2 && t.model().committed_cols().size() == 2,
            "model did not cascade to two rows and two columns");
  return t.errors();
}

std::string test_abort_incomplete(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 3, 0, {20})});
  t.abort();
  const RaResult seen = t.sample();
  t.require(seen.state == RaState::Incomplete,
            std::string("after abort the state is ") + state_name(seen.state));

  t.reads({main_read(s, 4, 1, {21})});
  const RaResult want = expect(RaState::Repaired, 0, 0, 0, 3, 20, 21);
  t.group_end(&want);
  return t.errors();
}

std::string test_abort_then_clear(RaBench& bench) {
  Directed t(bench, Shape::B);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 3, 0, {20}), main_read(s, 9, 1, {1, 2, 3})});
  t.abort();
  RaResult seen = t.sample();
  t.require(seen.state == RaState::Incomplete,
            std::string("after abort the state is ") + state_name(seen.state));

  t.clear(RepairRegister());
  seen = t.sample();
  const RaResult clean = expect(RaState::Clean, 0, 0, 0, 0, 0, 0);
  t.require(seen.same_fields(clean), "after clear " + seen.text(s) + ", expected " + clean.text(s));

  t.reads({main_read(s, 4, 1, {21})});
  const RaResult want = expect(RaState::Repaired, 0, 0, 0, 1, 21, 0);
  t.group_end(&want);
  return t.errors();
}

// The clear takes the repair register of its own cycle. A later change on
// the pins without a clear has no effect.
std::string test_clear_takes_register(RaBench& bench) {
  Directed t(bench, Shape::A, repair(1, 55, 0, 0, 0, 0));
  const RaShape& s = t.shape();
  t.set_pins(repair(0, 0, 0, 1, 9, 0));
  t.reads({main_read(s, 3, 0, {20})}, 1);
  const RaResult want = expect(RaState::Repaired, 1, 55, 0, 1, 20, 0, 1, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_two_groups_and_clear(RaBench& bench) {
  Directed t(bench, Shape::A);
  const RaShape& s = t.shape();
  t.reads({main_read(s, 3, 0, {20})});
  RaResult want = expect(RaState::Repaired, 0, 0, 0, 1, 20, 0);
  t.group_end(&want);

  t.reads({main_read(s, 8, 2, {1, 2, 3})});
  want = expect(RaState::Repaired, 1, 8, 0, 1, 20, 0);
  t.group_end(&want);

  const RepairRegister rep = repair(2, 0, 7, 0, 0, 0);
  t.clear(rep);
  const RaResult cleared = t.sample();
  const RaResult clean = expect(RaState::Clean, 2, 0, 7, 0, 0, 0, 2, 0);
  t.require(cleared.same_fields(clean), "after clear " + cleared.text(s) + ", expected " + clean.text(s));

  t.reads({main_read(s, 3, 0, {9})});
  want = expect(RaState::Repaired, 2, 0, 7, 1, 9, 0, 2, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_clean_group(RaBench& bench) {
  Directed t(bench, Shape::B, repair(1, 44, 0, 2, 0, 9));
  const RaResult want = expect(RaState::Clean, 1, 44, 0, 2, 0, 9, 1, 0);
  t.group_end(&want);
  return t.errors();
}

// ----------------------------------------------------------------------------
// Fails in used lines
// ----------------------------------------------------------------------------
// A single cell in row 200, which spare row 1 replaces, is unrepairable
// although a spare column is free. The pins change after the clear, and only
// the register of the clear counts. After a clear with an empty register the
// same cell takes a column.
std::string test_fail_in_used_row_a(RaBench& bench) {
  Directed t(bench, Shape::A, repair(2, 0, 200, 0, 0, 0));
  const RaShape& s = t.shape();
  t.set_pins(RepairRegister());
  t.reads({main_read(s, 200, 5, {9})});
  RaResult want = expect(RaState::Unrepairable, 2, 0, 200, 0, 0, 0, 2, 0);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::UsedLine, "model verdict is not a used-line fail");

  t.clear(RepairRegister());
  t.reads({main_read(s, 200, 5, {9})});
  want = expect(RaState::Repaired, 0, 0, 0, 1, 9, 0);
  t.group_end(&want);
  return t.errors();
}

std::string test_fail_in_used_row_b(RaBench& bench) {
  Directed t(bench, Shape::B, repair(1, 44, 0, 0, 0, 0));
  const RaShape& s = t.shape();
  t.reads({main_read(s, 44, 1, {100})});
  const RaResult want = expect(RaState::Unrepairable, 1, 44, 0, 0, 0, 0, 1, 0);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::UsedLine, "model verdict is not a used-line fail");
  return t.errors();
}

// I/O 40 is committed with one candidate row left. The later fail of used
// row 100 is on I/O 40 alone, so no table cell is left for it.
std::string test_used_row_committed_column(RaBench& bench) {
  Directed t(bench, Shape::A, repair(1, 100, 0, 0, 0, 0));
  const RaShape& s = t.shape();
  t.reads({main_read(s, 10, 0, {40}), main_read(s, 20, 0, {40}), main_read(s, 100, 3, {40})}, 3);
  const RaResult want = expect(RaState::Unrepairable, 1, 100, 0, 0, 0, 0, 1, 0);
  t.group_end(&want);
  t.require(t.model().committed_cols().size() == 1, "I/O 40 not committed in the model");
  t.require(t.model().verdict() == TestVerdict::UsedLine, "model verdict is not a used-line fail");
  return t.errors();
}

// I/O 33 is replaced by spare column 1. A single fail on it is unrepairable,
// and so is one next to other I/Os.
std::string test_fail_in_used_io(RaBench& bench) {
  Directed t(bench, Shape::A, repair(0, 0, 0, 2, 0, 33));
  const RaShape& s = t.shape();
  t.reads({main_read(s, 7, 0, {33})});
  RaResult want = expect(RaState::Unrepairable, 0, 0, 0, 2, 0, 33);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::UsedLine, "model verdict is not a used-line fail");

  t.clear(repair(0, 0, 0, 2, 0, 33));
  t.reads({main_read(s, 9, 4, {32, 33, 34})});
  want = expect(RaState::Unrepairable, 0, 0, 0, 2, 0, 33);
  t.group_end(&want);
  return t.errors();
}

// Row 20 is committed first, then fails again on I/O 100, which spare
// column 0 replaces. The committed row does not hide the fail.
std::string test_used_io_committed_row(RaBench& bench) {
  Directed t(bench, Shape::B, repair(0, 0, 0, 1, 100, 0));
  const RaShape& s = t.shape();
  t.reads({main_read(s, 20, 1, {1, 2, 3}), main_read(s, 20, 2, {100})}, 2);
  const RaResult want = expect(RaState::Unrepairable, 0, 0, 0, 1, 100, 0);
  t.group_end(&want);
  t.require(t.model().committed_rows().size() == 1, "row 20 not committed in the model");
  t.require(t.model().verdict() == TestVerdict::UsedLine, "model verdict is not a used-line fail");
  return t.errors();
}

// Used row 0 and used I/O 33 fail only in the spare pass, and a main-pass
// read of row 0 fails only in spare I/O 1. Neither is a fail in a used line.
std::string test_used_lines_other_fails(RaBench& bench) {
  Directed t(bench, Shape::A, repair(1, 0, 0, 1, 33, 0));
  const RaShape& s = t.shape();
  t.reads({spare_read(s, 0, 4, {7, 33}), main_read(s, 9, 5, {50})}, 1);
  RaResult want = expect(RaState::Repaired, 1, 0, 0, 3, 33, 50, 1, 0);
  t.group_end(&want);

  t.reads({main_read(s, 0, 1, {s.data_w + 1})});
  want = expect(RaState::Repaired, 3, 0, 9, 1, 33, 0, 1, 2);
  t.group_end(&want);
  t.require(t.model().verdict() == TestVerdict::Open, "model became unrepairable during the test");
  return t.errors();
}

// ----------------------------------------------------------------------------
// Stream check
// ----------------------------------------------------------------------------
std::string test_stream_matches_interpreter(Shape shape) {
  for (uint64_t seed = 1; seed <= 50; ++seed) {
    const FaultMap map = random_map(shape, seed);
    const std::vector<FailRead> walked = march_stream(map);
    const std::vector<FailRead> run = interpreter_stream(map);
    bool same = walked.size() == run.size();
    for (size_t i = 0; same && i < run.size(); ++i)
      same = walked[i].main == run[i].main && walked[i].addr == run[i].addr && walked[i].vec == run[i].vec;
    if (!same)
      return "seed " + std::to_string(seed) + ": " + std::to_string(walked.size()) + " reads walked, " +
             std::to_string(run.size()) + " from the interpreter";
    RaModel model(map.in);
    for (const FailRead& read : run) model.feed(read.main, read.addr, read.vec);
    if (!(model.fails() == map.expected()))
      return "seed " + std::to_string(seed) + ": stream does not show the fault map";
  }
  return "";
}

// ----------------------------------------------------------------------------
// Repair target
// ----------------------------------------------------------------------------
struct MapRun {
  uint64_t seed;
  FaultMap map;
  FailMap  fails;
  RaModel  model;
  RaResult rule;
  bool     solvable;
};

// Each map runs from a clear with its repair register. With abort_first, a
// first invocation stops at a random read and is aborted, and the March runs
// again in full on top of the kept state.
std::string run_maps(RaBench& bench, Shape shape, const char* label, uint64_t first_seed, int count,
                     bool abort_first) {
  bench.reset();
  SliceDriver& driver = bench.slice(shape);
  std::vector<std::string> errors;
  std::vector<uint64_t> misses;
  std::vector<uint64_t> rule_repairs_missed;
  int repairable = 0;
  int rtl_repaired = 0;
  int rule_repaired = 0;
  int unrepairable_seen = 0;

  // rule paths the maps reach
  int with_row_commit = 0;
  int with_col_commit = 0;
  int with_faulty_spare_row = 0;
  int with_bad_column = 0;
  int with_used_spares = 0;
  int with_used_line_fail = 0;
  int back_to_back_maps = 0;
  int failed_in_test = 0;
  int longest_busy = 0;

  for (uint64_t seed = first_seed; seed < first_seed + uint64_t(count); ++seed) {
    FaultMap map = random_map(shape, seed);
    const std::vector<FailRead> stream = march_stream(map);
    std::mt19937_64 rng(seed * 7919 + (shape == Shape::A ? 3 : 5));
    const size_t cut = abort_first ? size_t(rng() % (stream.size() + 1)) : 0;

    MapRun run{seed, map, map.expected(), RaModel(map.in), RaResult(), false};
    for (size_t i = 0; i < cut; ++i) run.model.feed(stream[i].main, stream[i].addr, stream[i].vec);
    for (const FailRead& read : stream) run.model.feed(read.main, read.addr, read.vec);
    run.rule = run.model.finish();
    run.solvable = exhaustive_repairable(map.in, run.fails);
    if (!(run.model.fails() == run.fails))
      errors.push_back("seed " + std::to_string(seed) + ": stream does not show the fault map");

    with_row_commit += !run.model.committed_rows().empty();
    with_col_commit += !run.model.committed_cols().empty();
    with_bad_column += run.fails.bad_cols != 0;
    with_used_spares += (map.in.rep.row_en | map.in.rep.col_en) != 0;
    with_used_line_fail += fails_in_used_line(map.in, run.fails);
    failed_in_test += run.model.verdict() != TestVerdict::Open;
    const uint32_t new_rows = run.rule.state == RaState::Repaired ? run.rule.row_en & ~map.in.rep.row_en : 0;
    for (int k = 0; k < map.in.shape.spare_rows; ++k)
      if (((new_rows >> k) & 1) && run.fails.spare_row_ios[k].any()) {
        ++with_faulty_spare_row;
        break;
      }

    // clear, reads with random gaps, group end
    const bool back_to_back = rng() % 4 == 0;
    back_to_back_maps += back_to_back;
    auto gap = [&]() { return back_to_back || rng() % 2 ? 0 : int(1 + rng() % 4); };
    driver.set_rep(map.in.rep);
    driver.cycle(pulse(true, false, false));
    driver.idle(int(rng() % 3));
    if (abort_first) {
      for (size_t i = 0; i < cut; ++i) {
        driver.cycle(read_cycle(stream[i]));
        driver.idle(gap());
      }
      driver.cycle(pulse(false, false, true));
      driver.idle(1);
      driver.await([&errors, seed](const GroupEnd& seen) {
        if (seen.result.state != RaState::Incomplete)
          errors.push_back("seed " + std::to_string(seed) + ": state " + state_name(seen.result.state) +
                           " after abort");
      });
    }
    for (const FailRead& read : stream) {
      driver.cycle(read_cycle(read));
      driver.idle(gap());
    }
    driver.idle(int(rng() % 3));
    driver.cycle(pulse(false, true, false));

    driver.await([&, run](const GroupEnd& seen) {
      const RaShape& s = run.map.in.shape;
      const std::string tag = "seed " + std::to_string(run.seed) + ": ";
      std::vector<std::string> found;
      const RaResult& rtl = seen.result;
      const bool rule_ok = run.rule.state == RaState::Repaired || run.rule.state == RaState::Clean;

      if (seen.timed_out) found.push_back("busy longer than " + std::to_string(kFinalMax) + " cycles");
      longest_busy = std::max(longest_busy, seen.busy_cycles);
      if (run.model.has_work() && run.model.verdict() == TestVerdict::Open && !seen.busy_at_first)
        found.push_back("busy low in the cycle after group_end with work left");
      if (rtl.row_bad != run.rule.row_bad || rtl.col_bad != run.rule.col_bad)
        found.push_back("row_bad/col_bad " + std::to_string(rtl.row_bad) + "/" + std::to_string(rtl.col_bad) +
                        ", expected " + std::to_string(run.rule.row_bad) + "/" + std::to_string(run.rule.col_bad));

      if (run.solvable) ++repairable;
      if (run.solvable && rule_ok) ++rule_repaired;

      if (rtl.state == RaState::Repaired || rtl.state == RaState::Clean) {
        if (!run.solvable) found.push_back("repaired a map the solver cannot repair");
        const std::string cover = check_repair(run.map.in, run.fails, rtl);
        if (!cover.empty()) found.push_back("invalid repair: " + cover);
        if (!rule_ok)
          found.push_back(std::string("repaired where the allocation rule is unrepairable (") +
                          verdict_name(run.model.verdict()) + ")");
        else if (!rtl.same_fields(run.rule))
          found.push_back("result " + rtl.text(s) + ", allocation rule " + run.rule.text(s));
        if (run.solvable && cover.empty()) ++rtl_repaired;
      } else if (rtl.state == RaState::Unrepairable) {
        ++unrepairable_seen;
        if (run.solvable) {
          misses.push_back(run.seed);
          if (rule_ok) rule_repairs_missed.push_back(run.seed);
        } else if (!rtl.same_fields(run.rule)) {
          found.push_back("result " + rtl.text(s) + ", allocation rule " + run.rule.text(s));
        }
      } else {
        found.push_back(std::string("state ") + state_name(rtl.state) + " after group_end");
      }
      for (const auto& f : found) errors.push_back(tag + f);
    });

    // keep the queue short
    if (!bench.run(kRunLimit)) return "bench ran out of cycles at seed " + std::to_string(seed);
  }

  const char* name = shape == Shape::A ? "A" : "B";
  auto seeds = [](const std::vector<uint64_t>& list) {
    if (list.empty()) return std::string("none");
    std::string text = "seeds ";
    for (size_t i = 0; i < list.size(); ++i) text += (i ? ", " : "") + std::to_string(list[i]);
    return text;
  };
  const double share = repairable ? 100.0 * rtl_repaired / repairable : 100.0;
  const double rule_share = repairable ? 100.0 * rule_repaired / repairable : 100.0;
  printf("%s shape %s: %d maps, %d repairable, %d repaired by the RTL (%.1f%%), misses: %s\n", label,
         name, count, repairable, rtl_repaired, share, seeds(misses).c_str());
  printf("%s shape %s: allocation rule model repairs %d (%.1f%%), RTL misses the rule repairs: %s\n",
         label, name, rule_repaired, rule_share, seeds(rule_repairs_missed).c_str());
  printf("%s shape %s: maps with a committed row %d, a committed column %d, a faulty spare row "
         "allocated %d, a bad spare column %d, used spares %d, a fail in a used line %d, fails back "
         "to back %d, unrepairable during the test %d, unrepairable by the RTL %d, longest busy %d "
         "cycles\n",
         label, name, with_row_commit, with_col_commit, with_faulty_spare_row, with_bad_column,
         with_used_spares, with_used_line_fail, back_to_back_maps, failed_in_test, unrepairable_seen,
         longest_busy);
  fflush(stdout);

  std::ostringstream out;
  if (rtl_repaired * 100 < repairable * kTargetPercent)
    out << "repair share " << share << "% below " << kTargetPercent << "%";
  if (!errors.empty()) {
    if (out.tellp() > 0) out << "; ";
    out << errors.size() << " errors";
    for (size_t i = 0; i < errors.size() && i < 6; ++i) out << "; " << errors[i];
  }
  return out.str();
}

// ----------------------------------------------------------------------------
// Test list
// ----------------------------------------------------------------------------
struct RaTest {
  std::string name;
  std::function<std::string(RaBench&)> run;
};

std::vector<RaTest> all_tests() {
  return {
      {"ra_single_cell_a", [](RaBench& b) { return test_single_cell(b, Shape::A); }},
      {"ra_single_cell_b", [](RaBench& b) { return test_single_cell(b, Shape::B); }},
      {"ra_must_repair_row_a", [](RaBench& b) { return test_must_repair_row(b, Shape::A); }},
      {"ra_must_repair_row_b", [](RaBench& b) { return test_must_repair_row(b, Shape::B); }},
      {"ra_stuck_io_a", [](RaBench& b) { return test_stuck_io(b, Shape::A); }},
      {"ra_stuck_io_b", [](RaBench& b) { return test_stuck_io(b, Shape::B); }},
      {"ra_spare_row_stuck_io", test_spare_row_stuck_io},
      {"ra_spare_row_made_usable", test_spare_row_made_usable},
      {"ra_spare_row_b", test_spare_row_b},
      {"ra_bad_spare_column", test_bad_spare_column},
      {"ra_used_spares", test_used_spares},
      {"ra_unrepairable_a", [](RaBench& b) { return test_unrepairable(b, Shape::A); }},
      {"ra_unrepairable_b", [](RaBench& b) { return test_unrepairable(b, Shape::B); }},
      {"ra_table_overflow", test_table_overflow},
      {"ra_candidate_order", test_candidate_order},
      {"ra_last_candidate", test_last_candidate},
      {"ra_longest_allocation", test_longest_allocation},
      {"ra_fails_every_cycle", test_fails_every_cycle},
      {"ra_cascade", test_cascade},
      {"ra_abort_incomplete", test_abort_incomplete},
      {"ra_abort_then_clear", test_abort_then_clear},
      {"ra_clear_takes_register", test_clear_takes_register},
      {"ra_two_groups_and_clear", test_two_groups_and_clear},
      {"ra_clean_group", test_clean_group},
      {"ra_fail_in_used_row_a", test_fail_in_used_row_a},
      {"ra_fail_in_used_row_b", test_fail_in_used_row_b},
      {"ra_used_row_committed_column", test_used_row_committed_column},
      {"ra_fail_in_used_io", test_fail_in_used_io},
      {"ra_used_io_committed_row", test_used_io_committed_row},
      {"ra_used_lines_other_fails", test_used_lines_other_fails},
      {"ra_stream_matches_interpreter_a", [](RaBench&) { return test_stream_matches_interpreter(Shape::A); }},
      {"ra_stream_matches_interpreter_b", [](RaBench&) { return test_stream_matches_interpreter(Shape::B); }},
      {"ra_abort_and_rerun_a",
       [](RaBench& b) { return run_maps(b, Shape::A, "ra_rerun", 100001, kRerunSeeds, true); }},
      {"ra_abort_and_rerun_b",
       [](RaBench& b) { return run_maps(b, Shape::B, "ra_rerun", 100001, kRerunSeeds, true); }},
      {"ra_target_a", [](RaBench& b) { return run_maps(b, Shape::A, "ra_target", 1, target_seeds, false); }},
      {"ra_target_b", [](RaBench& b) { return run_maps(b, Shape::B, "ra_target", 1, target_seeds, false); }},
  };
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> only;
  bool list_only = false;
  for (int i = 1; i < argc; ++i) {
    const std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc)
      only.push_back(argv[++i]);
    else if (arg == "--target-seeds" && i + 1 < argc)
      target_seeds = std::stoi(argv[++i]);
    else if (arg == "--list")
      list_only = true;
  }

  int passed = 0;
  int failed = 0;
  for (const RaTest& test : all_tests()) {
    if (!only.empty()) {
      bool wanted = false;
      for (const auto& name : only) wanted |= name == test.name;
      if (!wanted) continue;
    }
    if (list_only) {
      printf("%s\n", test.name.c_str());
      continue;
    }
    // Each test runs in a child process, so a checker assertion that stops
    // the simulation fails that test alone and is reported by name.
    fflush(stdout);
    const pid_t child = fork();
    if (child == 0) {
      RaBench bench;
      const std::string error = test.run(bench);
      if (error.empty())
        printf("PASS %s\n", test.name.c_str());
      else
        printf("FAIL %s: %s\n", test.name.c_str(), error.c_str());
      fflush(stdout);
      smb_write_coverage(Verilated::threadContextp());
      _exit(error.empty() ? 0 : 2);
    }
    int status = 0;
    if (child < 0 || waitpid(child, &status, 0) != child) {
      printf("FAIL %s: could not run the test process\n", test.name.c_str());
      ++failed;
    } else if (WIFEXITED(status) && WEXITSTATUS(status) == 0) {
      ++passed;
    } else if (WIFEXITED(status) && WEXITSTATUS(status) == 2) {
      ++failed;
    } else {
      printf("FAIL %s: simulation stopped by an assertion or a crash (status 0x%x)\n", test.name.c_str(),
             status);
      ++failed;
    }
    fflush(stdout);
  }
  if (list_only) return 0;
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
