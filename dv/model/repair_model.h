// ============================================================================
// repair_model.h : redundancy analysis reference model and solver
// ============================================================================
#ifndef REPAIR_MODEL_H
#define REPAIR_MODEL_H

#include <cstdint>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "bits.h"

namespace ra {

// ----------------------------------------------------------------------------
// Shape and repair register
// ----------------------------------------------------------------------------
constexpr int kMaxSpareRows = 2;
constexpr int kMaxSpareCols = 2;
constexpr int kFinalMax     = 96;   // SMB_RA_FINAL_MAX

struct RaShape {
  int data_w;
  int spare_rows;
  int spare_cols;
  int addr_w;
  int row_bits;
  int col_bits;
  int io_idx_w;
  int cells;                        // fail table capacity, 2 x R x C + C

  static RaShape a();
  static RaShape b();
};

// Entry k of the collar's repair register. Enabled entries mark used spares.
struct RepairRegister {
  uint32_t row_en = 0;              // bit k: spare row k
  uint32_t row[kMaxSpareRows] = {};
  uint32_t col_en = 0;              // bit k: spare column k
  uint32_t col[kMaxSpareCols] = {};

  bool operator==(const RepairRegister& o) const;
};

struct RaInputs {
  RaShape        shape = RaShape::a();
  RepairRegister rep;
  // Row budget r of the column must-repair count and the candidate size.
  // When set, r is the candidate spare rows less the committed rows,
  // otherwise the candidate spare rows alone.
  bool row_budget_less_committed = true;
};

// ----------------------------------------------------------------------------
// Fail map seen by one slice
// ----------------------------------------------------------------------------
// Cells are main-pass data-bit mismatches keyed by logical row, and
// spare_row_ios[k] is the failing I/O set S(k) of spare row k.
struct FailMap {
  std::map<uint32_t, Bits> cells;
  Bits     spare_row_ios[kMaxSpareRows];
  uint32_t bad_cols = 0;

  bool has_cell(uint32_t row, int io) const;
  size_t cell_count() const;
  bool operator==(const FailMap& o) const;
};

// spare columns neither used nor bad, as a mask
uint32_t good_col_mask(const RaInputs& in, const FailMap& map);

// ----------------------------------------------------------------------------
// Result
// ----------------------------------------------------------------------------
enum class RaState { Clean = 0, Repaired = 1, Unrepairable = 2, Incomplete = 3 };

const char* state_name(RaState state);

struct RaResult {
  RaState  state  = RaState::Clean;
  uint32_t row_en = 0;
  uint32_t row[kMaxSpareRows] = {};
  uint32_t col_en = 0;
  uint32_t col[kMaxSpareCols] = {};
  uint32_t row_bad = 0;             // spare rows that are not candidates
  uint32_t col_bad = 0;             // spare columns that failed their own test

  // entries are compared only where they are enabled
  bool same_fields(const RaResult& o) const;
  std::string text(const RaShape& shape) const;
};

// ----------------------------------------------------------------------------
// Allocation rule model
// ----------------------------------------------------------------------------
// Why the slice became unrepairable during the test
enum class TestVerdict { Open, Overflow, RowsExceeded, ColsExceeded, UsedLine };

const char* verdict_name(TestVerdict verdict);

// Must-repair commits cascade to their fixpoint inside the feed() of the read
// that starts them, and the table capacity is checked after that. A streaming
// slice may spread a cascade over cycles while further reads arrive, so it can
// overflow where this model does not, never the other way round.
class RaModel {
 public:
  explicit RaModel(const RaInputs& in);

  // restart from the repair register of the clear
  void clear(const RepairRegister& rep);

  // one compared read, main_pass as fail_pass, vec as fail_vec (DATA_W +
  // spare I/O bits)
  void feed(bool main_pass, uint32_t addr, const Bits& vec);

  void abort();

  // final allocation at the group's lanes' end, state is kept for later groups
  RaResult finish();

  // result as currently shown
  const RaResult& result() const { return result_; }

  const RaInputs& inputs() const { return in_; }
  const FailMap& fails() const { return fails_; }
  TestVerdict verdict() const { return verdict_; }
  uint32_t candidate_rows() const;
  uint32_t good_cols() const { return good_col_mask(in_, fails_); }
  const std::vector<uint32_t>& committed_rows() const { return committed_rows_; }
  const std::vector<int>& committed_cols() const { return committed_cols_; }
  const std::vector<std::pair<uint32_t, int>>& table() const { return table_; }
  size_t peak_table() const { return peak_table_; }

  // whether the slice holds a fail cell or a committed line (busy expected)
  bool has_work() const;

 private:
  int  row_budget() const;
  int  col_budget() const;
  bool row_committed(uint32_t row) const;
  bool col_committed(int io) const;
  void commit_row(uint32_t row);
  void commit_col(int io);
  void cascade();
  void check_limits();
  RaResult base_result() const;

  RaInputs in_;
  FailMap  fails_;
  std::vector<std::pair<uint32_t, int>> table_;   // (row, io), arrival order
  std::vector<uint32_t> committed_rows_;
  std::vector<int>      committed_cols_;
  TestVerdict verdict_ = TestVerdict::Open;
  bool     aborted_ = false;
  size_t   peak_table_ = 0;
  RaResult result_;
};

// final allocation from an explicit state
RaResult allocate(const RaInputs& in, const FailMap& map,
                  const std::vector<std::pair<uint32_t, int>>& table,
                  const std::vector<uint32_t>& committed_rows,
                  const std::vector<int>& committed_cols);

// ----------------------------------------------------------------------------
// Judges
// ----------------------------------------------------------------------------
// Whether any choice of unused spare rows and good spare columns covers every
// cell, a spare row counting only when its S(k) is column-repaired. Brute
// force, independent of the allocation rule. A cell in a used line has no
// repair, since a second entry for that line would not take effect.
bool exhaustive_repairable(const RaInputs& in, const FailMap& map);

// Empty when the result is a valid repair of the map: its entries keep the
// repair register's, new rows and columns use unused spares, new columns are
// good, S(k) of every new row is column-repaired, no cell is in a used line
// and every cell is covered.
std::string check_repair(const RaInputs& in, const FailMap& map, const RaResult& result);

}  // namespace ra

#endif
