// ============================================================================
// march_model.cpp : March lane interpreter, addresses and backgrounds
// ============================================================================
#include "march_model.h"

#include <algorithm>
#include <sstream>
#include <stdexcept>

// ----------------------------------------------------------------------------
// Shape geometry
// ----------------------------------------------------------------------------
namespace {

struct ShapeFacts {
  int data_w;
  int macro_w;
  int addr_w;
  int row_bits;
  int col_bits;
  int spare_rows;
};

//                                  data  macro  addr  rows  cols  spare
const ShapeFacts kShapeFacts[4] = {{72,   74,    13,   10,   3,    2},
                                   {144,  146,   11,   9,    2,    1},
                                   {128,  128,   9,    7,    2,    0},
                                   {64,   64,    12,   9,    3,    0}};

const ShapeFacts& geom(Shape shape) { return kShapeFacts[static_cast<int>(shape)]; }

constexpr uint32_t kLfsrTaps = 0x00400007u;

}  // namespace

int shape_data_width(Shape shape) { return geom(shape).data_w; }
int shape_macro_width(Shape shape) { return geom(shape).macro_w; }
int shape_addr_width(Shape shape) { return geom(shape).addr_w; }
int shape_full_row_bits(Shape shape) { return geom(shape).row_bits; }
int shape_full_col_bits(Shape shape) { return geom(shape).col_bits; }
int shape_spare_rows(Shape shape) { return geom(shape).spare_rows; }

// ----------------------------------------------------------------------------
// Microcode decode
// ----------------------------------------------------------------------------
Instr decode_instr(uint32_t word) {
  Instr instr;
  const uint32_t kind = (word >> 29) & 0x7;
  switch (kind) {
    case 0: instr.kind = InstrKind::Element; break;
    case 1: instr.kind = InstrKind::Loop; break;
    case 2: instr.kind = InstrKind::Pause; break;
    case 3: instr.kind = InstrKind::Wait; break;
    default: instr.kind = InstrKind::End; break;
  }
  instr.mark = (word >> 28) & 1;

  const uint32_t order = (word >> 26) & 0x3;
  instr.order = order == 1 ? AddrOrder::RowFast
              : order == 2 ? AddrOrder::AddrComplement
                           : AddrOrder::ColumnFast;
  instr.down = (word >> 25) & 1;
  instr.nops = static_cast<int>((word >> 22) & 0x7) + 1;
  for (int k = 0; k < kMaxOps; ++k) {
    instr.write[k]  = (word >> (2 * k)) & 1;
    instr.invert[k] = (word >> (2 * k + 1)) & 1;
  }

  // CONC and CPOL are element fields; in a pause the same bits are CYCLES
  if (instr.kind == InstrKind::Element) {
    instr.conc = (word >> 21) & 1;
    instr.cpol = (word >> 20) & 1;
  }

  instr.cycles = word & 0xFFFFFFu;
  if (instr.cycles == 0) instr.cycles = 1;
  return instr;
}

std::string instr_text(const Instr& instr) {
  std::ostringstream text;
  switch (instr.kind) {
    case InstrKind::Element: {
      static const char* const kOrder[] = {"col", "row", "comp"};
      text << (instr.down ? "down" : "up") << "/" << kOrder[static_cast<int>(instr.order)]
           << " (";
      for (int k = 0; k < instr.nops; ++k) {
        if (k) text << ",";
        text << (instr.write[k] ? "w" : "r") << (instr.invert[k] ? "1" : "0");
        // a write of a concurrent element carries a read of the next word
        if (instr.conc && instr.write[k]) text << "||rn" << (instr.cpol ? "1" : "0");
      }
      text << ")";
      break;
    }
    case InstrKind::Loop: text << "LOOP"; break;
    case InstrKind::Pause: text << "PAUSE " << instr.cycles; break;
    case InstrKind::Wait: text << "WAIT"; break;
    case InstrKind::End: text << "END"; break;
  }
  if (instr.mark) text << " MARK";
  return text.str();
}

// ----------------------------------------------------------------------------
// Microcode encode
// ----------------------------------------------------------------------------
uint32_t encode_element(AddrOrder order, bool down, const std::vector<OpSpec>& ops, bool mark,
                        bool conc, bool cpol) {
  if (ops.empty() || ops.size() > static_cast<size_t>(kMaxOps))
    throw std::invalid_argument("element needs 1 to 8 operations");
  uint32_t word = 0;
  word |= static_cast<uint32_t>(mark) << 28;
  word |= static_cast<uint32_t>(order) << 26;
  word |= static_cast<uint32_t>(down) << 25;
  word |= static_cast<uint32_t>(ops.size() - 1) << 22;
  word |= static_cast<uint32_t>(conc) << 21;
  word |= static_cast<uint32_t>(cpol) << 20;
  for (size_t k = 0; k < ops.size(); ++k) {
    word |= static_cast<uint32_t>(ops[k].write) << (2 * k);
    word |= static_cast<uint32_t>(ops[k].invert) << (2 * k + 1);
  }
  return word;
}

uint32_t encode_loop(bool mark) { return (1u << 29) | (static_cast<uint32_t>(mark) << 28); }

uint32_t encode_pause(uint32_t cycles, bool mark) {
  return (2u << 29) | (static_cast<uint32_t>(mark) << 28) | (cycles & 0xFFFFFFu);
}

uint32_t encode_wait(bool mark) { return (3u << 29) | (static_cast<uint32_t>(mark) << 28); }

uint32_t encode_end() { return 4u << 29; }

std::vector<OpSpec> parse_ops(const std::string& text) {
  std::vector<OpSpec> ops;
  std::istringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) {
    if (item.size() != 2 || (item[0] != 'r' && item[0] != 'w') ||
        (item[1] != '0' && item[1] != '1'))
      throw std::invalid_argument("bad op '" + item + "'");
    ops.push_back({item[0] == 'w', item[1] == '1'});
  }
  return ops;
}

// ----------------------------------------------------------------------------
// Built-in programs
// ----------------------------------------------------------------------------
std::vector<uint32_t> march_cp_program() {
  const AddrOrder col = AddrOrder::ColumnFast;
  return {encode_element(col, false, parse_ops("w0"), true),
          encode_element(col, false, parse_ops("r0,w1,r1")),
          encode_element(col, false, parse_ops("r1,w0,r0")),
          encode_element(col, true, parse_ops("r0,w1,r1")),
          encode_element(col, true, parse_ops("r1,w0,r0")),
          encode_element(col, true, parse_ops("r0")),
          encode_loop(),
          encode_end()};
}

std::vector<uint32_t> rom_read_program() {
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0")), encode_end()};
}

// Section 8.2: writes of elements 1 to 8 carry a concurrent read of the next
// word, column-fast (word line) then row-fast (bit line), each up and down
// with both written values. No MARK and no LOOP: one solid pass.
std::vector<uint32_t> two_port_program() {
  const AddrOrder col = AddrOrder::ColumnFast;
  const AddrOrder row = AddrOrder::RowFast;
  const std::vector<OpSpec> r0w1 = parse_ops("r0,w1");
  const std::vector<OpSpec> r1w0 = parse_ops("r1,w0");
  return {encode_element(col, false, parse_ops("w0")),
          encode_element(col, false, r0w1, false, true, false),
          encode_element(col, false, r1w0, false, true, true),
          encode_element(col, true, r0w1, false, true, false),
          encode_element(col, true, r1w0, false, true, true),
          encode_element(row, false, r0w1, false, true, false),
          encode_element(row, false, r1w0, false, true, true),
          encode_element(row, true, r0w1, false, true, false),
          encode_element(row, true, r1w0, false, true, true),
          encode_element(col, true, parse_ops("r0")),
          encode_end()};
}

// March C+ without its initializing element, MARK on the first read element
std::vector<uint32_t> transparent_march_cp_program() {
  const AddrOrder col = AddrOrder::ColumnFast;
  return {encode_element(col, false, parse_ops("r0,w1,r1"), true),
          encode_element(col, false, parse_ops("r1,w0,r0")),
          encode_element(col, true, parse_ops("r0,w1,r1")),
          encode_element(col, true, parse_ops("r1,w0,r0")),
          encode_element(col, true, parse_ops("r0")),
          encode_loop(),
          encode_end()};
}

// ----------------------------------------------------------------------------
// Passes and address orders
// ----------------------------------------------------------------------------
std::vector<PassGeom> lane_passes(Shape shape, const Topo& topo) {
  const int cols = shape_full_col_bits(shape);
  std::vector<PassGeom> passes;
  if (shape == Shape::A) passes.push_back({true, 1, cols, 2u << cols});
  if (shape == Shape::B) passes.push_back({true, 0, cols, 1u << cols});
  passes.push_back({false, topo.row_bits, cols, 1u << (topo.row_bits + cols)});
  return passes;
}

uint32_t order_address(const PassGeom& pass, AddrOrder order, uint32_t step) {
  switch (order) {
    case AddrOrder::RowFast: {
      const uint32_t row_mask = (1u << pass.row_bits) - 1;
      return ((step & row_mask) << pass.col_bits) | (step >> pass.row_bits);
    }
    case AddrOrder::AddrComplement: {
      const uint32_t half = step >> 1;
      return (step & 1) ? pass.words - 1 - half : half;
    }
    default:
      return step;
  }
}

// ----------------------------------------------------------------------------
// Cell parities and backgrounds
// ----------------------------------------------------------------------------
CellParity cell_parity(const Topo& topo, const PassGeom& pass, uint32_t addr, int bit) {
  const uint32_t col = addr & ((1u << pass.col_bits) - 1);
  const uint32_t row = addr >> pass.col_bits;

  CellParity cell;
  if (pass.spare) {
    // spare row k sits at ROWS+k and is never twisted
    cell.prow = static_cast<int>(row & 1);
  } else {
    const uint32_t row1 = topo.row_bits > 1 ? (row >> 1) & 1 : 0;
    cell.prow = static_cast<int>((row ^ (topo.twist ? row1 : 0)) & 1);
  }
  cell.pcol = static_cast<int>((col & 1) ^ ((topo.mirror && (bit & 1)) ? 1 : 0));
  cell.scramble = (topo.scr_row ? cell.prow : 0) ^ (topo.scr_col ? cell.pcol : 0);
  return cell;
}

uint32_t lfsr_step(uint32_t value) {
  return (value << 1) ^ ((value & 0x80000000u) ? kLfsrTaps : 0u);
}

uint32_t lfsr_seed_value(uint32_t seed) { return seed ? seed : 1u; }

int background_bit(int kind, const CellParity& cell, uint32_t lfsr, int bit) {
  switch (kind) {
    case 0: return 0;
    case 1: return cell.prow ^ cell.pcol;
    case 2: return cell.prow;
    case 3: return cell.pcol;
    case 4: return static_cast<int>((lfsr >> (bit % 32)) & 1);
    default: throw std::invalid_argument("background kind out of range");
  }
}

Bits pin_word(Shape shape, const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
              uint32_t lfsr, bool invert) {
  Bits word;
  const int width = shape_macro_width(shape);
  for (int bit = 0; bit < width; ++bit) {
    const CellParity cell = cell_parity(topo, pass, addr, bit);
    const int value = background_bit(kind, cell, lfsr, bit) ^ cell.scramble ^ (invert ? 1 : 0);
    word.set(bit, value != 0);
  }
  return word;
}

LaneCode lane_code(const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
                   uint32_t lfsr, bool invert) {
  LaneCode code;
  code.lfsr_sel = kind == 4;
  code.lfsr = lfsr;
  const CellParity even = cell_parity(topo, pass, addr, 0);
  const CellParity odd  = cell_parity(topo, pass, addr, 1);
  const int base_even = code.lfsr_sel ? 0 : background_bit(kind, even, 0, 0);
  const int base_odd  = code.lfsr_sel ? 0 : background_bit(kind, odd, 0, 1);
  code.x_even = (base_even ^ even.scramble ^ (invert ? 1 : 0)) != 0;
  code.x_odd  = (base_odd ^ odd.scramble ^ (invert ? 1 : 0)) != 0;
  return code;
}

Bits expand_code(const LaneCode& code, int width) {
  Bits word;
  for (int bit = 0; bit < width; ++bit) {
    const bool lfsr_bit = code.lfsr_sel && ((code.lfsr >> (bit % 32)) & 1);
    word.set(bit, lfsr_bit ^ ((bit & 1) ? code.x_odd : code.x_even));
  }
  return word;
}

// P acts on pin values, so neither the scramble nor the physical background
// of section 9.3 enters it
LaneCode transparent_code(const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
                          uint32_t lfsr, bool invert) {
  LaneCode code = {false, false, false, lfsr};
  if (!invert) return code;
  if (kind == 4) {
    code.lfsr_sel = true;
    return code;
  }
  auto pattern_bit = [&](int bit) {
    const CellParity cell = cell_parity(topo, pass, addr, bit);
    return kind == 0 ? 1 : background_bit(kind, cell, 0, bit);
  };
  code.x_even = pattern_bit(0) != 0;
  code.x_odd = pattern_bit(1) != 0;
  return code;
}

Bits transparent_pattern(Shape shape, const Topo& topo, const PassGeom& pass, uint32_t addr,
                         int kind, uint32_t lfsr) {
  return expand_code(transparent_code(topo, pass, addr, kind, lfsr, true),
                     shape_macro_width(shape));
}

// ----------------------------------------------------------------------------
// Lane interpreter
// ----------------------------------------------------------------------------
namespace {

std::vector<uint32_t> padded_program(const std::vector<uint32_t>& program) {
  // unwritten microcode words reset to zero, which decodes as up (r0)
  std::vector<uint32_t> words(program);
  if (words.size() > static_cast<size_t>(kUcodeDepth))
    throw std::invalid_argument("program longer than 64 words");
  words.resize(kUcodeDepth, 0u);
  return words;
}

// Maps unfrozen time onto pin time by skipping the frozen pin cycles.
class FreezeMap {
 public:
  explicit FreezeMap(const std::vector<uint64_t>& frozen) : frozen_(frozen) {
    std::sort(frozen_.begin(), frozen_.end());
    frozen_.erase(std::unique(frozen_.begin(), frozen_.end()), frozen_.end());
  }

  // Calls must come with non-decreasing `unfrozen` values.
  uint64_t pin_cycle(uint64_t unfrozen) {
    while (next_ < frozen_.size() && frozen_[next_] <= unfrozen + skipped_) {
      ++skipped_;
      ++next_;
    }
    return unfrozen + skipped_;
  }

  // single look-ups that leave the running state alone
  uint64_t pin_of(uint64_t unfrozen) const {
    uint64_t skipped = 0;
    for (uint64_t cycle : frozen_) {
      if (cycle > unfrozen + skipped) break;
      ++skipped;
    }
    return unfrozen + skipped;
  }

  // unfrozen time of the first unfrozen pin cycle at or after `pin`
  uint64_t unfrozen_of(uint64_t pin) const {
    const auto below = std::lower_bound(frozen_.begin(), frozen_.end(), pin);
    return pin - static_cast<uint64_t>(below - frozen_.begin());
  }

 private:
  std::vector<uint64_t> frozen_;
  size_t next_ = 0;
  uint64_t skipped_ = 0;
};

struct PassWalker {
  const LaneCfg& cfg;
  const std::vector<uint32_t>& words;
  size_t wait_index = 0;

  // Walks one pass, calls visit() for every executed instruction and returns
  // the pass cost.
  template <class Visit>
  uint64_t walk(const PassGeom& pass, uint64_t start, Visit&& visit) {
    int pc = 0;
    int bg = 0;
    int loop_start = 0;
    uint32_t lfsr = lfsr_seed_value(cfg.seed);
    uint64_t time = start;
    // every taken LOOP raises bg, so the walk is bounded
    for (;;) {
      if (pc >= kUcodeDepth) {
        visit(pass, -1, InstrKind::End, Instr{}, bg, lfsr, time, 1);
        time += 1;
        break;
      }
      // MARK counts from the start of its own instruction, so a LOOP that
      // carries MARK jumps to itself.
      const Instr instr = decode_instr(words[pc]);
      if (instr.mark) loop_start = pc;
      uint64_t cost = 0;
      switch (instr.kind) {
        case InstrKind::Element:
          cost = static_cast<uint64_t>(instr.nops) * pass.words;
          break;
        case InstrKind::Loop:
        case InstrKind::End:
          cost = 1;
          break;
        case InstrKind::Pause:
          cost = instr.cycles;
          break;
        case InstrKind::Wait:
          cost = wait_index < cfg.wait_cycles.size() ? cfg.wait_cycles[wait_index] : 1;
          ++wait_index;
          break;
      }
      visit(pass, pc, instr.kind, instr, bg, lfsr, time, cost);
      time += cost;

      // A LOOP after the last background falls through and keeps that
      // background, so any later LOOP of the pass falls through as well.
      if (instr.kind == InstrKind::End) break;
      if (instr.kind == InstrKind::Loop && bg + 1 < cfg.bg_count) {
        ++bg;
        lfsr = lfsr_step(lfsr);
        pc = loop_start;
      } else {
        ++pc;
      }
    }
    return time - start;
  }
};

// The built-in two-port program runs the solid background with index 0
// whatever BG_COUNT and BG_LIST hold (section 8.2).
LaneCfg effective_cfg(const LaneCfg& given) {
  if (!given.solid_only) return given;
  LaneCfg cfg = given;
  cfg.bg_count = 1;
  for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = 0;
  return cfg;
}

void check_cfg(const LaneCfg& cfg) {
  if (cfg.bg_count < 1 || cfg.bg_count > kMaxBg)
    throw std::invalid_argument("background count out of range");
  for (int k = 0; k < cfg.bg_count; ++k)
    if (cfg.bg_kind[k] < 0 || cfg.bg_kind[k] > 4)
      throw std::invalid_argument("background kind out of range");
  if (cfg.topo.row_bits < 1 || cfg.topo.row_bits > shape_full_row_bits(cfg.shape))
    throw std::invalid_argument("row bits out of range");
  if (cfg.margin < 0 || cfg.margin > 0xF) throw std::invalid_argument("margin mask out of range");
  if (cfg.margin && (cfg.margin_gap < kMarginGapMin || cfg.margin_gap > kMarginGapMax))
    throw std::invalid_argument("margin gap out of range");
  // GROUP_CFG refuses the pair
  if (cfg.margin && cfg.transparent)
    throw std::invalid_argument("a transparent group cannot sweep the margin");
}

uint64_t rom_misr_step(uint64_t misr, uint64_t data) {
  return (misr << 1) ^ ((misr >> 63) ? 0x1Bull : 0ull) ^ data;
}

// ----------------------------------------------------------------------------
// Transparent passes
// ----------------------------------------------------------------------------
bool runs_transparent(const LaneCfg& cfg) { return cfg.transparent && cfg.shape != Shape::D; }

int element_reads(const Instr& instr) {
  int reads = 0;
  for (int j = 0; j < instr.nops; ++j) reads += instr.write[j] ? 0 : 1;
  return reads;
}

// Rules R1 to R3 as the instruction starts. `inverted` is the state of every
// word, which stays uniform because every word sees the same operations.
int rule_broken(const Instr& instr, bool& inverted) {
  switch (instr.kind) {
    case InstrKind::Element: {
      if (instr.write[0]) return 1;
      bool state = inverted;
      for (int j = 0; j < instr.nops; ++j) {
        if (instr.write[j])
          state = instr.invert[j];
        else if (instr.invert[j] != state)
          return 2;
      }
      inverted = state;
      return 0;
    }
    case InstrKind::Loop:
    case InstrKind::End:
      return inverted ? 3 : 0;
    default:
      return 0;
  }
}

struct TransparentEnd {
  uint64_t time = 0;                // unfrozen cycles run
  uint64_t error_time = 0;
  int      rule = 0;
  int      error_instr = -1;
  bool     aborted = false;
  bool     at_once = false;         // stopped in the prediction pass
};

// Walks the prediction pass and then the test pass over the main array.
// visit() sees every executed instruction with its unfrozen start and cost.
// `abort_at` is the abort edge in unfrozen time.
template <class Visit>
TransparentEnd walk_transparent(const LaneCfg& cfg, const std::vector<uint32_t>& words,
                                const PassGeom& pass, uint64_t abort_at, Visit&& visit) {
  TransparentEnd end;
  uint64_t time = 0;
  size_t wait_index = 0;
  for (const bool predict : {true, false}) {
    int pc = 0;
    int bg = 0;
    int loop_start = 0;
    uint32_t lfsr = lfsr_seed_value(cfg.seed);
    bool inverted = false;
    for (;;) {
      const bool past_end = pc >= kUcodeDepth;
      const Instr instr = past_end ? Instr{} : decode_instr(words[pc]);
      const int index = past_end ? -1 : pc;
      if (instr.mark && !past_end) loop_start = pc;

      if (predict && time >= abort_at) {
        end.aborted = end.at_once = true;
        end.time = time;
        return end;
      }
      if (predict) {
        const int rule = rule_broken(instr, inverted);
        if (rule) {
          end.rule = rule;
          end.error_instr = index;
          end.error_time = time;
          end.time = time;
          return end;
        }
      }

      // after the abort the test pass runs on to its next LOOP or END
      const bool deferred = !predict && time >= abort_at;
      uint64_t cost = 1;
      switch (instr.kind) {
        case InstrKind::Element:
          cost = predict ? static_cast<uint64_t>(element_reads(instr)) * pass.words
                         : static_cast<uint64_t>(instr.nops + transparent_bubbles(instr)) *
                               pass.words;
          break;
        case InstrKind::Pause:
          if (!predict && !deferred) cost = instr.cycles;
          break;
        case InstrKind::Wait:
          if (!predict && !deferred) {
            cost = wait_index < cfg.wait_cycles.size() ? cfg.wait_cycles[wait_index] : 1;
            ++wait_index;
          }
          break;
        default:
          break;
      }
      // a PAUSE or WAIT under way when the abort arrives ends there
      const bool idle_kind = instr.kind == InstrKind::Pause || instr.kind == InstrKind::Wait;
      if (!predict && !deferred && idle_kind && time + cost > abort_at) cost = abort_at - time;

      visit(predict, index, instr, bg, lfsr, time, cost);
      if (predict && time + cost > abort_at) {
        end.aborted = end.at_once = true;
        end.time = abort_at;
        return end;
      }
      time += cost;

      if (instr.kind == InstrKind::End) {
        end.aborted = deferred;
        break;
      }
      if (instr.kind == InstrKind::Loop) {
        if (deferred) {
          end.aborted = true;
          end.time = time;
          return end;
        }
        if (bg + 1 < cfg.bg_count) {
          ++bg;
          lfsr = lfsr_step(lfsr);
          pc = loop_start;
          continue;
        }
      }
      ++pc;
    }
  }
  end.time = time;
  return end;
}

// ----------------------------------------------------------------------------
// ECC classification
// ----------------------------------------------------------------------------
EccClass worst_class(const EccRead& read, int code_words) {
  EccClass worst = EccClass::Clean;
  for (int w = 0; w < code_words; ++w)
    if (read.word_class[w] > worst) worst = read.word_class[w];
  return worst;
}

// Classifies a transparent read by the syndromes of `value` (read data XOR
// pattern), records a failing read and returns the word to compact.
Bits transparent_ecc_read(const LaneCfg& cfg, const ModelOp& op, const Bits& value, bool predict,
                          LaneResult& result) {
  const int code_words = ecc_code_words(cfg.shape);
  EccRead read;
  read.offset = op.offset;
  read.pass = 1;
  read.addr = op.addr;
  read.predict = predict;
  Bits corrected = value;
  bool correctable = false;
  for (int w = 0; w < code_words; ++w) {
    read.syndrome[w] = ecc_word_syndrome(value, w);
    read.word_class[w] = ecc_class(read.syndrome[w]);
    if (read.word_class[w] != EccClass::Correctable) continue;
    correctable = true;
    const int bit = kEccWordBits * w + ecc_error_bit(read.syndrome[w]);
    corrected.set(bit, !corrected.get(bit));
  }
  read.cls = worst_class(read, code_words);
  if (read.cls == EccClass::Clean) return value;

  read.failed = read.cls == EccClass::Uncorrectable || (correctable && !cfg.ecc_correct);
  result.ecc.reads.push_back(read);
  ecc_account(result.ecc, read, code_words);
  if (read.failed) {
    ModelFail fail;
    fail.offset = op.offset;
    for (int w = 0; w < code_words; ++w) fail.failing_bits.set_field(8 * w, 8, read.syndrome[w]);
    fail.spare_fail = false;
    fail.pass = 1;
    fail.bg = op.bg;
    fail.instr = op.instr;
    fail.op = op.op;
    fail.addr = op.addr;
    fail.syndromes = true;
    result.fails.push_back(fail);
  }
  return cfg.ecc_correct ? corrected : value;
}

// Classifies a standard read by its failing bits per code word and, with
// ECC_CORRECT in the main pass, removes the tolerated cells. Returns the
// failing vector that the fail rules see.
Bits standard_ecc_read(const LaneCfg& cfg, const ModelOp& op, const Bits& diff, LaneResult& result) {
  const int code_words = ecc_code_words(cfg.shape);
  EccRead read;
  read.offset = op.offset;
  read.pass = op.pass;
  read.addr = op.addr;
  read.raw = diff;
  for (int w = 0; w < code_words; ++w) {
    read.syndrome[w] = ecc_word_syndrome(diff, w);
    read.word_class[w] = ecc_class_of_count((diff & ecc_code_word_mask(w)).popcount());
  }
  read.cls = worst_class(read, code_words);

  Bits remaining = diff;
  if (cfg.ecc_correct && !op.spare) {
    EccTable& table = result.ecc.table;
    // code word 0 first, so it takes the last free entry
    for (int w = 0; w < code_words; ++w) {
      const Bits failing = remaining & ecc_code_word_mask(w);
      int bit = -1;
      if (const EccTolerated* entry = table.find(op.addr, w)) {
        bit = kEccWordBits * w + entry->bit;
      } else if (failing.any() && !table.full()) {
        bit = failing.first_set();
        table.entries.push_back({op.addr, w, bit - kEccWordBits * w});
      }
      if (bit < 0) continue;
      if (remaining.get(bit)) read.tolerated.set(bit, true);
      remaining.set(bit, false);
    }
  }
  read.failed = remaining.any();
  if (read.cls != EccClass::Clean) {
    result.ecc.reads.push_back(read);
    ecc_account(result.ecc, read, code_words);
  }
  return remaining;
}

LaneResult run_transparent(const LaneCfg& cfg, MacroModel* mem,
                           const std::vector<uint64_t>& frozen) {
  const std::vector<uint32_t> words = padded_program(cfg.program);
  const int data_w = shape_data_width(cfg.shape);
  const Bits data_mask = Bits::ones(data_w);
  const PassGeom pass = lane_passes(cfg.shape, cfg.topo).back();

  LaneResult result;
  result.transparent = true;
  const int code_words = cfg.ecc ? ecc_code_words(cfg.shape) : 0;
  result.ecc.active = code_words > 0;
  result.ecc.table = cfg.ecc_table;
  FreezeMap freeze(frozen);
  const uint64_t abort_at =
      cfg.abort_offset == UINT64_MAX ? UINT64_MAX : freeze.unfrozen_of(cfg.abort_offset);
  uint64_t signature = 0;

  auto visit = [&](bool predict, int pc, const Instr& instr, int bg, uint32_t lfsr,
                   uint64_t first, uint64_t cost) {
    ModelStep step;
    step.start = freeze.pin_cycle(first);
    step.pass = 1;
    step.bg = bg;
    step.instr = pc;
    step.kind = instr.kind;
    step.predict = predict;
    if (instr.kind != InstrKind::Element) {
      step.cost = freeze.pin_cycle(first + cost) - step.start;
      result.steps.push_back(step);
      // lane_sig_load: the predicted register takes the signature, which restarts
      if (predict && instr.kind == InstrKind::End) {
        result.predicted = signature;
        signature = 0;
      }
      return;
    }

    const int kind_code = cfg.bg_kind[bg];
    uint64_t unfrozen = first;
    bool cut = false;
    for (uint32_t k = 0; k < pass.words && !cut; ++k) {
      const uint32_t index = instr.down ? pass.words - 1 - k : k;
      const uint32_t addr = order_address(pass, instr.order, index);
      Bits pattern = transparent_pattern(cfg.shape, cfg.topo, pass, addr, kind_code, lfsr);
      if (code_words) pattern = ecc_encoded(pattern, code_words);
      // the read data XOR its pattern, which is d on a good memory
      Bits held;
      for (int j = 0; j < instr.nops; ++j) {
        const bool write = instr.write[j];
        if (predict && write) continue;
        // the held value arrives a cycle after the read
        if (write && j > 0 && !instr.write[j - 1]) ++unfrozen;
        if (predict && unfrozen >= abort_at) {
          cut = true;
          break;
        }

        // every prediction read sends the all-zero code
        const Bits own = instr.invert[j] && !predict ? pattern : Bits();
        ModelOp op;
        op.offset = freeze.pin_cycle(unfrozen);
        op.we = write;
        op.spare = false;
        op.addr = addr;
        op.data = write ? (held ^ own) & data_mask : own;
        op.pass = 1;
        op.bg = bg;
        op.instr = pc;
        op.op = j;
        op.predict = predict;
        result.ops.push_back(op);
        ++unfrozen;

        const uint64_t cycle = cfg.base_cycle + op.offset;
        if (write) {
          if (mem) mem->write(cycle, addr, false, op.data, data_mask);
          continue;
        }
        const Bits seen = mem ? mem->read(cycle, addr, false) : Bits();
        const Bits value = predict ? seen : seen ^ own;
        const Bits compacted =
            mem && code_words ? transparent_ecc_read(cfg, op, value, predict, result) : value;
        signature = transparent_misr_step(signature, compacted, data_w);
        held = value & data_mask;
      }
    }
    step.cost = freeze.pin_cycle(cut ? abort_at : first + cost) - step.start;
    result.steps.push_back(step);
  };

  const TransparentEnd end = walk_transparent(cfg, words, pass, abort_at, visit);
  result.cost = end.time;
  for (const ModelStep& step : result.steps)
    if (!step.predict) {
      result.test_start = step.start;
      result.signature = signature;
      break;
    }

  if (end.rule) {
    result.rule_error = true;
    result.rule = end.rule;
    result.error_instr = end.error_instr;
    result.error_offset = freeze.pin_of(end.error_time);
    result.end_offset = result.error_offset;
  } else if (end.aborted) {
    result.aborted = true;
    if (end.at_once)
      result.stop_offset = cfg.abort_offset > 0 ? cfg.abort_offset - 1 : 0;
    else
      result.stop_offset = result.steps.back().start;
    result.end_offset = result.stop_offset;
  } else {
    // lane_sig_check at the test END
    result.end_offset = result.steps.back().start;
    if (signature != result.predicted) {
      ModelFail fail;
      fail.offset = result.end_offset;
      fail.failing_bits = Bits(signature ^ result.predicted);
      fail.spare_fail = false;
      fail.pass = 1;
      fail.bg = 0;
      fail.instr = kTransparentSigInstr;
      fail.op = kTransparentSigOp;
      fail.addr = (1u << shape_addr_width(cfg.shape)) - 1;
      result.fails.push_back(fail);
    }
  }
  return result;
}

}  // namespace

bool LaneResult::inst_fail() const {
  for (const ModelFail& fail : fails)
    if (!fail.spare_fail) return true;
  return false;
}

bool LaneResult::spare_fail() const {
  for (const ModelFail& fail : fails)
    if (fail.spare_fail) return true;
  return false;
}

unsigned LaneResult::margin_fail() const {
  unsigned bits = 0;
  for (const ModelFail& fail : fails) bits |= 1u << fail.step;
  return bits;
}

std::vector<uint64_t> LaneResult::dyn_offsets() const {
  std::vector<uint64_t> offsets;
  for (const ModelFail& fail : fails) offsets.push_back(fail.dyn_offset());
  return offsets;
}

bool op_visible(Shape shape, const ModelOp& op) { return shape != Shape::D || !op.we; }

LaneResult run_lane(const LaneCfg& given, MacroModel* mem, const std::vector<uint64_t>& frozen) {
  const LaneCfg cfg = effective_cfg(given);
  check_cfg(cfg);
  if (runs_transparent(cfg)) return run_transparent(cfg, mem, frozen);
  const std::vector<uint32_t> words = padded_program(cfg.program);
  const int data_w = shape_data_width(cfg.shape);
  const int macro_w = shape_macro_width(cfg.shape);
  const bool compares = cfg.shape != Shape::D;

  Bits data_mask;
  Bits full_mask;
  for (int bit = 0; bit < macro_w; ++bit) {
    full_mask.set(bit, true);
    if (bit < data_w) data_mask.set(bit, true);
  }

  LaneResult result;
  const int code_words = cfg.ecc ? ecc_code_words(cfg.shape) : 0;
  result.ecc.active = code_words > 0;
  result.ecc.table = cfg.ecc_table;
  FreezeMap freeze(frozen);
  PassWalker walker{cfg, words};
  uint64_t time = 0;
  // nothing from the abort's edge on reaches the pins or the macro
  const uint64_t abort = cfg.abort_offset;
  uint64_t last_start = 0;
  const bool sweep = cfg.margin != 0;
  const std::vector<int> sweep_steps = margin_steps(cfg.margin);

  for (size_t ordinal = 0; ordinal < sweep_steps.size(); ++ordinal) {
    MarginSpan span;
    span.step = sweep_steps[ordinal];
    span.setting = sweep ? margin_setting(cfg.margin_table, span.step) : -1;
    span.start = freeze.pin_of(time);
    // a step that the abort never lets start leaves the pins alone
    const bool started = span.start < abort;
    if (sweep && mem && started) mem->set_margin(span.setting);
    uint64_t misr = 0;
    // index into result.steps of the step's main-pass END, when it was kept
    size_t end_index = SIZE_MAX;

    for (const PassGeom& pass : lane_passes(cfg.shape, cfg.topo)) {
      const int pass_index = pass.spare ? 0 : 1;
      auto visit = [&](const PassGeom& geom, int pc, InstrKind kind, const Instr& instr, int bg,
                       uint32_t lfsr, uint64_t first, uint64_t cost) {
        ModelStep step;
        step.start = freeze.pin_cycle(first);
        step.pass = pass_index;
        step.bg = bg;
        step.instr = pc;
        step.kind = kind;
        step.step = span.step;
        last_start = step.start;
        if (kind != InstrKind::Element) {
          step.cost = freeze.pin_cycle(first + cost) - step.start;
          if (step.start < abort) {
            if (kind == InstrKind::End && pass_index == 1) end_index = result.steps.size();
            result.steps.push_back(step);
          }
          return;
        }

        const int kind_code = cfg.bg_kind[bg];
        // section 8.3: only the register file lane issues concurrent reads
        const bool concurrent = instr.conc && cfg.shape == Shape::C;

        // compares a read (plain or concurrent) and records its fail
        auto compare = [&](const ModelOp& op, const Bits& seen) {
          Bits diff = (seen ^ op.data) & full_mask;
          if (code_words && diff.any()) diff = standard_ecc_read(cfg, op, diff, result);
          if (diff.popcount() == 0) return;
          ModelFail fail;
          fail.offset = op.offset;
          fail.failing_bits = diff;
          // a main read with data-bit and spare-bit mismatches is a main fail only
          fail.spare_fail = geom.spare || (diff & data_mask).popcount() == 0;
          fail.pass = op.pass;
          fail.bg = op.bg;
          fail.instr = op.instr;
          fail.op = op.op;
          fail.addr = op.addr;
          fail.step = op.step;
          result.fails.push_back(fail);
        };

        uint64_t unfrozen = first;
        for (uint32_t k = 0; k < geom.words; ++k) {
          const uint32_t index = instr.down ? geom.words - 1 - k : k;
          const uint32_t addr = order_address(geom, instr.order, index);
          const Bits background =
              pin_word(cfg.shape, cfg.topo, geom, addr, kind_code, lfsr, false);

          // the next word of the element's order, k + 1, with its own background
          const bool has_next = concurrent && k + 1 < geom.words;
          uint32_t next_addr = 0;
          Bits next_expected;
          if (has_next) {
            const uint32_t next_index = instr.down ? geom.words - 2 - k : k + 1;
            next_addr = order_address(geom, instr.order, next_index);
            next_expected =
                pin_word(cfg.shape, cfg.topo, geom, next_addr, kind_code, lfsr, instr.cpol);
          }

          for (int j = 0; j < instr.nops; ++j, ++unfrozen) {
            ModelOp op;
            op.offset = freeze.pin_cycle(unfrozen);
            op.we = instr.write[j];
            op.spare = geom.spare;
            op.addr = addr;
            op.data = instr.invert[j] ? (background ^ full_mask) : background;
            if (code_words) op.data = ecc_encoded(op.data, code_words);
            op.pass = pass_index;
            op.bg = bg;
            op.instr = pc;
            op.op = j;
            op.step = span.step;
            if (op.offset >= abort) continue;

            // the concurrent read shares the write's slot and is listed first
            const bool paired = op.we && has_next;
            ModelOp read_op;
            if (paired) {
              read_op = op;
              read_op.we = false;
              read_op.addr = next_addr;
              read_op.data = next_expected;
              read_op.concurrent = true;
              result.ops.push_back(read_op);
            }
            result.ops.push_back(op);

            if (!mem || !op_visible(cfg.shape, op)) continue;
            const uint64_t cycle = cfg.base_cycle + op.offset;
            if (op.we) {
              // read port first, so the read sees the word before the write
              if (paired)
                compare(read_op,
                        mem->read_concurrent(cycle, next_addr, addr, op.data, full_mask));
              mem->write(cycle, addr, geom.spare, op.data, full_mask);
            } else if (compares) {
              compare(op, mem->read(cycle, addr, geom.spare));
            } else {
              misr = rom_misr_step(misr, mem->read(cycle, addr, geom.spare).w[0]);
            }
          }
        }
        step.cost = freeze.pin_cycle(unfrozen) - step.start;
        if (step.start < abort) result.steps.push_back(step);
      };
      time += walker.walk(pass, time, visit);
    }

    // The END of every step but the last carries the change and takes the
    // G - 1 cycles that follow it.
    span.end = last_start;
    span.ended = span.end < abort;
    span.signature = misr;
    const bool switches = ordinal + 1 < sweep_steps.size();
    if (switches) {
      const uint64_t gap = static_cast<uint64_t>(cfg.margin_gap) - 1;
      if (end_index != SIZE_MAX) {
        ModelStep& end_step = result.steps[end_index];
        end_step.cost = freeze.pin_cycle(time + gap) - end_step.start;
      }
      time += gap;
    }
    if (started) result.spans.push_back(span);

    // compared in cycle x + 3, so the fail pulses in x + 4
    if (sweep && cfg.sig_check && !compares && mem && span.ended && misr != cfg.exp_sig) {
      ModelFail fail;
      fail.offset = span.end + 1;
      fail.failing_bits = Bits(misr ^ cfg.exp_sig);
      fail.spare_fail = false;
      fail.pass = 1;
      fail.bg = 0;
      fail.instr = kUcodeDepth - 1;
      fail.op = kMaxOps - 1;
      fail.addr = (1u << shape_addr_width(cfg.shape)) - 1;
      fail.step = span.step;
      result.fails.push_back(fail);
    }
  }

  result.cost = time;
  result.end_offset = last_start;
  if (abort <= last_start) {
    result.aborted = true;
    result.stop_offset = abort > 0 ? abort - 1 : 0;
    result.end_offset = result.stop_offset;
    result.cost = freeze.unfrozen_of(abort);
  }
  return result;
}

// ----------------------------------------------------------------------------
// Costs
// ----------------------------------------------------------------------------
uint64_t lane_cost(const LaneCfg& given) {
  const LaneCfg cfg = effective_cfg(given);
  check_cfg(cfg);
  const std::vector<uint32_t> words = padded_program(cfg.program);
  if (runs_transparent(cfg)) {
    auto skip = [](bool, int, const Instr&, int, uint32_t, uint64_t, uint64_t) {};
    return walk_transparent(cfg, words, lane_passes(cfg.shape, cfg.topo).back(), UINT64_MAX, skip)
        .time;
  }
  PassWalker walker{cfg, words};
  uint64_t total = 0;
  auto ignore = [](const PassGeom&, int, InstrKind, const Instr&, int, uint32_t, uint64_t,
                   uint64_t) {};
  const std::vector<int> sweep_steps = margin_steps(cfg.margin);
  for (size_t ordinal = 0; ordinal < sweep_steps.size(); ++ordinal) {
    if (ordinal > 0) total += static_cast<uint64_t>(cfg.margin_gap) - 1;
    for (const PassGeom& pass : lane_passes(cfg.shape, cfg.topo))
      total += walker.walk(pass, total, ignore);
  }
  return total;
}

// ----------------------------------------------------------------------------
// Timing-margin sweep
// ----------------------------------------------------------------------------
std::vector<int> margin_steps(int mask) {
  std::vector<int> steps;
  for (int k = 0; k < kMarginSteps; ++k)
    if ((mask >> k) & 1) steps.push_back(k);
  if (steps.empty()) steps.push_back(0);
  return steps;
}

int margin_setting(uint32_t table, int step) { return static_cast<int>((table >> (4 * step)) & 0xF); }

uint64_t margin_sweep_cost(uint64_t run_cost, int mask, int gap) {
  const uint64_t count = margin_steps(mask).size();
  return count * run_cost + (count - 1) * (static_cast<uint64_t>(gap) - 1);
}

uint64_t march_cp_closed_form(uint64_t words, int backgrounds) {
  return static_cast<uint64_t>(backgrounds) * (14 * words + 1) + 1;
}

uint64_t two_port_closed_form(uint64_t words) { return 18 * words + 1; }

uint64_t transparent_march_cp_closed_form(uint64_t words, int backgrounds) {
  return static_cast<uint64_t>(backgrounds) * (26 * words + 2) + 2;
}

uint64_t transparent_misr_step(uint64_t misr, const Bits& data, int data_width) {
  const Bits word = data.masked(data_width);
  for (int k = 0; k * 64 < data_width; ++k)
    misr = (misr << 1) ^ ((misr >> 63) ? 0x1Bull : 0ull) ^ word.w[k];
  return misr;
}

int transparent_bubbles(const Instr& instr) {
  if (instr.kind != InstrKind::Element) return 0;
  int bubbles = 0;
  for (int j = 1; j < instr.nops; ++j) bubbles += instr.write[j] && !instr.write[j - 1] ? 1 : 0;
  return bubbles;
}

uint64_t march_cp_lane_closed_form(Shape shape, const Topo& topo, int backgrounds) {
  uint64_t total = 0;
  for (const PassGeom& pass : lane_passes(shape, topo))
    total += march_cp_closed_form(pass.words, backgrounds);
  return total;
}

bool fetch_exact(const LaneCfg& cfg) {
  if (cfg.program == march_cp_program() || cfg.program == rom_read_program() ||
      cfg.program == two_port_program())
    return true;
  if (cfg.transparent && cfg.program == transparent_march_cp_program()) return true;
  const LaneResult result = run_lane(cfg, nullptr);
  for (size_t k = 1; k < result.steps.size(); ++k)
    if (result.steps[k - 1].cost + result.steps[k].cost < kFetchWindow) return false;
  return true;
}

bool ra_final_work(Shape shape, const LaneResult& result) {
  // a transparent member's RA slice takes no input
  if (result.transparent) return false;
  if (shape != Shape::A && shape != Shape::B) return false;
  const int data_w = shape_geom(shape).data_w;
  for (const ModelFail& fail : result.fails)
    if (fail.pass == 1 && fail.failing_bits.masked(data_w).any()) return true;
  return false;
}
