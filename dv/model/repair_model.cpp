// ============================================================================
// repair_model.cpp : redundancy analysis allocation rule and solver
// ============================================================================
#include "repair_model.h"

#include <algorithm>
#include <sstream>

namespace ra {

// ----------------------------------------------------------------------------
// Shapes
// ----------------------------------------------------------------------------
//                 data  rows  cols  addr  row   col   io   cells
RaShape RaShape::a() { return {72,  2, 2, 13, 10, 3, 7, 10}; }
RaShape RaShape::b() { return {144, 1, 2, 11, 9,  2, 8, 6}; }

bool RepairRegister::operator==(const RepairRegister& o) const {
  if (row_en != o.row_en || col_en != o.col_en) return false;
  for (int k = 0; k < kMaxSpareRows; ++k)
    if (((row_en >> k) & 1) && row[k] != o.row[k]) return false;
  for (int k = 0; k < kMaxSpareCols; ++k)
    if (((col_en >> k) & 1) && col[k] != o.col[k]) return false;
  return true;
}

// ----------------------------------------------------------------------------
// Fail map
// ----------------------------------------------------------------------------
bool FailMap::has_cell(uint32_t row, int io) const {
  auto it = cells.find(row);
  return it != cells.end() && it->second.get(io);
}

size_t FailMap::cell_count() const {
  size_t count = 0;
  for (const auto& entry : cells) count += entry.second.popcount();
  return count;
}

bool FailMap::operator==(const FailMap& o) const {
  if (bad_cols != o.bad_cols || cells != o.cells) return false;
  for (int k = 0; k < kMaxSpareRows; ++k)
    if (spare_row_ios[k] != o.spare_row_ios[k]) return false;
  return true;
}

uint32_t good_col_mask(const RaInputs& in, const FailMap& map) {
  const uint32_t all = (1u << in.shape.spare_cols) - 1;
  return all & ~in.rep.col_en & ~map.bad_cols;
}

namespace {

// main-pass data bits of a row in a line that the repair register replaces
bool in_used_line(const RaInputs& in, uint32_t row, const Bits& data) {
  if (!data.any()) return false;
  for (int k = 0; k < in.shape.spare_rows; ++k)
    if (((in.rep.row_en >> k) & 1) && in.rep.row[k] == row) return true;
  for (int k = 0; k < in.shape.spare_cols; ++k)
    if (((in.rep.col_en >> k) & 1) && in.rep.col[k] < uint32_t(in.shape.data_w) &&
        data.get(int(in.rep.col[k])))
      return true;
  return false;
}

uint32_t candidate_mask(const RaInputs& in, const FailMap& map) {
  const int good = __builtin_popcount(good_col_mask(in, map));
  uint32_t mask = 0;
  for (int k = 0; k < in.shape.spare_rows; ++k) {
    if ((in.rep.row_en >> k) & 1) continue;
    if (map.spare_row_ios[k].popcount() <= good) mask |= 1u << k;
  }
  return mask;
}

bool subset_of(const Bits& inner, const Bits& outer) { return !(inner & ~outer).any(); }

std::string io_list(const Bits& ios) {
  std::ostringstream out;
  const char* sep = "";
  for (int b = 0; b < Bits::kWidth; ++b)
    if (ios.get(b)) {
      out << sep << b;
      sep = ",";
    }
  return out.str();
}

}  // namespace

// ----------------------------------------------------------------------------
// Result
// ----------------------------------------------------------------------------
const char* state_name(RaState state) {
  switch (state) {
    case RaState::Clean: return "clean";
    case RaState::Repaired: return "repaired";
    case RaState::Unrepairable: return "unrepairable";
    default: return "incomplete";
  }
}

const char* verdict_name(TestVerdict verdict) {
  switch (verdict) {
    case TestVerdict::Open: return "open";
    case TestVerdict::Overflow: return "table overflow";
    case TestVerdict::RowsExceeded: return "committed rows exceed candidates";
    case TestVerdict::ColsExceeded: return "committed columns exceed good columns";
    default: return "fail in a used line";
  }
}

bool RaResult::same_fields(const RaResult& o) const {
  if (state != o.state || row_en != o.row_en || col_en != o.col_en) return false;
  if (row_bad != o.row_bad || col_bad != o.col_bad) return false;
  for (int k = 0; k < kMaxSpareRows; ++k)
    if (((row_en >> k) & 1) && row[k] != o.row[k]) return false;
  for (int k = 0; k < kMaxSpareCols; ++k)
    if (((col_en >> k) & 1) && col[k] != o.col[k]) return false;
  return true;
}

std::string RaResult::text(const RaShape& shape) const {
  std::ostringstream out;
  out << state_name(state) << " rows";
  for (int k = 0; k < shape.spare_rows; ++k) {
    out << (k ? "," : " ");
    if ((row_en >> k) & 1)
      out << row[k];
    else
      out << "-";
  }
  out << " cols";
  for (int k = 0; k < shape.spare_cols; ++k) {
    out << (k ? "," : " ");
    if ((col_en >> k) & 1)
      out << col[k];
    else
      out << "-";
  }
  out << " row_bad " << row_bad << " col_bad " << col_bad;
  return out.str();
}

// ============================================================================
// Allocation rule
// ============================================================================
RaModel::RaModel(const RaInputs& in) : in_(in) { clear(in.rep); }

void RaModel::clear(const RepairRegister& rep) {
  in_.rep = rep;
  fails_ = FailMap();
  table_.clear();
  committed_rows_.clear();
  committed_cols_.clear();
  verdict_ = TestVerdict::Open;
  aborted_ = false;
  peak_table_ = 0;
  result_ = base_result();
  result_.state = RaState::Clean;
}

uint32_t RaModel::candidate_rows() const { return candidate_mask(in_, fails_); }

int RaModel::row_budget() const {
  int budget = __builtin_popcount(candidate_rows());
  if (in_.row_budget_less_committed) budget -= int(committed_rows_.size());
  return budget;
}

int RaModel::col_budget() const {
  return __builtin_popcount(good_cols()) - int(committed_cols_.size());
}

bool RaModel::row_committed(uint32_t row) const {
  return std::find(committed_rows_.begin(), committed_rows_.end(), row) != committed_rows_.end();
}

bool RaModel::col_committed(int io) const {
  return std::find(committed_cols_.begin(), committed_cols_.end(), io) != committed_cols_.end();
}

void RaModel::commit_row(uint32_t row) {
  committed_rows_.push_back(row);
  table_.erase(std::remove_if(table_.begin(), table_.end(),
                              [row](const std::pair<uint32_t, int>& c) { return c.first == row; }),
               table_.end());
}

void RaModel::commit_col(int io) {
  committed_cols_.push_back(io);
  table_.erase(std::remove_if(table_.begin(), table_.end(),
                              [io](const std::pair<uint32_t, int>& c) { return c.second == io; }),
               table_.end());
}

// Rows are checked before columns in every round. With the row budget less
// the committed rows both checks are monotone and the order does not matter.
void RaModel::cascade() {
  bool changed = true;
  while (changed) {
    changed = false;

    std::map<uint32_t, int> per_row;
    for (const auto& c : table_) per_row[c.first]++;
    for (const auto& entry : per_row)
      if (entry.second > col_budget()) {
        commit_row(entry.first);
        changed = true;
        break;
      }
    if (changed) continue;

    std::map<int, int> per_col;
    for (const auto& c : table_) per_col[c.second]++;
    for (const auto& entry : per_col)
      if (entry.second > row_budget()) {
        commit_col(entry.first);
        changed = true;
        break;
      }
  }
}

void RaModel::check_limits() {
  if (verdict_ != TestVerdict::Open) return;
  if (table_.size() > size_t(in_.shape.cells))
    verdict_ = TestVerdict::Overflow;
  else if (committed_rows_.size() > size_t(__builtin_popcount(candidate_rows())))
    verdict_ = TestVerdict::RowsExceeded;
  else if (committed_cols_.size() > size_t(__builtin_popcount(good_cols())))
    verdict_ = TestVerdict::ColsExceeded;
}

void RaModel::feed(bool main_pass, uint32_t addr, const Bits& vec) {
  const RaShape& s = in_.shape;
  for (int k = 0; k < s.spare_cols; ++k)
    if (vec.get(s.data_w + k)) fails_.bad_cols |= 1u << k;
  const Bits data = vec.masked(s.data_w);

  // spare pass
  if (!main_pass) {
    const int k = s.spare_rows == 2 ? int((addr >> s.col_bits) & 1) : 0;
    fails_.spare_row_ios[k] |= data;
    if (verdict_ == TestVerdict::Open) cascade();
    check_limits();
    return;
  }

  // main pass
  const uint32_t row = (addr >> s.col_bits) & ((1u << s.row_bits) - 1);
  if (data.any()) fails_.cells[row] |= data;
  if (verdict_ != TestVerdict::Open) return;
  const bool used_line = in_used_line(in_, row, data);

  if (!row_committed(row)) {
    Bits fresh = data;
    for (int io : committed_cols_) fresh.set(io, false);
    Bits held;
    for (const auto& c : table_)
      if (c.first == row) held.set(c.second, true);
    if ((held | fresh).popcount() > col_budget()) {
      commit_row(row);
    } else {
      fresh &= ~held;
      for (int io = 0; io < s.data_w; ++io)
        if (fresh.get(io)) table_.push_back({row, io});
    }
  }

  cascade();
  peak_table_ = std::max(peak_table_, table_.size());
  if (used_line) verdict_ = TestVerdict::UsedLine;
  check_limits();
}

void RaModel::abort() {
  aborted_ = true;
  result_ = base_result();
  result_.state = RaState::Incomplete;
}

bool RaModel::has_work() const {
  return !table_.empty() || !committed_rows_.empty() || !committed_cols_.empty();
}

RaResult RaModel::base_result() const {
  RaResult r;
  r.row_en = in_.rep.row_en;
  r.col_en = in_.rep.col_en;
  for (int k = 0; k < kMaxSpareRows; ++k) r.row[k] = in_.rep.row[k];
  for (int k = 0; k < kMaxSpareCols; ++k) r.col[k] = in_.rep.col[k];
  r.row_bad = ((1u << in_.shape.spare_rows) - 1) & ~candidate_rows();
  r.col_bad = fails_.bad_cols;
  return r;
}

RaResult RaModel::finish() {
  aborted_ = false;
  if (verdict_ != TestVerdict::Open) {
    result_ = base_result();
    result_.state = RaState::Unrepairable;
  } else {
    result_ = allocate(in_, fails_, table_, committed_rows_, committed_cols_);
  }
  return result_;
}

// ----------------------------------------------------------------------------
// Final allocation
// ----------------------------------------------------------------------------
RaResult allocate(const RaInputs& in, const FailMap& map,
                  const std::vector<std::pair<uint32_t, int>>& table,
                  const std::vector<uint32_t>& committed_rows,
                  const std::vector<int>& committed_cols) {
  const RaShape& s = in.shape;
  const uint32_t good = good_col_mask(in, map);
  const int good_count = __builtin_popcount(good);
  const uint32_t candidates = candidate_mask(in, map);
  int budget = __builtin_popcount(candidates);
  if (in.row_budget_less_committed) budget -= int(committed_rows.size());

  RaResult result;
  result.row_en = in.rep.row_en;
  result.col_en = in.rep.col_en;
  for (int k = 0; k < kMaxSpareRows; ++k) result.row[k] = in.rep.row[k];
  for (int k = 0; k < kMaxSpareCols; ++k) result.col[k] = in.rep.col[k];
  result.row_bad = ((1u << s.spare_rows) - 1) & ~candidates;
  result.col_bad = map.bad_cols;

  std::vector<uint32_t> rows;
  for (const auto& c : table) rows.push_back(c.first);
  std::sort(rows.begin(), rows.end());
  rows.erase(std::unique(rows.begin(), rows.end()), rows.end());

  Bits committed;
  for (int io : committed_cols) committed.set(io, true);

  // candidates by size, then in ascending lexicographic order of their rows
  const int n = int(rows.size());
  const int max_size = std::min(std::max(budget, 0), n);
  for (int size = 0; size <= max_size; ++size) {
    std::vector<int> pick(size);
    for (int i = 0; i < size; ++i) pick[i] = i;
    while (true) {
      std::vector<uint32_t> chosen;
      for (int i : pick) chosen.push_back(rows[i]);

      Bits cols = committed;
      for (const auto& c : table)
        if (std::find(chosen.begin(), chosen.end(), c.first) == chosen.end())
          cols.set(c.second, true);

      if (cols.popcount() <= good_count) {
        std::vector<uint32_t> assign(committed_rows);
        assign.insert(assign.end(), chosen.begin(), chosen.end());
        std::sort(assign.begin(), assign.end());

        uint32_t row_en = 0;
        uint32_t row_of[kMaxSpareRows] = {};
        int spare = 0;
        size_t placed = 0;
        while (placed < assign.size() && spare < s.spare_rows) {
          const int k = spare++;
          if (!((candidates >> k) & 1)) continue;
          const Bits& need = map.spare_row_ios[k];
          if (!subset_of(need, cols)) {
            if ((cols | need).popcount() > good_count) continue;
            cols |= need;
          }
          row_en |= 1u << k;
          row_of[k] = assign[placed++];
        }

        if (placed == assign.size()) {
          uint32_t col_en = 0;
          uint32_t col_of[kMaxSpareCols] = {};
          int k = 0;
          for (int io = 0; io < Bits::kWidth; ++io) {
            if (!cols.get(io)) continue;
            while (!((good >> k) & 1)) ++k;
            col_en |= 1u << k;
            col_of[k] = uint32_t(io);
            ++k;
          }
          for (int j = 0; j < kMaxSpareRows; ++j)
            if ((row_en >> j) & 1) result.row[j] = row_of[j];
          for (int j = 0; j < kMaxSpareCols; ++j)
            if ((col_en >> j) & 1) result.col[j] = col_of[j];
          result.row_en |= row_en;
          result.col_en |= col_en;
          result.state = (row_en | col_en) ? RaState::Repaired : RaState::Clean;
          return result;
        }
      }

      // next combination
      int i = size - 1;
      while (i >= 0 && pick[i] == n - size + i) --i;
      if (i < 0) break;
      ++pick[i];
      for (int j = i + 1; j < size; ++j) pick[j] = pick[j - 1] + 1;
    }
  }

  result.state = RaState::Unrepairable;
  return result;
}

// ============================================================================
// Judges
// ============================================================================
// Each chosen row takes one unused spare row, whose failing I/Os then need
// columns unless a used spare column already replaces them.
bool exhaustive_repairable(const RaInputs& in, const FailMap& map) {
  const RaShape& s = in.shape;
  const int good_count = __builtin_popcount(good_col_mask(in, map));

  Bits replaced;
  for (int k = 0; k < s.spare_cols; ++k)
    if ((in.rep.col_en >> k) & 1) replaced.set(int(in.rep.col[k]), true);

  // no repair for a cell in a used line
  for (const auto& entry : map.cells) {
    if ((entry.second & replaced).any()) return false;
    for (int k = 0; k < s.spare_rows; ++k)
      if (((in.rep.row_en >> k) & 1) && in.rep.row[k] == entry.first && entry.second.any())
        return false;
  }

  std::vector<Bits> row_ios;
  for (const auto& entry : map.cells)
    if (entry.second.any()) row_ios.push_back(entry.second);
  const int n = int(row_ios.size());

  // ORs of the rows before index i and from index i on
  std::vector<Bits> before(n + 1), after(n + 1);
  for (int i = 0; i < n; ++i) before[i + 1] = before[i] | row_ios[i];
  for (int i = n - 1; i >= 0; --i) after[i] = after[i + 1] | row_ios[i];

  std::vector<int> unused;
  for (int k = 0; k < s.spare_rows; ++k)
    if (!((in.rep.row_en >> k) & 1)) unused.push_back(k);

  // every subset of unused spare rows, and every set of as many failing rows
  const int subsets = 1 << unused.size();
  for (int mask = 0; mask < subsets; ++mask) {
    Bits spare_need;
    int spares = 0;
    for (size_t j = 0; j < unused.size(); ++j)
      if ((mask >> j) & 1) {
        spare_need |= map.spare_row_ios[unused[j]] & ~replaced;
        ++spares;
      }
    if (spare_need.popcount() > good_count) continue;

    if ((spare_need | after[0]).popcount() <= good_count) return true;
    if (spares >= 1)
      for (int a = 0; a < n; ++a)
        if ((spare_need | before[a] | after[a + 1]).popcount() <= good_count) return true;
    if (spares >= 2)
      for (int a = 0; a < n; ++a) {
        Bits middle;
        for (int b = a + 1; b < n; ++b) {
          if ((spare_need | before[a] | middle | after[b + 1]).popcount() <= good_count)
            return true;
          middle |= row_ios[b];
        }
      }
    static_assert(kMaxSpareRows <= 2, "row subsets beyond two are not enumerated");
  }
  return false;
}

std::string check_repair(const RaInputs& in, const FailMap& map, const RaResult& result) {
  const RaShape& s = in.shape;
  std::ostringstream err;
  if (result.state != RaState::Clean && result.state != RaState::Repaired) {
    err << "state " << state_name(result.state) << " is no repair";
    return err.str();
  }

  // repair register entries kept
  for (int k = 0; k < s.spare_rows; ++k)
    if (((in.rep.row_en >> k) & 1) &&
        (!((result.row_en >> k) & 1) || result.row[k] != in.rep.row[k]))
      err << "used spare row " << k << " changed; ";
  for (int k = 0; k < s.spare_cols; ++k)
    if (((in.rep.col_en >> k) & 1) &&
        (!((result.col_en >> k) & 1) || result.col[k] != in.rep.col[k]))
      err << "used spare column " << k << " changed; ";
  if (result.row_en >> s.spare_rows) err << "row enable beyond the spare rows; ";
  if (result.col_en >> s.spare_cols) err << "column enable beyond the spare columns; ";

  // repaired I/Os and rows
  Bits repaired;
  for (int k = 0; k < s.spare_cols; ++k) {
    if (!((result.col_en >> k) & 1)) continue;
    if (result.col[k] >= uint32_t(s.data_w)) {
      err << "spare column " << k << " on I/O " << result.col[k] << " past the data bits; ";
      continue;
    }
    repaired.set(int(result.col[k]), true);
    const bool fresh = !((in.rep.col_en >> k) & 1);
    if (fresh && ((map.bad_cols >> k) & 1)) err << "bad spare column " << k << " allocated; ";
  }
  std::vector<uint32_t> repaired_rows;
  for (int k = 0; k < s.spare_rows; ++k) {
    if (!((result.row_en >> k) & 1)) continue;
    repaired_rows.push_back(result.row[k]);
    const bool fresh = !((in.rep.row_en >> k) & 1);
    if (!fresh) continue;
    if (result.row[k] >> s.row_bits) err << "spare row " << k << " past the row field; ";
    const Bits open = map.spare_row_ios[k] & ~repaired;
    if (open.any())
      err << "spare row " << k << " allocated with failing I/Os " << io_list(open)
          << " not column-repaired; ";
  }

  // fails in used lines
  for (const auto& entry : map.cells) {
    for (int k = 0; k < s.spare_rows; ++k)
      if (((in.rep.row_en >> k) & 1) && in.rep.row[k] == entry.first && entry.second.any())
        err << "row " << entry.first << " fails in used spare row " << k << "; ";
    for (int k = 0; k < s.spare_cols; ++k)
      if (((in.rep.col_en >> k) & 1) && in.rep.col[k] < uint32_t(s.data_w) &&
          entry.second.get(int(in.rep.col[k])))
        err << "row " << entry.first << " fails on I/O " << in.rep.col[k] << " of used spare column "
            << k << "; ";
  }

  // cover
  int uncovered = 0;
  for (const auto& entry : map.cells) {
    if (std::find(repaired_rows.begin(), repaired_rows.end(), entry.first) != repaired_rows.end())
      continue;
    const Bits open = entry.second & ~repaired;
    if (!open.any()) continue;
    if (uncovered++ < 4) err << "row " << entry.first << " I/Os " << io_list(open) << " uncovered; ";
  }
  if (uncovered > 4) err << uncovered << " rows uncovered in all; ";
  return err.str();
}

}  // namespace ra
