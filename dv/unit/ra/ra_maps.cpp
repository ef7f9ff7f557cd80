// ============================================================================
// ra_maps.cpp : random fault maps and March C+ fail streams
// ============================================================================
#include "ra_maps.h"

#include <algorithm>
#include <map>
#include <random>
#include <set>
#include <tuple>

#include "march_model.h"

ra::RaInputs ra_inputs(Shape shape) {
  ra::RaInputs in;
  in.shape = shape == Shape::A ? ra::RaShape::a() : ra::RaShape::b();
  return in;
}

FaultMap empty_map(Shape shape) {
  FaultMap map;
  map.shape = shape;
  map.in = ra_inputs(shape);
  for (int i = 0; i < kMapRows; ++i) map.row_label.push_back(uint32_t(i));
  return map;
}

ra::FailMap FaultMap::expected() const {
  const int data_w = in.shape.data_w;
  ra::FailMap fails;
  for (const StuckCell& cell : cells) {
    if (cell.bit >= data_w) {
      fails.bad_cols |= 1u << (cell.bit - data_w);
    } else if (cell.spare) {
      fails.spare_row_ios[cell.row].set(cell.bit, true);
    } else {
      fails.cells[row_label[cell.row]].set(cell.bit, true);
    }
  }
  return fails;
}

// ----------------------------------------------------------------------------
// Random maps
// ----------------------------------------------------------------------------
namespace {

class MapBuilder {
 public:
  MapBuilder(Shape shape, uint64_t seed) : rng_(seed), used_rng_(seed ^ 0x2545f4914f6cdd1dull) {
    map_.shape = shape;
    map_.in = ra_inputs(shape);
    const ra::RaShape& s = map_.in.shape;
    data_w_ = s.data_w;
    cols_ = 1 << s.col_bits;
  }

  int pick(int n) { return int(rng_() % uint64_t(n)); }
  bool chance(int percent) { return pick(100) < percent; }

  FaultMap build() {
    const ra::RaShape& s = map_.in.shape;
    ra::RepairRegister& rep = map_.in.rep;

    // repair register in use
    if (chance(30)) {
      for (int k = 0; k < s.spare_rows; ++k)
        if (chance(50)) {
          rep.row_en |= 1u << k;
          rep.row[k] = uint32_t(pick(1 << s.row_bits));
        }
      for (int k = 0; k < s.spare_cols; ++k)
        if (chance(50)) {
          rep.col_en |= 1u << k;
          do rep.col[k] = uint32_t(pick(data_w_));
          while (k == 1 && (rep.col_en & 1) && rep.col[1] == rep.col[0]);
        }
    }

    // slice rows of the March rows, clear of rows the register repairs
    std::set<uint32_t> labels;
    while (labels.size() < size_t(kMapRows)) {
      const uint32_t row = uint32_t(pick(1 << s.row_bits));
      bool used = false;
      for (int k = 0; k < s.spare_rows; ++k)
        used |= ((rep.row_en >> k) & 1) && rep.row[k] == row;
      if (!used) labels.insert(row);
    }
    map_.row_label.assign(labels.begin(), labels.end());
    map_.background = pick(4);

    // fault events, a few maps well past the spare limits
    const bool dense = chance(12);
    const int events = dense ? 6 + pick(7) : 1 + pick(4);
    if (dense && chance(50)) {
      const int scattered = 4 + pick(8);
      for (int i = 0; i < scattered; ++i) add(false, pick(kMapRows), pick(cols_), data_io());
    }
    for (int e = 0; e < events; ++e) {
      const int kind = pick(100);
      if (kind < 32) {
        add(false, pick(kMapRows), pick(cols_), data_io());
      } else if (kind < 48) {
        const int row = pick(kMapRows);
        const int count = 2 + pick(4);
        for (int i = 0; i < count; ++i) add(false, row, pick(cols_), data_io());
      } else if (kind < 62) {
        const int io = data_io();
        const int rows = chance(30) ? kMapRows : 3 + pick(kMapRows - 3);
        for (int i = 0; i < rows; ++i) add(false, pick(kMapRows), pick(cols_), io);
      } else if (kind < 72) {
        const int row = pick(kMapRows - 2);
        const int io = pick(data_w_ - 2);
        const int col = pick(cols_);
        const int height = 2 + pick(2);
        const int width = 2 + pick(2);
        for (int r = 0; r < height && row + r < kMapRows; ++r)
          for (int b = 0; b < width; ++b)
            if (!io_used(io + b)) add(false, row + r, col, io + b);
      } else if (kind < 84) {
        const int k = pick(s.spare_rows);
        if ((rep.row_en >> k) & 1) continue;
        const int count = 1 + pick(3);
        for (int i = 0; i < count; ++i) add(true, k, pick(cols_), data_io());
      } else if (kind < 92) {
        // bit line fault through the main rows and the spare rows
        const int io = data_io();
        const int col = pick(cols_);
        const int rows = 1 + pick(kMapRows);
        for (int i = 0; i < rows; ++i) add(false, pick(kMapRows), col, io);
        for (int k = 0; k < s.spare_rows; ++k)
          if (!((rep.row_en >> k) & 1)) add(true, k, col, io);
      } else {
        const int k = pick(s.spare_cols);
        if ((rep.col_en >> k) & 1) continue;
        const int spare_row = pick(s.spare_rows);
        if (chance(50) && !((rep.row_en >> spare_row) & 1))
          add(true, spare_row, pick(cols_), data_w_ + k);
        else
          add(false, pick(kMapRows), pick(cols_), data_w_ + k);
      }
    }

    // A second generator places faults in used lines, so the maps above stay
    // the same for every seed that gets none.
    if ((rep.row_en | rep.col_en) && used_pick(100) < 25) add_used_line_fault();
    return map_;
  }

 private:
  bool io_used(int io) const {
    const ra::RepairRegister& rep = map_.in.rep;
    for (int k = 0; k < map_.in.shape.spare_cols; ++k)
      if (((rep.col_en >> k) & 1) && rep.col[k] == uint32_t(io)) return true;
    return false;
  }

  // data I/Os outside the used spare columns
  int data_io() {
    int io;
    do io = pick(data_w_);
    while (io_used(io));
    return io;
  }

  void add(bool spare, int row, int col, int bit) {
    if (!taken_.insert(std::make_tuple(spare, row, col, bit)).second) return;
    map_.cells.push_back({spare, row, col, bit, pick(2)});
  }

  int used_pick(int n) { return int(used_rng_() % uint64_t(n)); }

  void add_used(int row, int col, int bit) {
    if (!taken_.insert(std::make_tuple(false, row, col, bit)).second) return;
    map_.cells.push_back({false, row, col, bit, used_pick(2)});
  }

  // A used row takes the place of one March row label, and its cells then
  // fail in that row. A used column gets stuck cells on its I/O.
  void add_used_line_fault() {
    const ra::RaShape& s = map_.in.shape;
    const ra::RepairRegister& rep = map_.in.rep;
    std::vector<int> rows;
    std::vector<int> cols;
    for (int k = 0; k < s.spare_rows; ++k)
      if ((rep.row_en >> k) & 1) rows.push_back(k);
    for (int k = 0; k < s.spare_cols; ++k)
      if ((rep.col_en >> k) & 1) cols.push_back(k);

    if (!rows.empty() && (cols.empty() || used_pick(2) == 0)) {
      const uint32_t used_row = rep.row[rows[size_t(used_pick(int(rows.size())))]];
      std::vector<uint32_t>& labels = map_.row_label;
      labels[size_t(used_pick(kMapRows))] = used_row;
      std::sort(labels.begin(), labels.end());
      const int row = int(std::find(labels.begin(), labels.end(), used_row) - labels.begin());
      const int count = 1 + used_pick(2);
      for (int i = 0; i < count; ++i) {
        int io;
        do io = used_pick(data_w_);
        while (io_used(io));
        add_used(row, used_pick(cols_), io);
      }
    } else {
      const int io = int(rep.col[cols[size_t(used_pick(int(cols.size())))]]);
      const int count = 1 + used_pick(3);
      for (int i = 0; i < count; ++i) add_used(used_pick(kMapRows), used_pick(cols_), io);
    }
  }

  std::mt19937_64 rng_;
  std::mt19937_64 used_rng_;
  FaultMap map_;
  int data_w_ = 0;
  int cols_ = 0;
  std::set<std::tuple<bool, int, int, int>> taken_;
};

}  // namespace

FaultMap random_map(Shape shape, uint64_t seed) {
  MapBuilder builder(shape, seed * 0x9e3779b97f4a7c15ull + (shape == Shape::A ? 1 : 2));
  return builder.build();
}

// ----------------------------------------------------------------------------
// March C+ streams
// ----------------------------------------------------------------------------
// The faulty memory has kMapRows main rows. Rows are relabelled after the
// run, which keeps the order of the stream because labels ascend.
namespace {

Topo map_topo(Shape shape) {
  Topo topo = default_topo(shape);
  topo.row_bits = kMapRowBits;
  return topo;
}

uint32_t cell_addr(const ra::RaShape& s, const StuckCell& cell) {
  uint32_t addr = uint32_t(cell.col);
  if (!cell.spare || s.spare_rows == 2) addr |= uint32_t(cell.row) << s.col_bits;
  return addr;
}

// the comparator skips spare I/O bits of used spare columns
Bits compared_bits(const FaultMap& map) {
  const ra::RaShape& s = map.in.shape;
  Bits compared = Bits::ones(s.data_w + s.spare_cols);
  for (int k = 0; k < s.spare_cols; ++k)
    if ((map.in.rep.col_en >> k) & 1) compared.set(s.data_w + k, false);
  return compared;
}

FailRead slice_read(const FaultMap& map, bool main, uint32_t addr, const Bits& vec) {
  const int col_bits = map.in.shape.col_bits;
  if (main) addr = (map.row_label[addr >> col_bits] << col_bits) | (addr & ((1u << col_bits) - 1));
  return {main, addr, vec};
}

struct ReadOp {
  bool down;
  bool invert;
};

// reads of the built-in March C+ in program order, element by element
const std::vector<std::vector<ReadOp>>& march_cp_reads() {
  static const std::vector<std::vector<ReadOp>> reads = {
      {{false, false}, {false, true}},
      {{false, true}, {false, false}},
      {{true, false}, {true, true}},
      {{true, true}, {true, false}},
      {{true, false}}};
  return reads;
}

}  // namespace

// Only words with stuck cells can fail, so the walk visits just those words in
// the element's address order, pass by pass.
std::vector<FailRead> march_stream(const FaultMap& map) {
  const ra::RaShape& s = map.in.shape;
  const Topo topo = map_topo(map.shape);
  const MacroModel mem(map.shape, topo, 1);
  const Bits compared = compared_bits(map);
  const uint32_t lfsr = lfsr_seed_value(1);

  std::vector<FailRead> stream;
  for (const PassGeom& pass : lane_passes(map.shape, topo)) {
    // stuck pin values of each faulty word
    std::map<uint32_t, std::pair<Bits, Bits>> words;
    for (const StuckCell& cell : map.cells) {
      if (cell.spare != pass.spare) continue;
      const uint32_t addr = cell_addr(s, cell);
      const int prow = mem.prow_of(addr, cell.spare);
      const int pcol = mem.pcol_of(addr, cell.bit);
      auto& word = words[addr];
      word.first.set(cell.bit, true);
      word.second.set(cell.bit, (cell.value ^ (mem.inverted(prow, pcol) ? 1 : 0)) != 0);
    }

    for (const auto& element : march_cp_reads()) {
      std::vector<uint32_t> order;
      for (const auto& word : words) order.push_back(word.first);
      if (element.front().down) std::reverse(order.begin(), order.end());
      for (uint32_t addr : order) {
        const auto& word = words[addr];
        for (const ReadOp& read : element) {
          const Bits expected = pin_word(map.shape, topo, pass, addr, map.background, lfsr, read.invert);
          const Bits vec = (expected ^ word.second) & word.first & compared;
          if (vec.any()) stream.push_back(slice_read(map, !pass.spare, addr, vec));
        }
      }
    }
  }
  return stream;
}

std::vector<FailRead> interpreter_stream(const FaultMap& map) {
  const ra::RaShape& s = map.in.shape;
  const Topo topo = map_topo(map.shape);
  MacroModel mem(map.shape, topo, 1);

  for (const StuckCell& cell : map.cells) {
    const uint32_t addr = cell_addr(s, cell);
    Fault fault;
    fault.kind = Fault::StuckAt;
    fault.prow = mem.prow_of(addr, cell.spare);
    fault.pcol = mem.pcol_of(addr, cell.bit);
    fault.value = cell.value;
    mem.add_fault(fault);
  }

  LaneCfg cfg;
  cfg.shape = map.shape;
  cfg.topo = topo;
  cfg.bg_count = 1;
  cfg.bg_kind[0] = map.background;
  cfg.program = march_cp_program();
  const LaneResult lane = run_lane(cfg, &mem);

  const Bits compared = compared_bits(map);
  std::vector<FailRead> stream;
  for (const ModelFail& fail : lane.fails) {
    const Bits vec = fail.failing_bits & compared;
    if (vec.any()) stream.push_back(slice_read(map, fail.pass == 1, fail.addr, vec));
  }
  return stream;
}
