// ============================================================================
// tb_controller.cpp : cycle-exact unit testbench of smb_controller
// ============================================================================
#include <sys/wait.h>
#include <unistd.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vsmb_controller.h"
#include "coverage_dump.h"
#include "verilated.h"

namespace {

// ----------------------------------------------------------------------------
// Timing of this controller
// ----------------------------------------------------------------------------
// The specification leaves the start and release latencies to the design and
// bounds the release at 8 cycles. The values below are the implemented ones.
constexpr int64_t kStartToPin   = 7;  // start in cycle t, first op at the pins in t+7
constexpr int64_t kSeqToPin     = 3;  // sequencer cycle to pins
constexpr int64_t kReleaseToPin = 5;  // release in cycle r, next op at the pins in r+5
constexpr int64_t kReleaseMax   = 8;  // SMB_RELEASE_MAX
constexpr int64_t kDoneDelay    = 8;  // SMB_DONE_DELAY, end cycle to GROUP_DONE
constexpr int64_t kFetchStall   = 8;  // SMB_FETCH_STALL_MAX
constexpr int64_t kFetchWindow  = 8;  // SMB_FETCH_WINDOW
constexpr int64_t kTagDelay     = 3;  // SMB_FAIL_DELAY
constexpr uint32_t kLfsrTaps    = 0x00400007u;

enum Kind { kElem = 0, kLoop = 1, kPause = 2, kWait = 3, kEnd = 4 };
enum Bg { kSolid = 0, kChecker = 1, kRowStripe = 2, kColStripe = 3, kLfsr = 4 };
enum Prog { kMarchCp = 0, kRomRead = 1, kUser = 2, kTwoPort = 3 };

// ----------------------------------------------------------------------------
// Shapes and topology
// ----------------------------------------------------------------------------
struct Geom {
  const char* name;
  int addr_w;
  int row_bits;
  int col_bits;
  int spare_rows;
  int macro_w;
};

const Geom kGeom[4] = {
    {"A", 13, 10, 3, 2, 74},
    {"B", 11, 9, 2, 1, 146},
    {"C", 9, 7, 2, 0, 128},
    {"D", 12, 9, 3, 0, 64},
};

struct Topo {
  int row_bits;
  bool twist, mirror, scr_row, scr_col;
};

Topo default_topo(int shape) {
  switch (shape) {
    case 0: return {10, false, true, true, false};
    case 1: return {9, true, true, false, true};
    case 2: return {7, false, true, false, false};
    default: return {9, false, false, false, false};
  }
}

uint32_t topo_bits(int shape, const Topo& t) {
  return uint32_t(t.row_bits) | uint32_t(kGeom[shape].col_bits) << 4 | uint32_t(t.twist) << 8 |
         uint32_t(t.mirror) << 9 | uint32_t(t.scr_row) << 10 | uint32_t(t.scr_col) << 11;
}

// ----------------------------------------------------------------------------
// Microcode words
// ----------------------------------------------------------------------------
// ops are given as strings of r0, r1, w0, w1
uint32_t elem(int order, bool down, const std::vector<std::string>& ops, bool mark = false, bool conc = false,
              bool cpol = false) {
  uint32_t w = uint32_t(kElem) << 29 | uint32_t(mark) << 28 | uint32_t(order & 3) << 26 |
               uint32_t(down) << 25 | uint32_t(ops.size() - 1) << 22 | uint32_t(conc) << 21 |
               uint32_t(cpol) << 20;
  for (size_t k = 0; k < ops.size(); ++k) {
    uint32_t code = (ops[k][0] == 'w' ? 1u : 0u) | (ops[k][1] == '1' ? 2u : 0u);
    w |= code << (2 * k);
  }
  return w;
}
uint32_t loop_word(bool mark = false) { return uint32_t(kLoop) << 29 | uint32_t(mark) << 28; }
uint32_t pause_word(uint32_t cycles, bool mark = false) {
  return uint32_t(kPause) << 29 | uint32_t(mark) << 28 | (cycles & 0xFFFFFFu);
}
uint32_t wait_word() { return uint32_t(kWait) << 29; }
uint32_t end_word(int kind = kEnd) { return uint32_t(kind) << 29; }

// The two built-in programs as written in the specification tables.
std::vector<uint32_t> march_cp_program() {
  return {elem(0, false, {"w0"}, true),
          elem(0, false, {"r0", "w1", "r1"}),
          elem(0, false, {"r1", "w0", "r0"}),
          elem(0, true, {"r0", "w1", "r1"}),
          elem(0, true, {"r1", "w0", "r0"}),
          elem(0, true, {"r0"}),
          loop_word(),
          end_word()};
}
std::vector<uint32_t> rom_read_program() { return {elem(0, false, {"r0"}), end_word()}; }

// With TRANSPARENT, PROG 0 runs March C+ without its initializing write.
std::vector<uint32_t> transparent_march_cp_program() {
  return {elem(0, false, {"r0", "w1", "r1"}, true),
          elem(0, false, {"r1", "w0", "r0"}),
          elem(0, true, {"r0", "w1", "r1"}),
          elem(0, true, {"r1", "w0", "r0"}),
          elem(0, true, {"r0"}),
          loop_word(),
          end_word()};
}

// element with CONC set, whose paired reads expect the background or, with
// cpol, its inverse
uint32_t conc_elem(int order, bool down, const std::vector<std::string>& ops, bool cpol) {
  return elem(order, down, ops, false, true, cpol);
}

std::vector<uint32_t> two_port_program() {
  return {elem(0, false, {"w0"}),
          conc_elem(0, false, {"r0", "w1"}, false),
          conc_elem(0, false, {"r1", "w0"}, true),
          conc_elem(0, true, {"r0", "w1"}, false),
          conc_elem(0, true, {"r1", "w0"}, true),
          conc_elem(1, false, {"r0", "w1"}, false),
          conc_elem(1, false, {"r1", "w0"}, true),
          conc_elem(1, true, {"r0", "w1"}, false),
          conc_elem(1, true, {"r1", "w0"}, true),
          elem(0, true, {"r0"}),
          end_word()};
}

// ----------------------------------------------------------------------------
// Reference model
// ----------------------------------------------------------------------------
struct Op {
  int64_t cycle = 0;  // at the macro pins
  bool we = false, spare = false;
  uint32_t addr = 0;
  bool lfsr_sel = false, x_even = false, x_odd = false;
  uint32_t lfsr = 0;
  // concurrent read, lane C only
  bool rd_en = false;
  uint32_t rd_addr = 0;
  bool rd_x_even = false, rd_x_odd = false;
  // transparent lane flag on the lane bus
  bool tp = false;
  // ECC qualifiers and check bits, lanes A and B only
  bool ecc = false, ecc_corr = false;
  uint32_t chk = 0;
  // model only
  int kind = 0;
  bool inv = false, rd_inv = false;
  int pass = 0, bg = 0, instr = 0, op = 0;
  // margin sweep step, on the lane bus and in the tag
  int step = 0;
};

// A margin marker of the lane bus, at the pins one cycle later.
struct Marker {
  int64_t cycle = 0;
  bool set = false, exit = false, end = false;
  int value = 0, step = 0;
};

struct LaneCfg {
  int shape = 0;
  Topo topo{};
  int bg_count = 1;
  int bg_kind[8] = {0, 0, 0, 0, 0, 0, 0, 0};
  uint32_t seed = 1;
  std::vector<uint32_t> program;  // up to 64 words, the rest is END
  bool solid_only = false;        // built-in two-port program
  bool transparent = false;       // prediction and test pass over the main array
  // A deferred abort seen by the sequencer in the pin-equivalent cycle
  // abort_p: the lane ends PAUSE and WAIT and stops at its next LOOP or END.
  int64_t abort_p = INT64_MAX;
  // margin sweep: step mask, MARGIN of the shape and the gap G
  unsigned margin_mask = 0;
  uint32_t margin = 0;
  int gap = 4;
};

uint32_t lfsr_next(uint32_t l) { return (l << 1) ^ ((l >> 31) ? kLfsrTaps : 0u); }

// Physical row and column parity of data bit b of a word.
void cell_parity(const LaneCfg& cfg, bool spare, uint32_t addr, int b, int& pr, int& pc) {
  const int cb = kGeom[cfg.shape].col_bits;
  const uint32_t c = addr & ((1u << cb) - 1);
  const uint32_t r = addr >> cb;
  if (spare) {
    pr = int(r & 1);
  } else {
    int r1 = cfg.topo.row_bits >= 2 ? int((r >> 1) & 1) : 0;
    pr = int(r & 1) ^ (cfg.topo.twist ? r1 : 0);
  }
  const uint32_t col = (cfg.topo.mirror && (b & 1)) ? ((1u << cb) - 1 - c) : c;
  const uint32_t pcol = uint32_t(b) * (1u << cb) + col;
  pc = int(pcol & 1);
}

// Pin value of data bit b, from the physical cell definitions.
bool pin_bit(const LaneCfg& cfg, bool spare, uint32_t addr, int b, int kind, uint32_t lfsr, bool inv) {
  int pr = 0, pc = 0;
  cell_parity(cfg, spare, addr, b, pr, pc);
  int phys = 0;
  switch (kind) {
    case kChecker: phys = pr ^ pc; break;
    case kRowStripe: phys = pr; break;
    case kColStripe: phys = pc; break;
    case kLfsr: phys = int((lfsr >> (b % 32)) & 1); break;
    default: phys = 0; break;
  }
  const int scr = (cfg.topo.scr_row ? pr : 0) ^ (cfg.topo.scr_col ? pc : 0);
  return (phys ^ scr ^ int(inv)) != 0;
}

// Bit b of the transparent pattern of an operation, zero for a true one.
bool pattern_bit(const LaneCfg& cfg, uint32_t addr, int b, int kind, uint32_t lfsr, bool inv) {
  if (!inv) return false;
  int pr = 0, pc = 0;
  cell_parity(cfg, false, addr, b, pr, pc);
  switch (kind) {
    case kChecker: return (pr ^ pc) != 0;
    case kRowStripe: return pr != 0;
    case kColStripe: return pc != 0;
    case kLfsr: return ((lfsr >> (b % 32)) & 1) != 0;
    default: return true;
  }
}

// ----------------------------------------------------------------------------
// Code words
// ----------------------------------------------------------------------------
// Data columns 0 to 63 of the parity-check matrix, as section 23.1 lists them.
constexpr uint8_t kEccColumn[64] = {
    0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19, 0x1a, 0x1c, 0x23, 0x25, 0x26, 0x29, 0x2a, 0x2c,
    0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49, 0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62,
    0x64, 0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8a, 0x8c, 0x91, 0x92, 0x94, 0x98, 0xa1, 0xa2, 0xa4,
    0xa8, 0xb0, 0xc1, 0xc2, 0xc4, 0xc8, 0xd0, 0xe0, 0x1f, 0x3e, 0x7c, 0xf8, 0xf1, 0xe3, 0xc7, 0x8f};

// Bytes of G_w(L) for L bits 0 to 31, as section 23.3 lists them.
constexpr uint8_t kEccLfsrBytes[2][32] = {
    {0x63, 0x63, 0x7d, 0x8d, 0x96, 0x93, 0x9f, 0x93, 0x96, 0x8d, 0xb1, 0xb1, 0xbe, 0x88, 0x88, 0x88,
     0x99, 0x82, 0xf5, 0xfa, 0x87, 0x8d, 0x96, 0xa9, 0x55, 0x72, 0x2d, 0xaa, 0xa5, 0xbb, 0xa6, 0xed},
    {0x55, 0x72, 0x2d, 0xaa, 0xa5, 0xbb, 0xa6, 0xed, 0x63, 0x63, 0x7d, 0x8d, 0x96, 0x93, 0x9f, 0x93,
     0x96, 0x8d, 0xb1, 0xb1, 0xbe, 0x88, 0x88, 0x88, 0x99, 0x82, 0xf5, 0xfa, 0x87, 0x8d, 0x96, 0xa9}};

// code words per macro word: data width 72 holds one and 144 two
int ecc_words(int shape) {
  const int data_w = kGeom[shape].macro_w - (shape < 2 ? 2 : 0);
  return data_w == 72 ? 1 : data_w == 144 ? 2 : 0;
}

// Check bits of every code word of a word whose data bit b is bit(b).
uint32_t ecc_encode(int shape, const std::function<bool(int)>& bit) {
  uint32_t chk = 0;
  for (int w = 0; w < ecc_words(shape); ++w) {
    uint32_t c = 0;
    for (int j = 0; j < 64; ++j)
      if (bit(72 * w + j)) c ^= kEccColumn[j];
    chk |= c << (8 * w);
  }
  return chk;
}

uint32_t ecc_lfsr_check(int shape, uint32_t lfsr) {
  uint32_t chk = 0;
  for (int w = 0; w < ecc_words(shape); ++w) {
    uint32_t c = 0;
    for (int k = 0; k < 32; ++k)
      if ((lfsr >> k) & 1) c ^= kEccLfsrBytes[w][k];
    chk |= c << (8 * w);
  }
  return chk;
}

// One lane, interpreted instruction by instruction. Cycles are offsets from
// s, the cycle of the first operation at the pins.
class LaneModel {
 public:
  explicit LaneModel(const LaneCfg& cfg) : cfg_(cfg) {
    tp_ = cfg.transparent && cfg.shape != 3;
    passes_ = tp_ || kGeom[cfg.shape].spare_rows > 0 ? 2 : 1;
    for (int k = 0; k < 4; ++k)
      if ((cfg.margin_mask >> k) & 1) steps_.push_back(k);
    if (steps_.empty()) steps_.push_back(0);
    begin_pass(0);
    // Section 25.4: the entry changes the pins G cycles before the first
    // instruction, in the slot of the first idle cycle.
    if (sweep()) {
      markers.push_back(marker(0, true, false, false, steps_[0], steps_[0]));
      t_ = cfg.gap;
    }
  }

  enum Stop { kAtWait, kFinished };

  Stop run() {
    for (;;) {
      uint32_t w = pc_ <= 63 && pc_ < int(cfg_.program.size()) ? cfg_.program[pc_] : end_word();
      if (pc_ > 63) w = end_word();
      const int kind = std::min(int(w >> 29), int(kEnd));
      if (predicting() && !rules_hold(w, kind)) {
        rule_error = true;
        error_t = t_;
        finished = true;
        return kFinished;
      }
      const bool deferred = !predicting() && t_ >= cfg_.abort_p;
      if (deferred && (kind == kLoop || kind == kEnd)) {
        stopped = true;
        stop_t = t_;
        finished = true;
        return kFinished;
      }
      if (pc_ <= 63 && ((w >> 28) & 1)) mark_ = pc_;
      executed_++;
      const int64_t t_before = t_;
      costs.push_back(kind == kWait ? -1 : 0);
      if (kind == kElem) {
        run_element(w);
        pc_++;
      } else if (kind == kLoop) {
        t_++;
        if (bg_ < cfg_.bg_count - 1) {
          bg_++;
          lfsr_ = lfsr_next(lfsr_);
          pc_ = mark_;
        } else {
          pc_++;
        }
      } else if (kind == kPause) {
        uint32_t n = w & 0xFFFFFFu;
        int64_t len = n == 0 ? 1 : n;
        if (predicting() || deferred) len = 1;
        // a deferred abort ends a running pause in its own cycle
        if (!predicting() && t_ < cfg_.abort_p && t_ + len - 1 > cfg_.abort_p) len = cfg_.abort_p - t_ + 1;
        t_ += len;
        pc_++;
      } else if (kind == kWait) {
        if (predicting()) {
          t_++;
          pc_++;
        } else if (cfg_.abort_p != INT64_MAX) {
          // no release comes, so the deferred abort ends the wait
          t_ = std::max(t_, cfg_.abort_p) + 1;
          pc_++;
        } else {
          wait_arrival = t_;
          return kAtWait;
        }
      } else {
        t_++;
        costs.back() = 1;
        if (pass_ + 1 < passes_) {
          if (tp_) sig_load_t = t_ - 1;
          begin_pass(pass_ + 1);
        } else if (sweep() && step_ + 1 < steps_.size()) {
          // the main END of a step changes the pins and G-1 idle cycles follow
          markers.push_back(marker(t_ - 1, true, false, true, steps_[step_ + 1], steps_[step_]));
          step_ends.push_back(t_ - 1);
          step_++;
          t_ += cfg_.gap - 1;
          begin_pass(0);
        } else {
          end_t = t_ - 1;
          if (tp_) sig_check_t = end_t;
          if (sweep()) {
            markers.push_back(marker(end_t, false, true, true, 0, steps_[step_]));
            step_ends.push_back(end_t);
          }
          finished = true;
          return kFinished;
        }
      }
      costs.back() = t_ - t_before;
    }
  }

  void resume(int64_t t_next) {
    t_ = t_next;
    pc_++;
  }

  std::vector<Op> ops;
  std::vector<int64_t> costs;  // per executed instruction, -1 for a wait
  int64_t end_t = 0;
  int64_t wait_arrival = 0;
  bool finished = false;
  int executed_ = 0;
  // transparent lanes
  bool rule_error = false;
  int64_t error_t = 0;        // start of the instruction that breaks a rule
  bool stopped = false;       // stopped at a restore point by a deferred abort
  int64_t stop_t = 0;         // start of that LOOP or END
  int64_t sig_load_t = -1;    // prediction END
  int64_t sig_check_t = -1;   // test END
  int64_t test_start = -1;    // first cycle of the test pass
  // margin sweep
  std::vector<Marker> markers;
  std::vector<int64_t> step_ends;  // main END of every step

 private:
  void begin_pass(int p) {
    pass_ = p;
    pc_ = 0;
    bg_ = 0;
    mark_ = 0;
    lfsr_ = cfg_.seed == 0 ? 1u : cfg_.seed;
    state_ = false;
    if (tp_ && p == 1) test_start = t_;
  }

  bool spare_pass() const { return !tp_ && passes_ == 2 && pass_ == 0; }
  bool sweep() const { return cfg_.margin_mask != 0 && !tp_; }

  Marker marker(int64_t t, bool set, bool exit, bool end, int value_step, int step) const {
    Marker m;
    m.cycle = t;
    m.set = set;
    m.exit = exit;
    m.end = end;
    m.value = set ? int((cfg_.margin >> (4 * value_step)) & 0xF) : 0;
    m.step = step;
    return m;
  }
  bool predicting() const { return tp_ && pass_ == 0; }

  // R1 to R3, with the word state kept from instruction to instruction
  bool rules_hold(uint32_t w, int kind) {
    if (kind == kElem) {
      const int nops = int((w >> 22) & 7) + 1;
      if (w & 1) return false;
      for (int o = 0; o < nops; ++o) {
        const bool we = (w >> (2 * o)) & 1;
        const bool inv = (w >> (2 * o + 1)) & 1;
        if (we) {
          state_ = inv;
        } else if (inv != state_) {
          return false;
        }
      }
      return true;
    }
    if (kind == kLoop || kind == kEnd) return !state_;
    return true;
  }

  void run_element(uint32_t w) {
    const int cb = kGeom[cfg_.shape].col_bits;
    const int rb = spare_pass() ? (kGeom[cfg_.shape].spare_rows == 2 ? 1 : 0) : cfg_.topo.row_bits;
    const uint32_t n = 1u << (rb + cb);
    const int order = int((w >> 26) & 3);
    const bool down = (w >> 25) & 1;
    const int nops = int((w >> 22) & 7) + 1;
    // only the register file lane pairs its writes with reads, and never in
    // a transparent lane
    const bool conc = ((w >> 21) & 1) && cfg_.shape == 2 && !tp_;
    const bool cpol = (w >> 20) & 1;
    auto address = [&](uint32_t step) {
      const uint32_t k = down ? n - 1 - step : step;
      if (order == 1) return ((k % (1u << rb)) << cb) | (k >> rb);
      if (order == 2) {
        const uint32_t j = k >> 1;
        return (k & 1) ? n - 1 - j : j;
      }
      return k;
    };
    for (uint32_t step = 0; step < n; ++step) {
      const uint32_t a = address(step);
      bool prev_we = true;
      for (int o = 0; o < nops; ++o) {
        const uint32_t code = (w >> (2 * o)) & 3;
        const bool we = code & 1;
        if (predicting() && we) continue;
        if (tp_ && !predicting() && we && o > 0 && !prev_we) t_++;
        prev_we = we;
        Op op;
        op.cycle = t_++;
        op.we = we;
        op.inv = ((code >> 1) & 1) && !predicting();
        op.tp = tp_;
        op.spare = spare_pass();
        op.addr = a;
        if (conc && op.we && step + 1 < n) {
          op.rd_en = true;
          op.rd_addr = address(step + 1);
          op.rd_inv = cpol;
        }
        op.kind = cfg_.solid_only ? int(kSolid) : cfg_.bg_kind[bg_];
        op.lfsr = lfsr_;
        op.lfsr_sel = tp_ ? (op.kind == kLfsr && op.inv) : op.kind == kLfsr;
        op.pass = spare_pass() ? 0 : 1;
        op.bg = bg_;
        op.instr = pc_;
        op.op = o;
        op.step = steps_[step_];
        ops.push_back(op);
      }
    }
  }

  LaneCfg cfg_;
  bool tp_ = false;
  int passes_ = 1;
  std::vector<int> steps_;
  size_t step_ = 0;
  int pass_ = 0;
  int pc_ = 0;
  int bg_ = 0;
  int mark_ = 0;
  bool state_ = false;
  uint32_t lfsr_ = 1;
  int64_t t_ = 0;
};

// All active lanes with waits resolved. release_delay[k] is the number of
// cycles between the k-th pause and its release.
struct GroupResult {
  std::vector<Op> ops[4];
  std::vector<int64_t> costs[4];
  int64_t end_t[4] = {0, 0, 0, 0};
  int64_t end_max = 0;
  int executed = 0;
  std::vector<int64_t> paused_rise;  // offsets from s
  std::vector<int64_t> release;      // offsets from s
  // transparent lanes, pin offsets from s, -1 when absent
  int64_t sig_load[4] = {-1, -1, -1, -1};
  int64_t sig_check[4] = {-1, -1, -1, -1};
  int64_t test_start[4] = {-1, -1, -1, -1};
  bool stopped[4] = {false, false, false, false};
  int64_t stop_t[4] = {0, 0, 0, 0};
  bool error = false;
  int64_t error_t = 0;  // earliest rule break
  // margin sweep, pin offsets from s
  std::vector<Marker> markers[4];
  std::vector<int64_t> step_ends[4];
};

GroupResult model_group(const LaneCfg lanes[4], unsigned lane_en, const std::vector<int64_t>& release_delay) {
  GroupResult g;
  std::vector<std::unique_ptr<LaneModel>> m(4);
  for (int x = 0; x < 4; ++x) {
    if (lane_en & (1u << x)) m[x].reset(new LaneModel(lanes[x]));
  }
  size_t round = 0;
  for (;;) {
    bool any_wait = false;
    int64_t blocked = 0;
    for (int x = 0; x < 4; ++x) {
      if (!m[x]) continue;
      if (!m[x]->finished) {
        LaneModel::Stop st = m[x]->run();
        if (st == LaneModel::kAtWait) any_wait = true;
      }
      // A waiting lane blocks the pause until its wait reaches the pins. A
      // finished lane blocks it until the cycle after its main END in the
      // sequencer and until its last operation has left the pins.
      int64_t b = m[x]->wait_arrival;
      if (m[x]->finished) {
        const int64_t last_op = m[x]->ops.empty() ? 0 : m[x]->ops.back().cycle + 1;
        b = std::max(m[x]->end_t - kSeqToPin + 1, last_op);
      }
      blocked = std::max(blocked, b);
    }
    if (!any_wait) break;
    const int64_t delay = round < release_delay.size() ? release_delay[round] : 0;
    const int64_t r = blocked + delay;
    g.paused_rise.push_back(blocked);
    g.release.push_back(r);
    for (int x = 0; x < 4; ++x) {
      if (m[x] && !m[x]->finished) m[x]->resume(r + kReleaseToPin);
    }
    round++;
  }
  for (int x = 0; x < 4; ++x) {
    if (!m[x]) continue;
    g.ops[x] = m[x]->ops;
    g.costs[x] = m[x]->costs;
    g.end_t[x] = m[x]->end_t;
    g.end_max = std::max(g.end_max, m[x]->end_t);
    g.executed += m[x]->executed_;
    g.sig_load[x] = m[x]->sig_load_t;
    g.sig_check[x] = m[x]->sig_check_t;
    g.test_start[x] = m[x]->test_start;
    g.stopped[x] = m[x]->stopped;
    g.stop_t[x] = m[x]->stop_t;
    g.markers[x] = m[x]->markers;
    g.step_ends[x] = m[x]->step_ends;
    if (m[x]->rule_error && (!g.error || m[x]->error_t < g.error_t)) {
      g.error = true;
      g.error_t = m[x]->error_t;
    }
  }
  // The lane that breaks a rule stops when the instruction would start, and
  // the controller flushes every lane two sequencer cycles later, so every
  // operation at the pins before that start remains.
  if (g.error) {
    const int64_t last = g.error_t - 1;
    for (int x = 0; x < 4; ++x) {
      std::vector<Op> kept;
      for (const Op& op : g.ops[x])
        if (op.cycle <= last) kept.push_back(op);
      g.ops[x] = kept;
      if (g.sig_load[x] > last) g.sig_load[x] = -1;
      if (g.sig_check[x] > last) g.sig_check[x] = -1;
    }
  }
  return g;
}

// Section 10.3 closed form of the built-in March C+ cost of one lane.
int64_t march_cp_cost(int shape, int row_bits, int bgs) {
  const int cb = kGeom[shape].col_bits;
  int64_t c = 0;
  if (kGeom[shape].spare_rows > 0) {
    const int64_t n = int64_t(1) << ((kGeom[shape].spare_rows == 2 ? 1 : 0) + cb);
    c += bgs * (14 * n + 1) + 1;
  }
  const int64_t n = int64_t(1) << (row_bits + cb);
  c += bgs * (14 * n + 1) + 1;
  return c;
}

// Section 10.3 cost of the built-in two-port program on one lane, 18N + 1 per
// pass whatever BG_COUNT holds.
int64_t two_port_cost(int shape, int row_bits) {
  const int cb = kGeom[shape].col_bits;
  int64_t c = 0;
  if (kGeom[shape].spare_rows > 0) {
    c += 18 * (int64_t(1) << ((kGeom[shape].spare_rows == 2 ? 1 : 0) + cb)) + 1;
  }
  c += 18 * (int64_t(1) << (row_bits + cb)) + 1;
  return c;
}

// ----------------------------------------------------------------------------
// DUT wrapper
// ----------------------------------------------------------------------------
struct Tag {
  int64_t cycle;
  int pass, bg, instr, op;
  uint32_t addr;
  int step;
};

class Bench {
 public:
  Bench() : ctx_(new VerilatedContext) {
    // random initial state in every flop that reset does not clear
    ctx_->randReset(2);
    ctx_->randSeed(int(std::random_device{}() & 0x7FFFFFFF));
    dut.reset(new Vsmb_controller(ctx_.get()));
    dut->clk = 0;
    dut->rst_n = 0;
    dut->start = 0;
    dut->start_tp = 0;
    dut->start_ecc = 0;
    dut->start_ecc_corr = 0;
    abort_pin() = 0;
    dut->hold_pin = 0;
    dut->sw_hold = 0;
    dut->log_hold = 0;
    dut->final_busy = 0;
    dut->mgn_busy = 0;
    dut->start_margin = 0;
    dut->cfg_margin = 0;
    dut->cfg_margin_gap = 4;
    dut->cmd_release = 0;
    dut->ucode_wr_en = 0;
    dut->ucode_rd_en = 0;
    dut->cfg_bg_count = 1;
    dut->cfg_bg_list = 0;
    dut->cfg_lfsr_seed = 1;
    uint64_t topo = 0;
    for (int s = 0; s < 4; ++s) topo |= uint64_t(topo_bits(s, default_topo(s))) << (12 * s);
    dut->cfg_topo = topo;
    for (int k = 0; k < 4; ++k) step();
    dut->rst_n = 1;
    step();
    clear_records();
  }

  void clear_records() {
    for (auto& r : rec) r.clear();
    for (auto& t : tags) t.clear();
    for (auto& m : sig_load) m.clear();
    for (auto& m : sig_check) m.clear();
    done_cycles.clear();
    error_cycles.clear();
    stray_rd.clear();
    stray_marker.clear();
    stray_ecc.clear();
    for (auto& m : mgn) m.clear();
    stray_mgn.clear();
  }

  ~Bench() {
    dut->final();
    smb_write_coverage(ctx_.get());
  }

  // Verilator renames the abort port because abort is a C library symbol.
  CData& abort_pin() { return dut->__SYM__abort; }

  // One cycle: inputs as set now, outputs sampled, then the rising edge.
  void step() {
    const int64_t c = cyc;
    if (hold_cycles.count(c)) dut->hold_pin = 1;
    if (sw_hold_cycles.count(c)) dut->sw_hold = 1;
    if (release_cycles.count(c)) dut->cmd_release = 1;
    if (c == abort_cycle) abort_pin() = 1;
    dut->mgn_busy = c >= busy_from && c <= busy_until;
    dut->eval();
    sample(c);
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    cyc++;
    dut->hold_pin = 0;
    dut->sw_hold = 0;
    dut->cmd_release = 0;
    abort_pin() = 0;
    dut->start = 0;
  }

  void write_ucode(const std::vector<uint32_t>& prog) {
    for (int a = 0; a < 64; ++a) {
      dut->ucode_wr_en = 1;
      dut->ucode_wr_addr = a;
      dut->ucode_wr_data = a < int(prog.size()) ? prog[a] : end_word();
      step();
    }
    dut->ucode_wr_en = 0;
  }

  void set_cfg(const LaneCfg lanes[4]) {
    dut->cfg_bg_count = lanes[0].bg_count;
    uint32_t list = 0;
    for (int k = 0; k < 8; ++k) list |= uint32_t(lanes[0].bg_kind[k] & 7) << (4 * k);
    dut->cfg_bg_list = list;
    dut->cfg_lfsr_seed = lanes[0].seed;
    uint64_t topo = 0;
    for (int s = 0; s < 4; ++s) topo |= uint64_t(topo_bits(s, lanes[s].topo)) << (12 * s);
    dut->cfg_topo = topo;
  }

  // GROUP_CFG.MARGIN, taken with the next start, MARGIN_GAP and MARGIN[s]
  void set_margin(unsigned mask, int gap, const LaneCfg lanes[4]) {
    dut->start_margin = mask;
    dut->cfg_margin_gap = gap;
    uint64_t table = 0;
    for (int s = 0; s < 4; ++s) table |= uint64_t(lanes[s].margin & 0xFFFFu) << (16 * s);
    dut->cfg_margin = table;
  }

  // start pulse in the current cycle, returns its cycle
  int64_t start(int prog, unsigned lanes, int group = 5, bool transparent = false, bool ecc = false,
                bool ecc_corr = false) {
    dut->start = 1;
    dut->start_tp = transparent;
    dut->start_ecc = ecc;
    dut->start_ecc_corr = ecc_corr;
    dut->start_prog = prog;
    dut->start_lane_en = lanes;
    dut->start_group = group;
    const int64_t t = cyc;
    step();
    return t;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vsmb_controller> dut;
  int64_t cyc = 0;
  std::vector<Op> rec[4];
  std::vector<Tag> tags[4];
  std::vector<int64_t> done_cycles;
  std::vector<int64_t> error_cycles;
  std::vector<int64_t> sig_load[3], sig_check[3];  // marker END cycles at the pins
  std::vector<int64_t> stray_rd;      // lane C rd_en without a valid write
  std::vector<int64_t> stray_marker;  // lane_tp without an op, or a marker with one
  std::vector<int64_t> stray_ecc;     // an ECC qualifier without an op
  std::vector<Marker> mgn[4];         // margin markers, at the pins
  std::vector<int64_t> stray_mgn;     // a margin marker on an op slot
  std::map<int64_t, bool> defer_at;
  std::map<int64_t, bool> busy_at, paused_at, frozen_at;
  std::map<int64_t, uint32_t> status_at;
  std::set<int64_t> hold_cycles, sw_hold_cycles, release_cycles;
  int64_t abort_cycle = -1;
  // mgn_busy of the member collars, high from busy_from to busy_until
  int64_t busy_from = -1, busy_until = -2;

 private:
  void sample(int64_t c) {
    record(0, c, dut->m_lane_a_valid, dut->m_lane_a_we, dut->m_lane_a_spare, dut->m_lane_a_addr,
           dut->m_lane_a_lfsr_sel, dut->m_lane_a_x_even, dut->m_lane_a_x_odd, dut->m_lane_a_lfsr);
    record(1, c, dut->m_lane_b_valid, dut->m_lane_b_we, dut->m_lane_b_spare, dut->m_lane_b_addr,
           dut->m_lane_b_lfsr_sel, dut->m_lane_b_x_even, dut->m_lane_b_x_odd, dut->m_lane_b_lfsr);
    record(2, c, dut->m_lane_c_valid, dut->m_lane_c_we, dut->m_lane_c_spare, dut->m_lane_c_addr,
           dut->m_lane_c_lfsr_sel, dut->m_lane_c_x_even, dut->m_lane_c_x_odd, dut->m_lane_c_lfsr);
    if (dut->m_lane_c_valid) {
      Op& op = rec[2].back();
      op.rd_en = dut->m_lane_c_rd_en;
      op.rd_addr = dut->m_lane_c_rd_addr;
      op.rd_x_even = dut->m_lane_c_rd_x_even;
      op.rd_x_odd = dut->m_lane_c_rd_x_odd;
    }
    if (dut->m_lane_c_rd_en && !(dut->m_lane_c_valid && dut->m_lane_c_we)) stray_rd.push_back(c);
    record(3, c, dut->m_lane_d_valid, dut->m_lane_d_we, dut->m_lane_d_spare, dut->m_lane_d_addr,
           dut->m_lane_d_lfsr_sel, dut->m_lane_d_x_even, dut->m_lane_d_x_odd, dut->m_lane_d_lfsr);
    if (dut->m_tag_a_valid)
      tags[0].push_back({c, dut->m_tag_a_pass, dut->m_tag_a_bg, dut->m_tag_a_instr, dut->m_tag_a_op, dut->m_tag_a_addr,
                         dut->m_tag_a_step});
    if (dut->m_tag_b_valid)
      tags[1].push_back({c, dut->m_tag_b_pass, dut->m_tag_b_bg, dut->m_tag_b_instr, dut->m_tag_b_op, dut->m_tag_b_addr,
                         dut->m_tag_b_step});
    if (dut->m_tag_c_valid)
      tags[2].push_back({c, dut->m_tag_c_pass, dut->m_tag_c_bg, dut->m_tag_c_instr, dut->m_tag_c_op, dut->m_tag_c_addr,
                         dut->m_tag_c_step});
    if (dut->m_tag_d_valid)
      tags[3].push_back({c, dut->m_tag_d_pass, dut->m_tag_d_bg, dut->m_tag_d_instr, dut->m_tag_d_op, dut->m_tag_d_addr,
                         dut->m_tag_d_step});
    marks(0, c, dut->m_lane_a_valid, dut->m_lane_a_tp, dut->m_lane_a_sig_load, dut->m_lane_a_sig_check);
    marks(1, c, dut->m_lane_b_valid, dut->m_lane_b_tp, dut->m_lane_b_sig_load, dut->m_lane_b_sig_check);
    marks(2, c, dut->m_lane_c_valid, dut->m_lane_c_tp, dut->m_lane_c_sig_load, dut->m_lane_c_sig_check);
    ecc_fields(0, c, dut->m_lane_a_valid, dut->m_lane_a_ecc, dut->m_lane_a_ecc_corr, dut->m_lane_a_chk);
    ecc_fields(1, c, dut->m_lane_b_valid, dut->m_lane_b_ecc, dut->m_lane_b_ecc_corr, dut->m_lane_b_chk);
    margin(0, c, dut->m_lane_a_valid, dut->m_lane_a_mgn_set, dut->m_lane_a_mgn_exit, dut->m_lane_a_mgn_end,
           dut->m_lane_a_mgn_value, dut->m_lane_a_mgn_step);
    margin(1, c, dut->m_lane_b_valid, dut->m_lane_b_mgn_set, dut->m_lane_b_mgn_exit, dut->m_lane_b_mgn_end,
           dut->m_lane_b_mgn_value, dut->m_lane_b_mgn_step);
    margin(2, c, dut->m_lane_c_valid, dut->m_lane_c_mgn_set, dut->m_lane_c_mgn_exit, dut->m_lane_c_mgn_end,
           dut->m_lane_c_mgn_value, dut->m_lane_c_mgn_step);
    margin(3, c, dut->m_lane_d_valid, dut->m_lane_d_mgn_set, dut->m_lane_d_mgn_exit, dut->m_lane_d_mgn_end,
           dut->m_lane_d_mgn_value, dut->m_lane_d_mgn_step);
    if (dut->done) done_cycles.push_back(c);
    if (dut->error) error_cycles.push_back(c);
    defer_at[c] = dut->defer;
    busy_at[c] = dut->busy;
    paused_at[c] = dut->paused;
    frozen_at[c] = dut->frozen;
    status_at[c] = dut->status;
  }

  void marks(int x, int64_t c, bool valid, bool tp, bool load, bool check) {
    if (valid) rec[x].back().tp = tp;
    if ((tp && !valid) || (valid && (load || check))) stray_marker.push_back(c);
    if (load) sig_load[x].push_back(c + 1);
    if (check) sig_check[x].push_back(c + 1);
  }

  // the step rides every slot, and the markers only idle ones
  void margin(int x, int64_t c, bool valid, bool set, bool exit, bool end, int value, int step) {
    if (valid) rec[x].back().step = step;
    if (!set && !exit && !end) return;
    if (valid) stray_mgn.push_back(c);
    Marker m;
    m.cycle = c + 1;
    m.set = set;
    m.exit = exit;
    m.end = end;
    m.value = value;
    m.step = step;
    mgn[x].push_back(m);
  }

  void ecc_fields(int x, int64_t c, bool valid, bool ecc, bool ecc_corr, uint32_t chk) {
    if ((ecc || ecc_corr) && !valid) stray_ecc.push_back(c);
    if (!valid) return;
    Op& op = rec[x].back();
    op.ecc = ecc;
    op.ecc_corr = ecc_corr;
    op.chk = chk;
  }

  // an op on the lane bus in cycle c is at the pins in c+1
  void record(int x, int64_t c, bool valid, bool we, bool spare, uint32_t addr, bool sel, bool xe, bool xo,
              uint32_t lfsr) {
    if (!valid) return;
    Op op;
    op.cycle = c + 1;
    op.we = we;
    op.spare = spare;
    op.addr = addr;
    op.lfsr_sel = sel;
    op.x_even = xe;
    op.x_odd = xo;
    op.lfsr = lfsr;
    rec[x].push_back(op);
  }
};

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
struct Failure {
  std::string msg;
};

std::string fmt(const char* f, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, f);
  vsnprintf(buf, sizeof buf, f, ap);
  va_end(ap);
  return buf;
}

void require(bool cond, const std::string& msg) {
  if (!cond) throw Failure{msg};
}

// The frozen cycles map the model's timeline onto real cycles. A cycle with
// the freeze set holds every stage before the macro input register.
struct FreezeMap {
  // real lane bus cycle of every model lane bus cycle
  std::map<int64_t, int64_t> real_of;
  int64_t bus(int64_t virt) const { return real_of.at(virt); }
};

FreezeMap freeze_map(int64_t t_start, const std::set<int64_t>& hold_in, int64_t horizon) {
  FreezeMap fm;
  int64_t unfrozen = 0;
  for (int64_t c = t_start + 1; c < horizon; ++c) {
    const bool frozen = hold_in.count(c - 1) != 0;
    if (!frozen) {
      fm.real_of[t_start + 1 + unfrozen] = c;
      unfrozen++;
    }
  }
  return fm;
}

void check_op(const LaneCfg& cfg, const Op& exp, const Op& got, int x, size_t i) {
  const std::string where = fmt("lane %s op %zu (model cycle %lld)", kGeom[x].name, i, (long long)exp.cycle);
  require(got.cycle == exp.cycle, where + fmt(": at pins in %lld, expected %lld", (long long)got.cycle,
                                              (long long)exp.cycle));
  require(got.we == exp.we, where + ": we");
  require(got.spare == exp.spare, where + ": spare");
  require(got.addr == exp.addr, where + fmt(": addr %u expected %u", got.addr, exp.addr));
  require(got.lfsr_sel == exp.lfsr_sel, where + ": lfsr_sel");
  require(got.lfsr == exp.lfsr, where + fmt(": lfsr %08x expected %08x", got.lfsr, exp.lfsr));
  require(got.tp == exp.tp, where + fmt(": lane_tp %d expected %d", got.tp, exp.tp));
  require(got.step == exp.step, where + fmt(": lane_mgn_step %d expected %d", got.step, exp.step));
  for (int b = 0; b < kGeom[x].macro_w; ++b) {
    const bool want = exp.tp ? pattern_bit(cfg, exp.addr, b, exp.kind, exp.lfsr, exp.inv)
                             : pin_bit(cfg, exp.spare, exp.addr, b, exp.kind, exp.lfsr, exp.inv);
    const bool have = (got.lfsr_sel && ((got.lfsr >> (b % 32)) & 1)) ^ ((b & 1) ? got.x_odd : got.x_even);
    require(want == have, where + fmt(": data bit %d is %d, expected %d (addr %u kind %d)", b, have, want, exp.addr,
                                      exp.kind));
  }
  require(got.rd_en == exp.rd_en, where + fmt(": rd_en %d, expected %d (we %d addr %u)", got.rd_en, exp.rd_en,
                                              exp.we, exp.addr));
  if (!exp.rd_en) return;
  require(got.rd_addr == exp.rd_addr,
          where + fmt(": rd_addr %u expected %u (write addr %u)", got.rd_addr, exp.rd_addr, exp.addr));
  for (int b = 0; b < kGeom[x].macro_w; ++b) {
    const bool want = pin_bit(cfg, exp.spare, exp.rd_addr, b, exp.kind, exp.lfsr, exp.rd_inv);
    const bool have = (got.lfsr_sel && ((got.lfsr >> (b % 32)) & 1)) ^ ((b & 1) ? got.rd_x_odd : got.rd_x_even);
    require(want == have, where + fmt(": read data bit %d is %d, expected %d (rd_addr %u kind %d cpol %d)", b, have,
                                      want, exp.rd_addr, exp.kind, exp.rd_inv));
  }
}

// A signature check is tagged like a read at the pins in its END cycle.
void check_tags(const Bench& tb, std::vector<Op> exp, int x, int64_t sig_check = -1) {
  if (sig_check >= 0) {
    Op sig;
    sig.cycle = sig_check;
    sig.pass = 1;
    sig.bg = 0;
    sig.instr = 63;
    sig.op = 7;
    sig.addr = (1u << kGeom[x].addr_w) - 1;
    exp.push_back(sig);
    std::stable_sort(exp.begin(), exp.end(), [](const Op& a, const Op& b) { return a.cycle < b.cycle; });
  }
  const auto& tags = tb.tags[x];
  require(tags.size() == exp.size(),
          fmt("lane %s: %zu tags, expected %zu", kGeom[x].name, tags.size(), exp.size()));
  for (size_t i = 0; i < exp.size(); ++i) {
    const Tag& t = tags[i];
    Op e = exp[i];
    // the log takes its address from the tag, and a paired slot can fail
    // only in its read
    if (e.rd_en) e.addr = e.rd_addr;
    const std::string where = fmt("lane %s tag %zu", kGeom[x].name, i);
    require(t.cycle == e.cycle + kTagDelay, where + fmt(": cycle %lld expected %lld", (long long)t.cycle,
                                                         (long long)(e.cycle + kTagDelay)));
    require(t.pass == e.pass && t.bg == e.bg && t.instr == e.instr && t.op == e.op && t.addr == e.addr,
            where + fmt(": fields %d/%d/%d/%d/%u expected %d/%d/%d/%d/%u", t.pass, t.bg, t.instr, t.op, t.addr, e.pass,
                        e.bg, e.instr, e.op, e.addr));
    require(t.step == e.step, where + fmt(": step %d expected %d", t.step, e.step));
  }
}

// Margin markers at the pins, the value only with a set.
void check_markers(const std::vector<Marker>& got, const std::vector<Marker>& want, int x) {
  require(got.size() == want.size(), fmt("lane %s: %zu margin markers, expected %zu", kGeom[x].name, got.size(),
                                         want.size()));
  for (size_t i = 0; i < want.size(); ++i) {
    const Marker& g = got[i];
    const Marker& w = want[i];
    const std::string where = fmt("lane %s marker %zu", kGeom[x].name, i);
    require(g.cycle == w.cycle, where + fmt(": at the pins in %lld, expected %lld", (long long)g.cycle,
                                            (long long)w.cycle));
    require(g.set == w.set && g.exit == w.exit && g.end == w.end,
            where + fmt(": set/exit/end %d/%d/%d expected %d/%d/%d", g.set, g.exit, g.end, w.set, w.exit, w.end));
    require(g.step == w.step, where + fmt(": step %d expected %d", g.step, w.step));
    if (w.set) require(g.value == w.value, where + fmt(": value %x expected %x", g.value, w.value));
  }
}

// Done comes in the first cycle from its due cycle on with mgn_busy low.
int64_t done_after_busy(const Bench& tb, int64_t due) {
  return due >= tb.busy_from && due <= tb.busy_until ? tb.busy_until + 1 : due;
}

// ----------------------------------------------------------------------------
// Case runner
// ----------------------------------------------------------------------------
struct Case {
  LaneCfg lanes[4];
  unsigned lane_en = 0xF;
  int prog = kMarchCp;
  std::vector<uint32_t> ucode;
  std::vector<int64_t> release_delay;
  // hold pin and software hold, offsets from the start cycle
  std::set<int64_t> hold_rel, sw_hold_rel;
  int64_t abort_rel = -1;
  bool exact = true;
  bool transparent = false;
  bool ecc = false, ecc_corr = false;
  // margin sweep: GROUP_CFG.MARGIN, MARGIN_GAP and MARGIN[s] in the lanes
  unsigned margin = 0;
  int gap = 4;
  // mgn_busy of the member collars, offsets from the start cycle
  int64_t busy_from_rel = -1, busy_until_rel = -2;
};

Case base_case(int prog, unsigned lanes, int row_bits = 1) {
  Case c;
  c.prog = prog;
  c.lane_en = lanes;
  for (int s = 0; s < 4; ++s) {
    c.lanes[s].shape = s;
    c.lanes[s].topo = default_topo(s);
    c.lanes[s].topo.row_bits = std::min(row_bits, kGeom[s].row_bits);
  }
  return c;
}

void set_bgs(Case& c, const std::vector<int>& kinds, uint32_t seed) {
  for (auto& l : c.lanes) {
    l.bg_count = int(kinds.size());
    for (size_t k = 0; k < kinds.size(); ++k) l.bg_kind[k] = kinds[k];
    l.seed = seed;
  }
}

struct Outcome {
  int64_t t = 0, s = 0;
  GroupResult model;
  std::unique_ptr<Bench> tb;
};

GroupResult model_case(Case& c) {
  const std::vector<uint32_t> prog = c.prog == kMarchCp   ? march_cp_program()
                                     : c.prog == kRomRead ? rom_read_program()
                                     : c.prog == kTwoPort ? two_port_program()
                                                          : c.ucode;
  for (auto& l : c.lanes) {
    l.program = prog;
    l.solid_only = c.prog == kTwoPort;
    l.transparent = c.transparent;
    if (c.transparent && c.prog == kMarchCp && l.shape != 3) l.program = transparent_march_cp_program();
    l.margin_mask = c.margin;
    l.gap = c.gap;
  }
  return model_group(c.lanes, c.lane_en, c.release_delay);
}

Outcome run_case(Case& c, int64_t lead = 3) {
  Outcome o;
  o.tb.reset(new Bench);
  Bench& tb = *o.tb;
  o.model = model_case(c);
  if (c.prog == kUser) tb.write_ucode(c.ucode);
  tb.set_cfg(c.lanes);
  for (int k = 0; k < lead; ++k) tb.step();

  const int64_t t = tb.cyc;
  o.t = t;
  o.s = t + kStartToPin;
  for (int64_t h : c.hold_rel) tb.hold_cycles.insert(t + h);
  for (int64_t h : c.sw_hold_rel) tb.sw_hold_cycles.insert(t + h);
  for (int64_t r : o.model.release) tb.release_cycles.insert(o.s + r);
  if (c.abort_rel >= 0) tb.abort_cycle = t + c.abort_rel;
  tb.set_margin(c.margin, c.gap, c.lanes);
  if (c.busy_from_rel >= 0) {
    tb.busy_from = t + c.busy_from_rel;
    tb.busy_until = t + c.busy_until_rel;
  }

  tb.start(c.prog, c.lane_en, 5, c.transparent, c.ecc, c.ecc_corr);
  const int64_t bound = o.s + std::max(o.model.end_max, o.model.error_t) + 64 + std::max<int64_t>(0, c.busy_until_rel) +
                        int64_t(c.hold_rel.size() + c.sw_hold_rel.size()) +
                        (c.exact ? 0 : kFetchStall * o.model.executed);
  while (tb.cyc < bound) tb.step();
  return o;
}

// The check bits are the encoding of the data bits that the op writes or
// expects (its pattern in a transparent lane), taken from the cell
// definitions and the column table. The closed form of section 23.3 gives
// them again from the LFSR word: zero for every other background, and for a
// transparent lane zero on a true op.
void check_ecc(const Case& c, const Op& exp, const Op& got, int x, size_t i) {
  const std::string where = fmt("lane %s op %zu (model cycle %lld)", kGeom[x].name, i, (long long)exp.cycle);
  const LaneCfg& cfg = c.lanes[x];
  const bool ecc = c.ecc && ecc_words(x) > 0;
  require(got.ecc == ecc, where + fmt(": lane_ecc %d expected %d", got.ecc, ecc));
  require(got.ecc_corr == (ecc && c.ecc_corr), where + fmt(": lane_ecc_corr %d", got.ecc_corr));
  if (!ecc) {
    require(got.chk == 0, where + fmt(": lane_chk %04x outside an ECC group", got.chk));
    return;
  }
  const uint32_t want = ecc_encode(x, [&](int b) {
    return exp.tp ? pattern_bit(cfg, exp.addr, b, exp.kind, exp.lfsr, exp.inv)
                  : pin_bit(cfg, exp.spare, exp.addr, b, exp.kind, exp.lfsr, exp.inv);
  });
  require(got.chk == want, where + fmt(": lane_chk %04x, the data bits encode to %04x (kind %d inv %d tp %d)",
                                       got.chk, want, exp.kind, exp.inv, exp.tp));
  const bool lfsr_term = exp.kind == kLfsr && (!exp.tp || exp.inv);
  const uint32_t closed = lfsr_term ? ecc_lfsr_check(x, exp.lfsr) : 0;
  require(got.chk == closed, where + fmt(": lane_chk %04x, section 23.3 gives %04x", got.chk, closed));
}

// Every lane bus op, every tag, busy and the done pulse against the model.
void check_exact(Case& c, Outcome& o) {
  Bench& tb = *o.tb;
  std::set<int64_t> freeze_in;
  for (int64_t h : tb.hold_cycles) freeze_in.insert(h);
  for (int64_t h : tb.sw_hold_cycles) freeze_in.insert(h);
  const FreezeMap fm = freeze_map(o.t, freeze_in, tb.cyc + 1);
  require(tb.stray_rd.empty(), fmt("lane C rd_en without a valid write in cycle %lld",
                                   (long long)(tb.stray_rd.empty() ? 0 : tb.stray_rd[0])));

  for (int x = 0; x < 4; ++x) {
    std::vector<Op> exp;
    for (const Op& m : o.model.ops[x]) {
      Op e = m;
      e.cycle = fm.bus(o.s + m.cycle - 1) + 1;
      exp.push_back(e);
    }
    if ((c.lane_en & (1u << x)) == 0) exp.clear();
    require(tb.rec[x].size() == exp.size(),
            fmt("lane %s: %zu ops at the pins, expected %zu", kGeom[x].name, tb.rec[x].size(), exp.size()));
    for (size_t i = 0; i < exp.size(); ++i) check_op(c.lanes[x], exp[i], tb.rec[x][i], x, i);
    if (x < 2)
      for (size_t i = 0; i < exp.size(); ++i) check_ecc(c, exp[i], tb.rec[x][i], x, i);

    // signature markers at the pins in the cycle of their END
    auto pin_of = [&](int64_t p) { return p < 0 ? int64_t(-1) : fm.bus(o.s + p - 1) + 1; };
    const int64_t load_at = pin_of(o.model.sig_load[x]);
    const int64_t check_at = pin_of(o.model.sig_check[x]);
    if (x < 3) {
      const std::vector<int64_t> want_load = load_at < 0 ? std::vector<int64_t>{} : std::vector<int64_t>{load_at};
      const std::vector<int64_t> want_check = check_at < 0 ? std::vector<int64_t>{} : std::vector<int64_t>{check_at};
      require(tb.sig_load[x] == want_load, fmt("lane %s: %zu sig_load markers, first in %lld, expected %lld",
                                               kGeom[x].name, tb.sig_load[x].size(),
                                               (long long)(tb.sig_load[x].empty() ? -1 : tb.sig_load[x][0]),
                                               (long long)load_at));
      require(tb.sig_check[x] == want_check, fmt("lane %s: %zu sig_check markers, first in %lld, expected %lld",
                                                 kGeom[x].name, tb.sig_check[x].size(),
                                                 (long long)(tb.sig_check[x].empty() ? -1 : tb.sig_check[x][0]),
                                                 (long long)check_at));
    }
    check_tags(tb, exp, x, check_at);

    std::vector<Marker> want_mgn;
    if (c.lane_en & (1u << x)) want_mgn = o.model.markers[x];
    for (Marker& m : want_mgn) m.cycle = fm.bus(o.s + m.cycle - 1) + 1;
    check_markers(tb.mgn[x], want_mgn, x);
  }
  require(tb.stray_mgn.empty(), fmt("margin marker on an op slot in cycle %lld",
                                    (long long)(tb.stray_mgn.empty() ? 0 : tb.stray_mgn[0])));
  require(tb.stray_ecc.empty(), fmt("lane_ecc or lane_ecc_corr without an op in cycle %lld",
                                    (long long)(tb.stray_ecc.empty() ? 0 : tb.stray_ecc[0])));
  require(tb.stray_marker.empty(), fmt("lane_tp or a marker out of place in cycle %lld",
                                       (long long)(tb.stray_marker.empty() ? 0 : tb.stray_marker[0])));

  // defer follows the test passes of the transparent lanes
  for (int64_t k = o.t + 1; k < tb.cyc; ++k) {
    bool want = false;
    for (int x = 0; x < 3; ++x) {
      if (!(c.lane_en & (1u << x)) || o.model.sig_load[x] < 0 || o.model.sig_check[x] < 0) continue;
      const int64_t from = fm.bus(o.s + o.model.sig_load[x] - kSeqToPin) + 1;
      const int64_t to = fm.bus(o.s + o.model.sig_check[x] - kSeqToPin);
      want |= k >= from && k <= to;
    }
    require(tb.defer_at[k] == want, fmt("defer %d in cycle %lld", int(tb.defer_at[k]), (long long)k));
  }

  if (o.model.error) {
    // the lane that breaks a rule stops the group, which ends in error
    const int64_t stop = fm.bus(o.s + o.model.error_t - kSeqToPin - 1) + 2;
    const int64_t done_at = stop + kDoneDelay - 1;
    require(tb.done_cycles.size() == 1 && tb.done_cycles[0] == done_at,
            fmt("%zu done pulses, first in %lld, expected %lld", tb.done_cycles.size(),
                (long long)(tb.done_cycles.empty() ? -1 : tb.done_cycles[0]), (long long)done_at));
    require(tb.error_cycles == tb.done_cycles, "error not with done");
    require(done_at - (o.s + o.model.error_t) <= 16, "done later than 16 cycles after the broken rule");
    for (int64_t k = o.t + 1; k <= done_at; ++k) require(tb.busy_at[k], fmt("busy low in cycle %lld", (long long)k));
    require(!tb.busy_at[done_at + 1], "busy after done");
    return;
  }
  require(tb.error_cycles.empty(), "error without a broken rule");

  const int64_t end_pin = fm.bus(o.s + o.model.end_max - 1) + 1;
  const int64_t done_at = done_after_busy(tb, end_pin + kDoneDelay - 1);
  require(tb.done_cycles.size() == 1, fmt("%zu done pulses", tb.done_cycles.size()));
  require(tb.done_cycles[0] == done_at,
          fmt("done in cycle %lld, expected %lld", (long long)tb.done_cycles[0], (long long)done_at));
  require(!tb.busy_at[o.t], "busy in the start cycle");
  for (int64_t k = o.t + 1; k <= done_at; ++k) require(tb.busy_at[k], fmt("busy low in cycle %lld", (long long)k));
  require(!tb.busy_at[done_at + 1], "busy after done");
  const uint32_t st = tb.status_at[done_at];
  require((st & 0xF) == c.lane_en && ((st >> 4) & 0xF) == c.lane_en && ((st >> 8) & 1) && ((st >> 12) & 0xF) == 5,
          fmt("status %04x at done", st));
}

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
using TestFn = std::function<void()>;
std::vector<std::pair<std::string, TestFn>>& registry() {
  static std::vector<std::pair<std::string, TestFn>> r;
  return r;
}
struct Register {
  Register(const char* n, TestFn f) { registry().push_back({n, f}); }
};
#define TEST(name)                                 \
  void test_##name();                              \
  const Register reg_##name(#name, test_##name);   \
  void test_##name()

void run_exact(Case& c) {
  Outcome o = run_case(c);
  check_exact(c, o);
}

TEST(march_cp_each_shape_bg1) {
  for (int s = 0; s < 4; ++s) {
    Case c = base_case(kMarchCp, 1u << s, 2);
    run_exact(c);
  }
}

TEST(march_cp_all_lanes_bg3_lfsr_checker) {
  Case c = base_case(kMarchCp, 0xF, 1);
  set_bgs(c, {kChecker, kLfsr, kRowStripe}, 0x9E3779B9u);
  c.lanes[0].topo.twist = true;
  c.lanes[0].topo.row_bits = 3;
  c.lanes[1].topo.scr_row = true;
  c.lanes[2].topo.scr_col = true;
  c.lanes[3].topo.mirror = true;
  run_exact(c);
}

TEST(march_cp_bg8_zero_seed) {
  Case c = base_case(kMarchCp, 0xF, 1);
  set_bgs(c, {kSolid, kChecker, kRowStripe, kColStripe, kLfsr, kChecker, kLfsr, kColStripe}, 0);
  run_exact(c);
}

TEST(march_cp_topology_sweep) {
  for (int combo = 0; combo < 16; ++combo) {
    Case c = base_case(kMarchCp, 0xF, 2);
    set_bgs(c, {kChecker, kColStripe}, 0x1234567u + combo);
    for (auto& l : c.lanes) {
      l.topo.twist = combo & 1;
      l.topo.mirror = combo & 2;
      l.topo.scr_row = combo & 4;
      l.topo.scr_col = combo & 8;
    }
    run_exact(c);
  }
}

TEST(march_cp_cost_formula) {
  for (int bgs : {1, 3}) {
    for (int rows : {1, 2}) {
      Case c = base_case(kMarchCp, 0xF, rows);
      std::vector<int> kinds(bgs, kChecker);
      set_bgs(c, kinds, 7);
      Outcome o = run_case(c);
      check_exact(c, o);
      int64_t cmax = 0;
      for (int s = 0; s < 4; ++s) cmax = std::max(cmax, march_cp_cost(s, c.lanes[s].topo.row_bits, bgs));
      const int64_t done_at = o.s + cmax - 1 + kDoneDelay - 1;
      require(o.tb->done_cycles.size() == 1 && o.tb->done_cycles[0] == done_at,
              fmt("bgs %d rows %d: done not in s + Cmax - 1 + 7 = %lld", bgs, rows, (long long)done_at));
    }
  }
}

TEST(march_cp_full_depth_shape_a) {
  Case c = base_case(kMarchCp, 0x1, 10);
  Outcome o = run_case(c);
  check_exact(c, o);
  const int64_t cost = 1 * 225 + 1 + 1 * 114689 + 1;
  require(march_cp_cost(0, 10, 1) == cost, "closed form of the full-depth cost");
  require(o.tb->done_cycles[0] == o.s + cost - 1 + kDoneDelay - 1, "full-depth done cycle");
}

TEST(rom_read_program) {
  Case c = base_case(kRomRead, 0xF, 2);
  set_bgs(c, {kSolid, kChecker, kLfsr}, 5);
  run_exact(c);
}

TEST(user_orders_and_directions) {
  Case c = base_case(kUser, 0xF, 2);
  set_bgs(c, {kChecker}, 3);
  c.ucode = {elem(0, false, {"w0", "r0"}), elem(0, true, {"r0", "w1"}), elem(1, false, {"r1", "w0"}),
             elem(1, true, {"r0", "w1"}),  elem(2, false, {"r1", "w0"}), elem(2, true, {"r0", "r0"}),
             elem(3, false, {"w1", "r1"}), elem(3, true, {"r1", "w0"}),  end_word()};
  run_exact(c);
}

TEST(user_pause_lengths) {
  Case c = base_case(kUser, 0xF, 1);
  c.ucode = {elem(0, false, {"w0", "r0"}), pause_word(1),  elem(1, false, {"r0", "w1"}), pause_word(2),
             elem(2, true, {"r1", "w0"}),  pause_word(37), elem(0, true, {"r0", "r0"}),  pause_word(0),
             elem(0, false, {"w1", "r1"}), end_word()};
  run_exact(c);
}

TEST(user_mark_loop_lfsr) {
  Case c = base_case(kUser, 0xF, 1);
  set_bgs(c, {kLfsr, kChecker, kLfsr, kRowStripe}, 0x80000001u);
  c.ucode = {elem(0, false, {"w0", "w0"}),       pause_word(9, true), elem(1, false, {"r0", "w1", "r1"}),
             elem(2, true, {"r1", "w0"}),        loop_word(),         pause_word(8),
             elem(0, false, {"r0", "r0"}, true), pause_word(8),       loop_word(),
             pause_word(8),                      end_word()};
  run_exact(c);
}

TEST(user_loop_without_mark) {
  Case c = base_case(kUser, 0xF, 1);
  set_bgs(c, {kColStripe, kLfsr, kChecker}, 11);
  c.ucode = {elem(0, false, {"w0", "r0"}), elem(2, true, {"r0", "w1"}), loop_word(), pause_word(8), end_word(6)};
  run_exact(c);
}

TEST(user_end_kinds_and_past_last_word) {
  for (int kind : {4, 5, 7}) {
    Case c = base_case(kUser, 0xF, 1);
    c.ucode = {elem(0, false, {"w1", "r1"}), end_word(kind), elem(0, false, {"w0"})};
    run_exact(c);
  }
  Case c = base_case(kUser, 0xF, 1);
  for (int a = 0; a < 64; ++a) c.ucode.push_back(elem(a % 3, a & 1, {a & 2 ? "w1" : "w0", "r1"}));
  run_exact(c);
}

TEST(user_all_lanes_random_programs) {
  std::mt19937_64 rng(20240611);
  const char* names[4] = {"r0", "r1", "w0", "w1"};
  for (int prog = 0; prog < 24; ++prog) {
    Case c = base_case(kUser, 0xF, 1 + int(rng() % 2));
    const int bgs = 1 + int(rng() % 3);
    std::vector<int> kinds;
    for (int k = 0; k < bgs; ++k) kinds.push_back(int(rng() % 5));
    set_bgs(c, kinds, uint32_t(rng()));
    for (auto& l : c.lanes) {
      l.topo.twist = rng() & 1;
      l.topo.mirror = rng() & 1;
      l.topo.scr_row = rng() & 1;
      l.topo.scr_col = rng() & 1;
    }
    // every element has two ops or more, so two instructions always last
    // 8 cycles or more, the pair rule of an exact user program
    const int len = 3 + int(rng() % 10);
    bool marked = false;
    for (int k = 0; k < len; ++k) {
      const int pick = int(rng() % 8);
      if (pick < 5) {
        std::vector<std::string> ops;
        const int n = 2 + int(rng() % 7);
        for (int o = 0; o < n; ++o) ops.push_back(names[rng() % 4]);
        const bool mark = !marked && (rng() % 3 == 0);
        marked |= mark;
        c.ucode.push_back(elem(int(rng() % 4), rng() & 1, ops, mark));
      } else if (pick < 7) {
        c.ucode.push_back(pause_word(7 + uint32_t(rng() % 30)));
      } else if (!c.ucode.empty()) {
        c.ucode.push_back(loop_word());
        c.ucode.push_back(pause_word(7 + uint32_t(rng() % 4)));
      }
    }
    c.ucode.push_back(pause_word(8));
    c.ucode.push_back(end_word());
    run_exact(c);
  }
}

// ----------------------------------------------------------------------------
// Fetch window with four lanes
// ----------------------------------------------------------------------------
// Checks that a program meets the pair rule on every lane, so that a test
// built to load the shared fetch port fully cannot drift below the rule.
void require_fetch_window(const GroupResult& g, unsigned lane_en) {
  for (int x = 0; x < 4; ++x) {
    if ((lane_en & (1u << x)) == 0) continue;
    const auto& cost = g.costs[x];
    for (size_t i = 1; i < cost.size(); ++i) {
      if (cost[i - 1] < 0 || cost[i] < 0) continue;
      require(cost[i - 1] + cost[i] >= kFetchWindow,
              fmt("lane %s: executed instructions %zu and %zu last %lld cycles", kGeom[x].name, i - 1, i,
                  (long long)(cost[i - 1] + cost[i])));
    }
  }
}

// fewest words of any pass of the active lanes
int64_t fewest_words(const Case& c) {
  int64_t fewest = int64_t(1) << 30;
  for (int x = 0; x < 4; ++x) {
    if ((c.lane_en & (1u << x)) == 0) continue;
    const int cb = kGeom[x].col_bits;
    fewest = std::min(fewest, int64_t(1) << (c.lanes[x].topo.row_bits + cb));
    if (kGeom[x].spare_rows > 0) {
      fewest = std::min(fewest, int64_t(1) << ((kGeom[x].spare_rows == 2 ? 1 : 0) + cb));
    }
  }
  return fewest;
}

// Random program whose pairs last 8 cycles or just above on the lane with
// the shortest elements. A LOOP lasts one cycle, so it is placed only after
// an instruction of 7 cycles or more, and every MARK and instruction 0 last
// 7 cycles or more, which also covers the END of the spare pass.
std::vector<uint32_t> tight_program(std::mt19937_64& rng, const Case& c) {
  const char* names[4] = {"r0", "r1", "w0", "w1"};
  const int64_t words = fewest_words(c);
  const size_t length = 12 + size_t(rng() % 30);
  std::vector<uint32_t> prog;
  int64_t prev = 1;
  bool marked = false;
  while (prog.size() < length) {
    const int pick = int(rng() % 10);
    if (pick < 6) {
      int64_t cycles = std::max<int64_t>(1, kFetchWindow - prev);
      if (rng() % 4 == 0) cycles += int64_t(rng() % 3);
      const bool mark = !marked && cycles >= kFetchWindow - 1 && rng() % 4 == 0;
      marked |= mark;
      prog.push_back(pause_word(uint32_t(cycles), mark));
      prev = cycles;
    } else if (pick < 8) {
      int ops = 1 + int(rng() % 3);
      while (ops * words + prev < kFetchWindow || ops * words < kFetchWindow - 1) ops++;
      std::vector<std::string> list;
      for (int o = 0; o < ops; ++o) list.push_back(names[rng() % 4]);
      const bool mark = !marked && rng() % 3 == 0;
      marked |= mark;
      prog.push_back(elem(int(rng() % 4), rng() & 1, list, mark));
      prev = ops * words;
    } else if (prev >= kFetchWindow - 1) {
      prog.push_back(loop_word());
      prev = 1;
    }
  }
  if (prev < kFetchWindow - 1) {
    prog.push_back(pause_word(uint32_t(std::max<int64_t>(kFetchWindow - 1, kFetchWindow - prev))));
  }
  prog.push_back(end_word());
  return prog;
}

// One element, then PAUSE 1 and PAUSE 7 alternating, as words given in hex.
// The element lengths differ per lane, so the pauses of the four lanes
// reach the shared port at different offsets.
TEST(user_four_lanes_pause_pairs) {
  Case c = base_case(kUser, 0xF, 1);
  c.lanes[1].topo.row_bits = 3;
  c.ucode.push_back(0x00400001u);
  for (int k = 0; k < 40; ++k) c.ucode.push_back(k % 2 == 0 ? 0x40000001u : 0x40000007u);
  c.ucode.push_back(0x80000000u);
  require(c.ucode[0] == elem(0, false, {"w0", "r0"}) && c.ucode[1] == pause_word(1) && c.ucode[2] == pause_word(7) &&
              c.ucode[41] == end_word(),
          "hex words against the field encoders");
  const GroupResult g = model_case(c);
  require_fetch_window(g, c.lane_en);
  Outcome o = run_case(c);
  check_exact(c, o);
  // lane B is the slowest, with 4 spare and 32 main words of two ops, 20 pause
  // pairs and an END in each pass
  require(g.end_max + 1 == 394, fmt("lane B cost %lld, expected 394", (long long)(g.end_max + 1)));
}

// Pause pairs from instruction 0 run on the four lanes in the same cycles,
// so every lane asks for the same word at the same time.
TEST(user_four_lanes_lockstep_pairs) {
  const std::vector<std::pair<uint32_t, uint32_t>> pairs = {{1, 7}, {7, 1}, {2, 6}, {3, 5}, {4, 4}, {5, 3}};
  for (const auto& pair : pairs) {
    Case c = base_case(kUser, 0xF, 1);
    c.ucode.push_back(pause_word(7));
    for (int k = 0; k < 24; ++k) c.ucode.push_back(pause_word(k % 2 == 0 ? pair.first : pair.second));
    c.ucode.push_back(elem(0, false, {"w1", "r1"}));
    for (int k = 0; k < 24; ++k) c.ucode.push_back(pause_word(k % 2 == 0 ? pair.first : pair.second));
    c.ucode.push_back(pause_word(7));
    c.ucode.push_back(end_word());
    require_fetch_window(model_case(c), c.lane_en);
    run_exact(c);
  }
}

TEST(user_four_lanes_tight_random) {
  std::mt19937_64 rng(0x5eed0403);
  for (int prog = 0; prog < 24; ++prog) {
    Case c = base_case(kUser, 0xF, 1);
    for (auto& l : c.lanes) {
      l.topo.row_bits = 1 + int(rng() % 3);
      l.topo.twist = rng() & 1;
      l.topo.mirror = rng() & 1;
    }
    const int bgs = 1 + int(rng() % 3);
    std::vector<int> kinds;
    for (int k = 0; k < bgs; ++k) kinds.push_back(int(rng() % 5));
    set_bgs(c, kinds, uint32_t(rng()));
    c.ucode = tight_program(rng, c);
    require_fetch_window(model_case(c), c.lane_en);
    run_exact(c);
  }
}

// March C+ as microcode has LOOP and END back to back, which the pair rule
// does not cover. The ops must still be the same and the group must finish
// within the bound of section 10.4.
TEST(user_short_pairs_within_bound) {
  Case c = base_case(kUser, 0xF, 1);
  set_bgs(c, {kChecker, kSolid}, 1);
  c.ucode = march_cp_program();
  c.exact = false;
  Outcome o = run_case(c);
  Bench& tb = *o.tb;
  int64_t cmax = 0;
  for (int s = 0; s < 4; ++s) cmax = std::max(cmax, march_cp_cost(s, 1, 2));
  require(o.model.end_max + 1 == cmax, "model cost against the closed form");
  for (int x = 0; x < 4; ++x) {
    require(tb.rec[x].size() == o.model.ops[x].size(), fmt("lane %s op count", kGeom[x].name));
    for (size_t i = 0; i < tb.rec[x].size(); ++i) {
      Op e = o.model.ops[x][i];
      e.cycle = tb.rec[x][i].cycle;
      check_op(c.lanes[x], e, tb.rec[x][i], x, i);
    }
  }
  require(tb.done_cycles.size() == 1, "one done pulse");
  const int64_t limit = o.s + cmax + kDoneDelay + kFetchStall * o.model.executed - 1;
  require(tb.done_cycles[0] <= limit, fmt("done %lld past the bound %lld", (long long)tb.done_cycles[0],
                                          (long long)limit));
}

// Holds placed against the model timeline of an unheld run.
TEST(hold_phases) {
  Case ref = base_case(kUser, 0xF, 1);
  set_bgs(ref, {kChecker, kLfsr}, 77);
  ref.ucode = {elem(0, false, {"w0", "r0"}), pause_word(12), elem(1, true, {"r0", "w1", "r1"}), loop_word(),
               pause_word(8), end_word()};
  GroupResult g = model_case(ref);
  // lane C: first element ends, pause, second element, loop
  const auto& ops = g.ops[2];
  const int64_t first_end = ops[15].cycle;           // last op of element 0 (8 words x 2 ops)
  const int64_t second_start = ops[16].cycle;        // first op after the pause
  const int64_t mid = ops[30].cycle;                 // inside element 2
  const int64_t loop_pin = ops[16 + 24 - 1].cycle + 1;  // the LOOP after element 2
  // pins offset p from s is start offset p + 7, and a hold in cycle h clears
  // the pins from h+2
  auto rel = [](int64_t pin) { return pin + kStartToPin - 2; };
  const std::vector<std::vector<int64_t>> holds = {
      {rel(first_end + 1)},                                  // element boundary into the pause
      {rel(mid), rel(mid) + 1, rel(mid) + 2},                // mid element
      {rel(first_end + 5), rel(first_end + 6)},              // inside the pause
      {rel(loop_pin), rel(loop_pin) + 3},                    // on the LOOP
      {rel(second_start - 1)},                               // last pause cycle
      {0, 1, 2, 3, 4, 5},                                    // through the start sequence
      {rel(0), rel(0) + 1},                                  // first op
      {rel(g.end_max - 1), rel(g.end_max - 1) + 1},          // last op before END
      {rel(g.end_max), rel(g.end_max) + 2},                  // on the END
      {rel(g.end_max + 1), rel(g.end_max + 3)},              // after the END
  };
  for (const auto& h : holds) {
    Case c = ref;
    for (int64_t x : h) c.hold_rel.insert(x);
    run_exact(c);
  }
  Case c = ref;
  for (int64_t x = rel(mid); x < rel(mid) + 20; x += 3) c.sw_hold_rel.insert(x);
  c.hold_rel.insert(rel(mid) + 1);
  run_exact(c);
}

TEST(hold_march_cp_random) {
  std::mt19937_64 rng(99);
  for (int run = 0; run < 6; ++run) {
    Case c = base_case(kMarchCp, 0xF, 1);
    set_bgs(c, {kChecker, kLfsr, kSolid}, uint32_t(rng()));
    GroupResult g = model_case(c);
    for (int k = 0; k < 40; ++k) c.hold_rel.insert(int64_t(rng() % uint64_t(g.end_max + 20)));
    run_exact(c);
  }
}

// Hold timing at the pins as section 11.1 states it.
TEST(hold_pin_timing) {
  Case c = base_case(kMarchCp, 0x4, 1);
  const int64_t h = 30;
  for (int64_t k = h; k < h + 5; ++k) c.hold_rel.insert(k);
  Outcome o = run_case(c);
  check_exact(c, o);
  std::set<int64_t> pins;
  for (const Op& op : o.tb->rec[2]) pins.insert(op.cycle);
  const int64_t hh = o.t + h, r = o.t + h + 5;
  require(pins.count(hh + 1), "op at the pins in h+1");
  for (int64_t k = hh + 2; k < r + 2; ++k) require(!pins.count(k), fmt("op at the pins in h+%lld", (long long)(k - hh)));
  require(pins.count(r + 2), "no op at the pins in r+2");
  require(o.tb->frozen_at[hh + 1] && !o.tb->frozen_at[hh], "frozen status");
}

TEST(wait_release_lanes_apart) {
  Case c = base_case(kUser, 0x3, 1);
  c.lanes[0].topo.row_bits = 4;
  c.lanes[1].topo.row_bits = 1;
  c.ucode = {elem(0, false, {"w0", "r0"}), wait_word(), elem(1, false, {"r0", "w1"}), pause_word(8), end_word()};
  for (std::vector<int64_t> d : {std::vector<int64_t>{0, 0}, {3, 11}, {25, 1}}) {
    Case k = c;
    k.release_delay = d;
    Outcome o = run_case(k);
    check_exact(k, o);
    require(o.model.paused_rise.size() == 2, "two pauses in the model");
    for (size_t i = 0; i < o.model.paused_rise.size(); ++i) {
      const int64_t rise = o.s + o.model.paused_rise[i];
      const int64_t rel = o.s + o.model.release[i];
      require(!o.tb->paused_at[rise - 1], fmt("paused early before release %zu", i));
      for (int64_t q = rise; q <= rel; ++q) require(o.tb->paused_at[q], fmt("paused low before release %zu", i));
      require(!o.tb->paused_at[rel + 1], "paused after release");
      require(((o.tb->status_at[rise] >> 9) & 1), "STATUS.paused");
    }
    require(kReleaseToPin <= kReleaseMax, "release latency bound");
  }
}

TEST(wait_release_all_lanes_and_finished_lane) {
  // lane D finishes its program while the others wait in the main pass
  Case c = base_case(kUser, 0xF, 2);
  c.lanes[3].topo.row_bits = 1;
  c.ucode = {elem(0, false, {"w0", "r0"}), wait_word(), elem(2, true, {"r0", "w1"}), wait_word(),
             elem(1, false, {"r1", "r1"}), end_word()};
  c.release_delay = {2, 0, 5, 9};
  run_exact(c);
}

TEST(release_before_pause_ignored) {
  Case c = base_case(kUser, 0x3, 1);
  c.lanes[0].topo.row_bits = 3;
  c.ucode = {elem(0, false, {"w0", "r0"}), wait_word(), elem(0, false, {"r0", "w1"}), pause_word(8), end_word()};
  c.release_delay = {4, 4};
  GroupResult g = model_case(c);
  Outcome o;
  o.tb.reset(new Bench);
  // an early release while only lane B waits must not free it
  Bench& tb = *o.tb;
  tb.write_ucode(c.ucode);
  tb.set_cfg(c.lanes);
  o.model = g;
  o.t = tb.cyc;
  o.s = o.t + kStartToPin;
  for (int64_t r : g.release) tb.release_cycles.insert(o.s + r);
  const int64_t lane_b_wait = o.s + g.ops[1][7].cycle + 1 - kSeqToPin;
  tb.release_cycles.insert(lane_b_wait + 2);
  require(lane_b_wait + 2 < o.s + g.paused_rise[0], "early release lands before the pause");
  tb.start(kUser, c.lane_en);
  while (tb.cyc < o.s + g.end_max + 40) tb.step();
  check_exact(c, o);
}

// A release that arrives while the controller is frozen is kept and acts in
// the first unfrozen cycle.
TEST(release_during_hold) {
  Case c = base_case(kUser, 0x4, 1);
  c.ucode = {elem(0, false, {"w0", "r0"}), wait_word(), elem(1, true, {"r0", "w1"}), pause_word(8), end_word()};
  const GroupResult free_run = model_case(c);
  const int64_t rise = free_run.paused_rise[0];
  // hold in rise+1..rise+6 freezes rise+2..rise+7, release lands in rise+3
  const int64_t frozen = 6;
  const int64_t release_at = rise + 3;
  // the wait ends in the first unfrozen cycle after the release, which is
  // rise+1 on the model timeline, so the model sees a release in rise+1
  c.release_delay = {1};
  Outcome o;
  o.tb.reset(new Bench);
  Bench& tb = *o.tb;
  o.model = model_case(c);
  tb.write_ucode(c.ucode);
  tb.set_cfg(c.lanes);
  o.t = tb.cyc;
  o.s = o.t + kStartToPin;
  for (int64_t k = 1; k <= frozen; ++k) tb.hold_cycles.insert(o.s + rise + k);
  tb.release_cycles.insert(o.s + release_at);
  tb.start(kUser, c.lane_en);
  while (tb.cyc < o.s + o.model.end_max + 40) tb.step();
  require(tb.paused_at[o.s + release_at], "paused when the release arrives");
  check_exact(c, o);
}

// BG_COUNT outside 1 to 8 never reaches the controller through the
// registers. Driven directly, 0 runs one background and 12 runs eight.
TEST(bg_count_outside_range) {
  for (int drive : {0, 12}) {
    Case c = base_case(kMarchCp, 0xF, 1);
    set_bgs(c, {kChecker, kLfsr, kRowStripe, kColStripe, kSolid, kLfsr, kChecker, kRowStripe}, 3);
    for (auto& l : c.lanes) l.bg_count = drive == 0 ? 1 : 8;
    Outcome o;
    o.tb.reset(new Bench);
    Bench& tb = *o.tb;
    o.model = model_case(c);
    tb.set_cfg(c.lanes);
    tb.dut->cfg_bg_count = drive;
    o.t = tb.cyc;
    o.s = o.t + kStartToPin;
    tb.start(kMarchCp, c.lane_en);
    while (tb.cyc < o.s + o.model.end_max + 40) tb.step();
    check_exact(c, o);
  }
}

TEST(abort_mid_run_and_restart) {
  Case c = base_case(kMarchCp, 0xF, 2);
  set_bgs(c, {kChecker, kLfsr}, 19);
  for (int64_t at : {1, 5, 8, 40, 333}) {
    Case k = c;
    k.abort_rel = at;
    Outcome o = run_case(k);
    Bench& tb = *o.tb;
    const int64_t a = o.t + at;
    for (int x = 0; x < 4; ++x) {
      std::vector<Op> exp;
      for (const Op& m : o.model.ops[x])
        if (o.s + m.cycle <= a + 1) exp.push_back(Op(m));
      require(tb.rec[x].size() == exp.size(), fmt("abort at %lld: lane %s has %zu ops, expected %zu", (long long)at,
                                                  kGeom[x].name, tb.rec[x].size(), exp.size()));
      for (size_t i = 0; i < exp.size(); ++i) {
        exp[i].cycle += o.s;
        check_op(k.lanes[x], exp[i], tb.rec[x][i], x, i);
      }
    }
    require(tb.done_cycles.empty(), "done pulse after abort");
    require(!tb.busy_at[a + 1], "busy after abort");
    // the controller is clean for the next group
    tb.rec[0].clear();
    tb.rec[1].clear();
    tb.rec[2].clear();
    tb.rec[3].clear();
    for (auto& t : tb.tags) t.clear();
    tb.abort_cycle = -1;
    Outcome again;
    again.model = model_case(k);
    again.t = tb.cyc;
    again.s = again.t + kStartToPin;
    tb.start(kMarchCp, 0xF);
    while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
    again.tb = std::move(o.tb);
    check_exact(c, again);
  }
}

TEST(abort_while_held) {
  Case c = base_case(kMarchCp, 0xF, 1);
  for (int64_t k = 50; k < 70; ++k) c.hold_rel.insert(k);
  c.abort_rel = 60;
  Outcome o = run_case(c);
  Bench& tb = *o.tb;
  for (int x = 0; x < 4; ++x) {
    for (const Op& op : tb.rec[x]) require(op.cycle <= o.t + 51, fmt("lane %s op after the hold", kGeom[x].name));
  }
  require(tb.done_cycles.empty(), "done pulse after abort");
  require(!tb.busy_at[o.t + 61], "busy after abort");
}

TEST(ucode_read_back) {
  Bench tb;
  std::vector<uint32_t> words;
  std::mt19937 rng(5);
  for (int a = 0; a < 64; ++a) words.push_back(rng());
  tb.write_ucode(words);
  for (int a = 0; a < 64; ++a) {
    tb.dut->ucode_rd_en = 1;
    tb.dut->ucode_rd_addr = (a * 37) & 63;
    tb.step();
    tb.dut->ucode_rd_en = 0;
    tb.dut->eval();
    require(tb.dut->ucode_rd_data == words[(a * 37) & 63], fmt("word %d", (a * 37) & 63));
  }
}

TEST(lane_subsets) {
  for (unsigned en : {0x1u, 0x2u, 0x6u, 0x9u, 0xCu}) {
    Case c = base_case(kMarchCp, en, 1);
    set_bgs(c, {kRowStripe, kChecker}, 3);
    run_exact(c);
    Case u = base_case(kUser, en, 2);
    u.ucode = {elem(2, true, {"w1", "r1", "w0"}), pause_word(3), elem(1, false, {"r0", "r0"}), end_word()};
    run_exact(u);
  }
}

TEST(back_to_back_groups) {
  Case c = base_case(kMarchCp, 0xF, 1);
  Outcome o = run_case(c);
  check_exact(c, o);
  Bench& tb = *o.tb;
  const int64_t d = tb.done_cycles[0];
  // start in the first cycle that busy is low
  while (tb.cyc < d + 1) tb.step();
  for (auto& r : tb.rec) r.clear();
  for (auto& t : tb.tags) t.clear();
  tb.done_cycles.clear();
  Outcome again;
  again.model = model_case(c);
  again.t = tb.cyc;
  again.s = again.t + kStartToPin;
  tb.start(kMarchCp, 0xF);
  while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
  again.tb = std::move(o.tb);
  check_exact(c, again);
}

// ----------------------------------------------------------------------------
// Two-port program and concurrent elements
// ----------------------------------------------------------------------------
int64_t count_pairs(const std::vector<Op>& ops) {
  int64_t n = 0;
  for (const Op& op : ops) n += op.rd_en;
  return n;
}

TEST(two_port_encoding) {
  const std::vector<uint32_t> table = {0x00000001u, 0x0060000Cu, 0x00700006u, 0x0260000Cu,
                                       0x02700006u, 0x0460000Cu, 0x04700006u, 0x0660000Cu,
                                       0x06700006u, 0x02000000u, 0x80000000u};
  const std::vector<uint32_t> prog = two_port_program();
  require(prog.size() == table.size(), "two-port program length");
  for (size_t k = 0; k < table.size(); ++k)
    require(prog[k] == table[k], fmt("word %zu is %08x, the table gives %08x", k, prog[k], table[k]));
  const int64_t full[4] = {147746, 36938, 9217, 73729};
  for (int s = 0; s < 4; ++s)
    require(two_port_cost(s, kGeom[s].row_bits) == full[s], fmt("full-depth cost of shape %s", kGeom[s].name));
}

TEST(two_port_each_shape) {
  for (int s = 0; s < 4; ++s) {
    Case c = base_case(kTwoPort, 1u << s, 2);
    Outcome o = run_case(c);
    check_exact(c, o);
    const int64_t done_at = o.s + two_port_cost(s, 2) - 1 + kDoneDelay - 1;
    require(o.tb->done_cycles[0] == done_at, fmt("shape %s: done in %lld, expected %lld", kGeom[s].name,
                                                 (long long)o.tb->done_cycles[0], (long long)done_at));
  }
  Case c = base_case(kTwoPort, 0x4, 2);
  Outcome o = run_case(c);
  const int64_t words = int64_t(1) << (2 + kGeom[2].col_bits);
  require(count_pairs(o.tb->rec[2]) == 8 * (words - 1),
          fmt("%lld concurrent reads, expected %lld", (long long)count_pairs(o.tb->rec[2]), (long long)(8 * (words - 1))));
}

// BG_LIST holds no solid background and BG_COUNT is 3, yet the program runs
// one solid pass per pass kind on every lane.
TEST(two_port_forced_solid) {
  for (int combo = 0; combo < 16; ++combo) {
    const int rows = 1 + combo % 3;
    Case c = base_case(kTwoPort, 0xF, rows);
    set_bgs(c, {kLfsr, kChecker, kRowStripe}, combo == 0 ? 0 : 0x9E3779B9u * uint32_t(combo));
    for (auto& l : c.lanes) {
      l.topo.twist = combo & 1;
      l.topo.mirror = combo & 2;
      l.topo.scr_row = combo & 4;
      l.topo.scr_col = combo & 8;
    }
    Outcome o = run_case(c);
    check_exact(c, o);
    const auto& lane_c = o.tb->rec[2];
    const int64_t words = int64_t(1) << (rows + kGeom[2].col_bits);
    require(count_pairs(lane_c) == 8 * (words - 1), fmt("combo %d: %lld concurrent reads", combo,
                                                         (long long)count_pairs(lane_c)));
    for (int x = 0; x < 4; ++x)
      for (const Op& op : o.tb->rec[x]) require(!op.lfsr_sel, fmt("combo %d: lane %s selects the LFSR", combo, kGeom[x].name));
    int64_t cmax = 0;
    for (int s = 0; s < 4; ++s) cmax = std::max(cmax, two_port_cost(s, c.lanes[s].topo.row_bits));
    const int64_t done_at = o.s + cmax - 1 + kDoneDelay - 1;
    require(o.tb->done_cycles[0] == done_at, fmt("combo %d: done in %lld, expected %lld", combo,
                                                 (long long)o.tb->done_cycles[0], (long long)done_at));
  }
}

TEST(two_port_full_depth_shape_c) {
  Case c = base_case(kTwoPort, 0x4, kGeom[2].row_bits);
  set_bgs(c, {kChecker}, 21);
  Outcome o = run_case(c);
  check_exact(c, o);
  require(o.tb->done_cycles[0] == o.s + 9217 - 1 + kDoneDelay - 1, "full-depth done cycle");
  require(count_pairs(o.tb->rec[2]) == 8 * 511, "concurrent reads at full depth");
}

TEST(two_port_holds) {
  std::mt19937_64 rng(0x2b0a7);
  for (int run = 0; run < 6; ++run) {
    Case c = base_case(kTwoPort, 0xF, 1 + run % 2);
    set_bgs(c, {kChecker, kLfsr}, uint32_t(rng()));
    GroupResult g = model_case(c);
    for (int k = 0; k < 40; ++k) c.hold_rel.insert(int64_t(rng() % uint64_t(g.end_max + 20)));
    run_exact(c);
  }
}

// The read port falls silent when March C+ follows on the same controller.
TEST(two_port_then_march_cp) {
  Case c = base_case(kTwoPort, 0xF, 1);
  Outcome o = run_case(c);
  check_exact(c, o);
  Bench& tb = *o.tb;
  const int64_t d = tb.done_cycles[0];
  while (tb.cyc < d + 1) tb.step();
  for (auto& r : tb.rec) r.clear();
  for (auto& t : tb.tags) t.clear();
  tb.done_cycles.clear();
  Case next = base_case(kMarchCp, 0xF, 1);
  set_bgs(next, {kChecker, kSolid}, 9);
  tb.set_cfg(next.lanes);
  Outcome again;
  again.model = model_case(next);
  again.t = tb.cyc;
  again.s = again.t + kStartToPin;
  tb.start(kMarchCp, 0xF);
  while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
  again.tb = std::move(o.tb);
  check_exact(next, again);
}

// Every order, both directions and both CPOL values, with two writes in a
// word, a write-only element, a read-only concurrent element and CPOL
// without CONC, under non-solid backgrounds.
TEST(user_concurrent_orders) {
  const std::vector<uint32_t> prog = {elem(0, false, {"w0", "r0"}, true),
                                      conc_elem(0, false, {"r0", "w1"}, false),
                                      conc_elem(0, true, {"r1", "w0"}, true),
                                      conc_elem(1, false, {"r0", "w1", "r1"}, false),
                                      conc_elem(1, true, {"r1", "w0"}, true),
                                      conc_elem(2, false, {"r0", "w1"}, false),
                                      conc_elem(2, true, {"w0", "w1"}, true),
                                      conc_elem(3, false, {"w0"}, false),
                                      conc_elem(3, true, {"r0", "r0"}, true),
                                      elem(0, false, {"r0", "w1"}, false, false, true),
                                      loop_word(),
                                      pause_word(8),
                                      end_word()};
  for (int variant = 0; variant < 6; ++variant) {
    const int rows = 1 + variant % 3;
    Case c = base_case(kUser, 0xF, rows);
    set_bgs(c, {kChecker, kLfsr, kColStripe}, 0x51ED270Bu + uint32_t(variant));
    for (auto& l : c.lanes) {
      l.topo.mirror = variant & 1;
      l.topo.scr_row = variant >= 3;
      l.topo.scr_col = variant == 2 || variant == 5;
    }
    c.lanes[2].topo.twist = variant == 4;
    c.ucode = prog;
    Outcome o = run_case(c);
    check_exact(c, o);
    // the concurrent elements write eight times per word and background
    const int64_t words = int64_t(1) << (rows + kGeom[2].col_bits);
    require(count_pairs(o.tb->rec[2]) == 3 * 8 * (words - 1),
            fmt("variant %d: %lld concurrent reads", variant, (long long)count_pairs(o.tb->rec[2])));
  }
}

TEST(user_concurrent_random) {
  std::mt19937_64 rng(0xC0C0A);
  const char* names[4] = {"r0", "r1", "w0", "w1"};
  for (int prog = 0; prog < 20; ++prog) {
    Case c = base_case(kUser, 0xF, 1 + int(rng() % 3));
    const int bgs = 1 + int(rng() % 3);
    std::vector<int> kinds;
    for (int k = 0; k < bgs; ++k) kinds.push_back(int(rng() % 5));
    set_bgs(c, kinds, uint32_t(rng()));
    for (auto& l : c.lanes) {
      l.topo.twist = rng() & 1;
      l.topo.mirror = rng() & 1;
      l.topo.scr_row = rng() & 1;
      l.topo.scr_col = rng() & 1;
    }
    // elements of two ops or more keep the pair rule, as in the random
    // programs without CONC
    const int len = 3 + int(rng() % 10);
    bool marked = false;
    for (int k = 0; k < len; ++k) {
      const int pick = int(rng() % 8);
      if (pick < 5) {
        std::vector<std::string> ops;
        const int n = 2 + int(rng() % 7);
        for (int o = 0; o < n; ++o) ops.push_back(names[rng() % 4]);
        const bool mark = !marked && (rng() % 3 == 0);
        marked |= mark;
        c.ucode.push_back(elem(int(rng() % 4), rng() & 1, ops, mark, rng() % 4 != 0, rng() & 1));
      } else if (pick < 7) {
        c.ucode.push_back(pause_word(7 + uint32_t(rng() % 30)));
      } else if (!c.ucode.empty()) {
        c.ucode.push_back(loop_word());
        c.ucode.push_back(pause_word(7 + uint32_t(rng() % 4)));
      }
    }
    c.ucode.push_back(pause_word(8));
    c.ucode.push_back(end_word());
    run_exact(c);
  }
}


// ----------------------------------------------------------------------------
// Transparent groups
// ----------------------------------------------------------------------------
// Section 22.6: B x (26N + 2) + 2 for both passes over N main words.
int64_t tp_march_cp_cost(int shape, int row_bits, int bgs) {
  const int64_t n = int64_t(1) << (row_bits + kGeom[shape].col_bits);
  return bgs * (26 * n + 2) + 2;
}

Case tp_case(int prog, unsigned lanes, int row_bits = 1) {
  Case c = base_case(prog, lanes, row_bits);
  c.transparent = true;
  return c;
}

TEST(tp_march_cp_encoding) {
  const std::vector<uint32_t> table = {0x1080002Cu, 0x00800006u, 0x0280002Cu, 0x02800006u,
                                       0x02000000u, 0x20000000u, 0x80000000u};
  const std::vector<uint32_t> prog = transparent_march_cp_program();
  require(prog.size() == table.size(), "transparent program length");
  for (size_t k = 0; k < table.size(); ++k)
    require(prog[k] == table[k], fmt("word %zu is %08x, the table gives %08x", k, prog[k], table[k]));
  require(tp_march_cp_cost(0, 10, 1) == 212996 && tp_march_cp_cost(1, 9, 1) == 53252 &&
              tp_march_cp_cost(2, 7, 1) == 13316,
          "full-depth costs of section 22.6");
}

// The model runs the table as user microcode, and the cost must match the
// closed form for every shape and background count.
TEST(tp_march_cp_each_shape) {
  for (int s = 0; s < 3; ++s) {
    for (int bgs : {1, 3}) {
      Case c = tp_case(kMarchCp, 1u << s, 2);
      std::vector<int> kinds = {kSolid, kChecker, kLfsr};
      kinds.resize(bgs);
      set_bgs(c, kinds, 0x1357u);
      Outcome o = run_case(c);
      check_exact(c, o);
      const int64_t cost = tp_march_cp_cost(s, 2, bgs);
      require(o.model.end_max + 1 == cost, fmt("shape %s: model cost %lld, closed form %lld", kGeom[s].name,
                                               (long long)(o.model.end_max + 1), (long long)cost));
      require(o.tb->done_cycles[0] == o.s + cost - 1 + kDoneDelay - 1, fmt("shape %s: done cycle", kGeom[s].name));
    }
  }
}

// Lane D ignores the transparent bit and runs the standard March C+.
TEST(tp_march_cp_all_lanes) {
  for (int combo = 0; combo < 8; ++combo) {
    Case c = tp_case(kMarchCp, 0xF, 1 + combo % 2);
    set_bgs(c, {kChecker, kRowStripe, kColStripe, kLfsr, kSolid}, 0x2468ACE1u + uint32_t(combo));
    for (auto& l : c.lanes) {
      l.topo.twist = combo & 1;
      l.topo.mirror = combo & 2;
      l.topo.scr_row = combo & 4;
      l.topo.scr_col = combo & 1;
    }
    c.lanes[0].topo.row_bits = 3;
    Outcome o = run_case(c);
    check_exact(c, o);
    int64_t cmax = march_cp_cost(3, c.lanes[3].topo.row_bits, 5);
    for (int s = 0; s < 3; ++s) cmax = std::max(cmax, tp_march_cp_cost(s, c.lanes[s].topo.row_bits, 5));
    require(o.tb->done_cycles[0] == o.s + cmax - 1 + kDoneDelay - 1, fmt("combo %d: done cycle", combo));
    for (const Op& op : o.tb->rec[3]) require(!op.tp, "lane D op flagged transparent");
  }
}

TEST(tp_march_cp_full_depth_shape_c) {
  Case c = tp_case(kMarchCp, 0x4, kGeom[2].row_bits);
  Outcome o = run_case(c);
  check_exact(c, o);
  require(o.tb->done_cycles[0] == o.s + 13316 - 1 + kDoneDelay - 1, "full-depth done cycle");
}

TEST(tp_rom_read_and_user) {
  Case r = tp_case(kRomRead, 0xF, 2);
  set_bgs(r, {kChecker, kLfsr}, 77);
  run_exact(r);
  // every kind of instruction, writes in a row, bubbles, a long pause and a
  // loop back to a marked read element
  Case u = tp_case(kUser, 0xF, 1);
  set_bgs(u, {kLfsr, kChecker, kColStripe}, 0xDEADBEEFu);
  u.ucode = {elem(2, true, {"r0"}),
             elem(0, false, {"r0", "w1", "w0", "w1", "r1"}, true),
             pause_word(20),
             elem(1, true, {"r1", "w0"}),
             elem(3, false, {"r0", "r0", "w1", "r1", "w0"}),
             loop_word(),
             pause_word(9),
             elem(0, false, {"r0", "r0"}),
             end_word(6)};
  for (auto& l : u.lanes) l.topo.mirror = false;
  run_exact(u);
}

// A WAIT in the test pass waits for a release, in the prediction pass not.
TEST(tp_user_wait) {
  Case c = tp_case(kUser, 0x7, 1);
  c.lanes[0].topo.row_bits = 3;
  c.ucode = {elem(0, false, {"r0", "w1"}), wait_word(), elem(1, true, {"r1", "w0", "r0"}), pause_word(8),
             end_word()};
  c.release_delay = {6};
  Outcome o = run_case(c);
  check_exact(c, o);
  require(o.model.paused_rise.size() == 1, "one pause in the test pass");
}

// CONC is ignored on a transparent register file lane.
TEST(tp_user_concurrent_ignored) {
  Case c = tp_case(kUser, 0x4, 2);
  set_bgs(c, {kSolid, kChecker}, 3);
  c.ucode = {conc_elem(0, false, {"r0", "w1"}, false), conc_elem(0, true, {"r1", "w0"}, true), loop_word(),
             pause_word(8), end_word()};
  c.ucode[0] |= 1u << 28;
  Outcome o = run_case(c);
  check_exact(c, o);
  require(count_pairs(o.tb->rec[2]) == 0, "concurrent read on a transparent lane");
}

TEST(tp_holds) {
  std::mt19937_64 rng(0x7a11);
  for (int run = 0; run < 6; ++run) {
    Case c = tp_case(run < 3 ? kMarchCp : kUser, 0xF, 1);
    set_bgs(c, {kChecker, kLfsr}, uint32_t(rng()));
    if (c.prog == kUser)
      c.ucode = {elem(1, false, {"r0", "w1", "r1", "w0"}, true), pause_word(11), elem(0, true, {"r0", "w1"}),
                 elem(2, false, {"r1", "w0"}), loop_word(), pause_word(8), end_word()};
    GroupResult g = model_case(c);
    for (int k = 0; k < 40; ++k) c.hold_rel.insert(int64_t(rng() % uint64_t(g.end_max + 20)));
    run_exact(c);
  }
}

// Programs that break R1, R2 or R3 at the first or a later instruction.
TEST(tp_rule_errors) {
  struct Broken {
    const char* name;
    std::vector<uint32_t> prog;
    int bgs;
  };
  const std::vector<Broken> cases = {
      {"R1 first", {elem(0, false, {"w0"}), end_word()}, 1},
      {"R1 later", {elem(0, false, {"r0", "w1", "w0"}), pause_word(30), elem(1, false, {"w0", "r0"}), end_word()}, 1},
      {"R2 first", {elem(0, false, {"r0", "w1", "r0"}), end_word()}, 1},
      {"R2 later", {elem(0, false, {"r0", "w1"}), wait_word(), elem(1, true, {"r0"}), end_word()}, 1},
      {"R2 inverse", {elem(0, false, {"r1"}), end_word()}, 1},
      {"R3 loop", {elem(0, false, {"r0", "w1"}), loop_word(), elem(0, false, {"r1", "w0"}), end_word()}, 2},
      {"R3 end", {elem(0, false, {"r0", "w1"}), pause_word(4), end_word()}, 1},
      {"R3 second bg",
       {elem(0, false, {"r0", "w1", "w0"}, true), loop_word(), elem(2, true, {"r0", "w1"}), end_word()},
       3},
  };
  for (const Broken& b : cases) {
    for (unsigned lanes : {0x1u, 0x6u, 0xFu}) {
      Case c = tp_case(kUser, lanes, 1);
      c.lanes[0].topo.row_bits = 2;
      std::vector<int> kinds(b.bgs, kChecker);
      set_bgs(c, kinds, 5);
      c.ucode = b.prog;
      Outcome o = run_case(c);
      require(o.model.error, fmt("%s: the model finds no broken rule", b.name));
      try {
        check_exact(c, o);
      } catch (const Failure& f) {
        throw Failure{fmt("%s, lanes %x: ", b.name, lanes) + f.msg};
      }
      for (int x = 0; x < 3; ++x)
        for (const Op& op : o.tb->rec[x]) require(!op.we, fmt("%s: write on lane %s", b.name, kGeom[x].name));
    }
  }
  // PROG 3 starts with a write element
  Case c = tp_case(kTwoPort, 0xF, 1);
  Outcome o = run_case(c);
  require(o.model.error && o.model.error_t == 0, "two-port program breaks R1 at once");
  check_exact(c, o);
}

// A transparent group and a standard group on one controller, both orders.
TEST(tp_and_standard_back_to_back) {
  for (bool tp_first : {true, false}) {
    Case first = tp_first ? tp_case(kMarchCp, 0xF, 1) : base_case(kMarchCp, 0xF, 1);
    Case second = tp_first ? base_case(kMarchCp, 0xF, 1) : tp_case(kMarchCp, 0xF, 1);
    set_bgs(first, {kLfsr, kChecker}, 99);
    set_bgs(second, {kLfsr, kSolid}, 98);
    Outcome o = run_case(first);
    check_exact(first, o);
    Bench& tb = *o.tb;
    while (tb.cyc < tb.done_cycles[0] + 1) tb.step();
    tb.clear_records();
    tb.set_cfg(second.lanes);
    Outcome again;
    again.model = model_case(second);
    again.t = tb.cyc;
    again.s = again.t + kStartToPin;
    tb.start(kMarchCp, 0xF, 5, second.transparent);
    while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
    again.tb = std::move(o.tb);
    check_exact(second, again);
  }
}

// ----------------------------------------------------------------------------
// Transparent abort
// ----------------------------------------------------------------------------
// The controller defers an abort when defer was high in the cycle before it,
// and a lane runs on when it is in its test pass in the abort cycle. Every
// other lane stops as in a standard abort.
struct TpAbort {
  int64_t at = 0;                 // abort, offset from the start cycle
  std::set<int64_t> hold_rel;     // offsets from the start cycle, after the abort
  int64_t second_at = -1;         // a later abort, which must change nothing
};

// Returns the mask of deferred lanes.
unsigned run_tp_abort(Case c, const TpAbort& ab, const std::string& what) {
  const GroupResult full = model_case(c);
  Bench tb;
  if (c.prog == kUser) tb.write_ucode(c.ucode);
  tb.set_cfg(c.lanes);
  for (int k = 0; k < 3; ++k) tb.step();
  const int64_t t = tb.cyc;
  const int64_t s = t + kStartToPin;
  const int64_t a = t + ab.at;
  for (int64_t h : ab.hold_rel) tb.hold_cycles.insert(t + h);
  tb.abort_cycle = a;
  // the model releases a wait only when the test gives a release delay
  for (int64_t r : full.release) tb.release_cycles.insert(s + r);

  auto in_test = [&](int x, int64_t cycle) {
    if (full.sig_load[x] < 0) return false;
    const int64_t to = full.sig_check[x] < 0 ? INT64_MAX : s + full.sig_check[x] - kSeqToPin;
    return cycle >= s + full.sig_load[x] - kSeqToPin + 1 && cycle <= to;
  };
  bool defer_before = false;
  for (int x = 0; x < 3; ++x) defer_before |= (c.lane_en & (1u << x)) && in_test(x, a - 1);

  std::vector<Op> exp[4];
  int64_t load_exp[3] = {-1, -1, -1};
  int64_t check_exp[3] = {-1, -1, -1};
  int64_t busy_until = a;  // last cycle with busy high
  unsigned deferred = 0;
  const int64_t cut = a + 1 - s;  // last pin offset of a flushed lane
  for (int x = 0; x < 4; ++x) {
    if (!(c.lane_en & (1u << x))) continue;
    if (x < 3 && defer_before && in_test(x, a)) {
      LaneCfg cfg = c.lanes[x];
      cfg.abort_p = a - s + kSeqToPin;
      LaneModel m(cfg);
      m.run();
      require(m.stopped, what + fmt(": lane %s never reaches a restore point", kGeom[x].name));
      exp[x] = m.ops;
      load_exp[x] = m.sig_load_t;
      deferred |= 1u << x;
      const int64_t last = m.ops.empty() ? 0 : m.ops.back().cycle;
      busy_until = std::max(busy_until, std::max(s + last + 1, s + m.stop_t - 2));
    } else {
      for (const Op& op : full.ops[x])
        if (op.cycle <= cut) exp[x].push_back(op);
      if (x < 3 && full.sig_load[x] >= 0 && full.sig_load[x] <= cut) load_exp[x] = full.sig_load[x];
      if (x < 3 && full.sig_check[x] >= 0 && full.sig_check[x] <= cut) check_exp[x] = full.sig_check[x];
    }
  }
  if (defer_before) busy_until = std::max(busy_until, a + 2);
  if (ab.second_at >= 0) tb.release_cycles.clear();

  tb.start(c.prog, c.lane_en, 5, true);
  const int64_t horizon = busy_until + 40 + int64_t(ab.hold_rel.size());
  while (tb.cyc < horizon) {
    if (ab.second_at >= 0 && tb.cyc == t + ab.second_at) tb.abort_cycle = tb.cyc;
    tb.step();
  }

  std::set<int64_t> freeze_in;
  for (int64_t h : tb.hold_cycles) freeze_in.insert(h);
  const FreezeMap fm = freeze_map(t, freeze_in, tb.cyc + 1);
  for (int x = 0; x < 4; ++x) {
    for (Op& e : exp[x]) e.cycle = fm.bus(s + e.cycle - 1) + 1;
    require(tb.rec[x].size() == exp[x].size(), what + fmt(": lane %s has %zu ops, expected %zu", kGeom[x].name,
                                                          tb.rec[x].size(), exp[x].size()));
    // the collars leave test mode in the cycle of an abort that is not
    // deferred, so the lane operation of that cycle gets no tag
    std::vector<Op> tagged;
    for (const Op& e : exp[x])
      if (defer_before || e.cycle != a + 1) tagged.push_back(e);
    try {
      for (size_t i = 0; i < exp[x].size(); ++i) check_op(c.lanes[x], exp[x][i], tb.rec[x][i], x, i);
      const int64_t check_at = x == 3 || check_exp[x] < 0 ? -1 : fm.bus(s + check_exp[x] - 1) + 1;
      check_tags(tb, tagged, x, defer_before || check_at != a + 1 ? check_at : -1);
    } catch (const Failure& f) {
      throw Failure{what + ": " + f.msg};
    }
    if (x == 3) continue;
    const std::vector<int64_t> want_load =
        load_exp[x] < 0 ? std::vector<int64_t>{} : std::vector<int64_t>{fm.bus(s + load_exp[x] - 1) + 1};
    const std::vector<int64_t> want_check =
        check_exp[x] < 0 ? std::vector<int64_t>{} : std::vector<int64_t>{fm.bus(s + check_exp[x] - 1) + 1};
    require(tb.sig_load[x] == want_load, what + fmt(": lane %s sig_load", kGeom[x].name));
    require(tb.sig_check[x] == want_check, what + fmt(": lane %s sig_check", kGeom[x].name));
    for (const Op& op : exp[x]) busy_until = std::max(busy_until, op.cycle - 1);
  }
  require(tb.done_cycles.empty(), what + ": done pulse after abort");
  require(tb.error_cycles.empty(), what + ": error after abort");
  require(tb.stray_marker.empty(), what + ": marker out of place");
  if (!deferred) {
    require(!tb.busy_at[a + 1] || (defer_before && !tb.busy_at[a + 3]), what + ": busy after an abort at once");
    return deferred;
  }
  // busy stays until the deferred lanes have stopped and drained
  const int64_t drop = ab.hold_rel.empty() ? busy_until + 1 : -1;
  for (int64_t k = t + 1; k <= busy_until; ++k) require(tb.busy_at[k], what + fmt(": busy low in %lld", (long long)k));
  if (drop >= 0) require(!tb.busy_at[drop], what + fmt(": busy still high in %lld", (long long)drop));
  require(!tb.busy_at[tb.cyc - 1], what + ": busy never drops");
  return deferred;
}

TEST(tp_abort_points) {
  Case c = tp_case(kMarchCp, 0xF, 1);
  c.lanes[0].topo.row_bits = 2;
  set_bgs(c, {kChecker, kSolid}, 31);
  const GroupResult g = model_case(c);
  // Each point names the lane it aims at and whether that lane must run on:
  // the END of a pass executes in the sequencer at offset seq + END.
  struct Point {
    std::string name;
    int lane;
    int64_t at;
    bool runs_on;
  };
  std::vector<Point> points;
  const int64_t seq = kStartToPin - kSeqToPin;
  for (int x = 0; x < 3; ++x) {
    const std::string n = kGeom[x].name;
    points.push_back({n + " mid prediction", x, seq + g.sig_load[x] / 2, false});
    for (int64_t d = -1; d <= 2; ++d)
      points.push_back({n + fmt(" prediction END %+lld", (long long)d), x, seq + g.sig_load[x] + d, d == 2});
    points.push_back({n + " test start", x, seq + g.test_start[x] + 3, true});
    points.push_back({n + " mid test", x, seq + (g.test_start[x] + g.sig_check[x]) / 2, true});
    for (int64_t d = -2; d <= 2; ++d)
      points.push_back({n + fmt(" test END %+lld", (long long)d), x, seq + g.sig_check[x] + d, d <= 0});
  }
  points.push_back({"before the first op", 0, 2, false});
  for (const Point& pt : points) {
    TpAbort ab;
    ab.at = pt.at;
    const unsigned deferred = run_tp_abort(c, ab, pt.name);
    require(((deferred >> pt.lane) & 1) == unsigned(pt.runs_on),
            pt.name + fmt(": deferred lanes %x", deferred));
  }
}

// LOOP of the first background, a long pause, a wait, and holds and a
// second abort while the lanes run on.
TEST(tp_abort_pause_wait_loop) {
  Case c = tp_case(kUser, 0x7, 1);
  c.lanes[0].topo.row_bits = 2;
  set_bgs(c, {kRowStripe, kLfsr}, 0x55u);
  c.ucode = {elem(0, false, {"r0", "w1", "r1", "w0"}, true), pause_word(200), elem(1, true, {"r0", "w1"}),
             elem(2, false, {"r1", "w0", "r0"}), loop_word(), pause_word(8), end_word()};
  const GroupResult g = model_case(c);
  const int64_t seq = kStartToPin - kSeqToPin;
  for (int x = 0; x < 3; ++x) {
    // the pause of the first test background starts after one element
    const int64_t n = int64_t(1) << (c.lanes[x].topo.row_bits + kGeom[x].col_bits);
    const int64_t pause = g.test_start[x] + 5 * n;
    for (int64_t d : {0, 1, 100, 199}) {
      TpAbort ab;
      ab.at = seq + pause + d;
      const std::string what = fmt("lane %s pause %+lld", kGeom[x].name, (long long)d);
      require(run_tp_abort(c, ab, what) & (1u << x), what + ": lane not deferred");
    }
    const int64_t loop = pause + 200 + 2 * n + 3 * n;
    for (int64_t d : {-1, 0, 1}) {
      TpAbort ab;
      ab.at = seq + loop + d;
      const std::string what = fmt("lane %s loop %+lld", kGeom[x].name, (long long)d);
      require(run_tp_abort(c, ab, what) & (1u << x), what + ": lane not deferred");
    }
  }
  TpAbort held;
  held.at = seq + g.test_start[0] + 7;
  for (int64_t k = held.at + 2; k < held.at + 30; k += 3) held.hold_rel.insert(k);
  held.second_at = held.at + 5;
  require(run_tp_abort(c, held, "holds and a second abort") & 0x1, "holds: lane A stops at once");

  Case w = tp_case(kUser, 0x3, 1);
  w.ucode = {elem(0, false, {"r0", "w1"}), wait_word(), elem(1, true, {"r1", "w0", "r0"}), end_word()};
  w.release_delay = {1000};
  const GroupResult gw = model_case(w);
  for (int64_t d : {0, 5, 40}) {
    TpAbort ab;
    ab.at = seq + gw.paused_rise[0] + d;
    require(run_tp_abort(w, ab, fmt("wait %+lld", (long long)d)) == 0x3, "both waiting lanes run on");
  }
}

}  // namespace

// ----------------------------------------------------------------------------
// ECC-aware test
// ----------------------------------------------------------------------------
// The tables of sections 23.1 and 23.3 agree: G_w(L) of one set bit k is the
// encoding of the data bits that carry L[k].
TEST(ecc_tables) {
  for (int shape = 0; shape < 2; ++shape) {
    for (int k = 0; k < 32; ++k) {
      const uint32_t direct = ecc_encode(shape, [&](int b) { return b % 32 == k; });
      require(ecc_lfsr_check(shape, 1u << k) == direct, fmt("shape %s, L bit %d", kGeom[shape].name, k));
    }
    const uint32_t even = ecc_encode(shape, [](int b) { return (b & 1) == 0; });
    const uint32_t odd = ecc_encode(shape, [](int b) { return (b & 1) == 1; });
    require(even == 0 && odd == 0, fmt("shape %s: E %04x O %04x", kGeom[shape].name, even, odd));
  }
  require(ecc_words(0) == 1 && ecc_words(1) == 2 && ecc_words(2) == 0 && ecc_words(3) == 0, "code words per shape");
}

// Every background kind, two LFSR backgrounds among them, on all four lanes
// with spare and main passes, under several topologies.
TEST(ecc_march_cp_every_background) {
  for (int combo = 0; combo < 4; ++combo) {
    Case c = base_case(kMarchCp, 0xF, 2);
    set_bgs(c, {kSolid, kLfsr, kChecker, kRowStripe, kColStripe, kLfsr}, 0x5EED0000u + uint32_t(combo) * 0x1357u);
    for (auto& l : c.lanes) {
      l.topo.twist = combo & 1;
      l.topo.mirror = combo & 2;
      l.topo.scr_row = combo & 1;
      l.topo.scr_col = combo & 2;
    }
    c.ecc = true;
    c.ecc_corr = combo & 1;
    run_exact(c);
  }
}

// The LFSR word over eight backgrounds, so seven taken LOOPs per pass, with
// a zero seed and a seed with bit 31 set, and held cycles around the loops.
TEST(ecc_lfsr_loops_and_holds) {
  for (uint32_t seed : {0x00000000u, 0x80000001u}) {
    Case c = base_case(kMarchCp, 0x3, 1);
    set_bgs(c, {kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr}, seed);
    c.ecc = true;
    GroupResult g = model_case(c);
    std::mt19937_64 rng(seed + 11);
    for (int k = 0; k < 60; ++k) c.hold_rel.insert(int64_t(rng() % uint64_t(g.end_max + 20)));
    Outcome o = run_case(c);
    check_exact(c, o);
    std::set<uint32_t> words;
    for (const Op& op : o.tb->rec[1]) words.insert(op.lfsr);
    require(words.size() == 8, fmt("seed %08x: %zu LFSR words on lane B", seed, words.size()));
  }
}

// A user program whose LOOP is taken inside a pass, after a PAUSE.
TEST(ecc_user_program) {
  Case c = base_case(kUser, 0xF, 2);
  set_bgs(c, {kLfsr, kChecker, kLfsr}, 0xC0FFEE11u);
  c.ucode = {elem(0, false, {"w0", "r0"}, true), elem(2, true, {"r0", "w1", "r1"}), pause_word(8),
             elem(1, false, {"r1", "w0"}), loop_word(), end_word()};
  c.ecc = true;
  c.ecc_corr = true;
  c.exact = false;
  Outcome o = run_case(c);
  GroupResult g = o.model;
  require(!o.tb->rec[0].empty() && !o.tb->rec[1].empty(), "no op on lanes A and B");
  for (int x = 0; x < 2; ++x)
    for (size_t i = 0; i < o.tb->rec[x].size() && i < g.ops[x].size(); ++i) {
      Op e = g.ops[x][i];
      e.cycle = o.tb->rec[x][i].cycle;
      check_ecc(c, e, o.tb->rec[x][i], x, i);
    }
  require(o.tb->stray_ecc.empty(), "lane_ecc without an op");
}

// Transparent ECC groups, with and without ECC_CORRECT: the check bits
// follow the pattern, so a true op and every prediction read carry zero.
TEST(ecc_transparent) {
  for (int combo = 0; combo < 4; ++combo) {
    Case c = tp_case(kMarchCp, 0xF, 1 + combo % 2);
    set_bgs(c, {kLfsr, kSolid, kChecker, kRowStripe, kColStripe, kLfsr}, 0xA5A50F0Fu + uint32_t(combo));
    for (auto& l : c.lanes) {
      l.topo.mirror = combo & 1;
      l.topo.scr_row = combo & 2;
    }
    c.ecc = true;
    c.ecc_corr = combo >= 2;
    run_exact(c);
  }
}

// An ECC group followed by a standard group on the same controller: the
// second start clears the qualifiers and the check bits.
TEST(ecc_then_standard_group) {
  Case c = base_case(kMarchCp, 0xF, 1);
  set_bgs(c, {kLfsr, kChecker}, 0x600DF00Du);
  c.ecc = true;
  c.ecc_corr = true;
  Outcome o = run_case(c);
  check_exact(c, o);
  Bench& tb = *o.tb;
  while (tb.cyc < tb.done_cycles[0] + 1) tb.step();
  tb.clear_records();
  Case plain = c;
  plain.ecc = false;
  plain.ecc_corr = false;
  Outcome again;
  again.model = model_case(plain);
  again.t = tb.cyc;
  again.s = again.t + kStartToPin;
  tb.start(kMarchCp, 0xF);
  while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
  again.tb = std::move(o.tb);
  check_exact(plain, again);
}

// ----------------------------------------------------------------------------
// Timing-margin sweep
// ----------------------------------------------------------------------------
// Settings of MARGIN[s], a different nibble for every step and shape.
void set_margin_table(Case& c, uint32_t seed) {
  for (int s = 0; s < 4; ++s) c.lanes[s].margin = (seed * uint32_t(2 * s + 1) + 0x5A3Cu * uint32_t(s)) & 0xFFFFu;
}

int popcount4(unsigned mask) { return int(mask & 1) + int((mask >> 1) & 1) + int((mask >> 2) & 1) + int((mask >> 3) & 1); }

// Section 10.3 cost of the built-in ROM read program on one lane, one read
// per word and an END in each pass.
int64_t rom_read_cost(int shape, int row_bits) {
  const int cb = kGeom[shape].col_bits;
  int64_t c = 0;
  if (kGeom[shape].spare_rows > 0) c += (int64_t(1) << ((kGeom[shape].spare_rows == 2 ? 1 : 0) + cb)) + 1;
  return c + (int64_t(1) << (row_bits + cb)) + 1;
}

// Section 25.5: the main END of step i (0 for the first set bit) of a lane
// whose first instruction starts in cycle s.
int64_t step_end_cycle(int64_t s, int64_t cost, int gap, int i) { return s + (i + 1) * cost + i * (gap - 1) - 1; }

// END markers of a lane, the step switches and the exit, against section 25.5.
void check_step_ends(const Bench& tb, int x, int64_t s, int64_t cost, unsigned mask, int gap) {
  const int steps = popcount4(mask);
  std::vector<int64_t> ends;
  for (const Marker& m : tb.mgn[x])
    if (m.end) ends.push_back(m.cycle);
  require(int(ends.size()) == steps, fmt("lane %s: %zu END markers for %d steps", kGeom[x].name, ends.size(), steps));
  for (int i = 0; i < steps; ++i) {
    const int64_t want = step_end_cycle(s, cost, gap, i);
    require(ends[i] == want, fmt("lane %s step END %d in %lld, section 25.5 gives %lld", kGeom[x].name, i,
                                 (long long)ends[i], (long long)want));
  }
  require(!tb.mgn[x].empty() && tb.mgn[x][0].set && !tb.mgn[x][0].end && tb.mgn[x][0].cycle == s - gap,
          fmt("lane %s: entry marker not in s - G", kGeom[x].name));
}

// MARGIN zero with any MARGIN[s] and MARGIN_GAP: no marker, step 0 on every
// slot and tag, and the cost of section 10.3.
TEST(margin_zero_unchanged) {
  std::mt19937_64 rng(0x3a5c);
  for (int prog : {int(kMarchCp), int(kRomRead), int(kTwoPort), int(kUser)}) {
    for (bool ecc : {false, true}) {
      Case c = base_case(prog, 0xF, 2);
      set_bgs(c, {kChecker, kLfsr}, uint32_t(rng()));
      if (prog == kUser) {
        c.ucode = {pause_word(9), elem(0, false, {"w0", "r0"}, true), wait_word(), elem(2, true, {"r0", "w1"}),
                   loop_word(), pause_word(8), end_word()};
        c.release_delay = {3, 0};
      }
      c.ecc = ecc;
      c.gap = 1 + int(rng() % 4);
      set_margin_table(c, uint32_t(rng()));
      Outcome o = run_case(c);
      check_exact(c, o);
      Bench& tb = *o.tb;
      for (int x = 0; x < 4; ++x) {
        require(tb.mgn[x].empty(), fmt("prog %d: lane %s shows a margin marker", prog, kGeom[x].name));
        for (const Tag& t : tb.tags[x]) require(t.step == 0, fmt("prog %d: tag step %d", prog, t.step));
        for (const Op& op : tb.rec[x]) require(op.step == 0, fmt("prog %d: lane step %d", prog, op.step));
      }
      if (prog == kMarchCp) {
        int64_t cmax = 0;
        for (int s = 0; s < 4; ++s) cmax = std::max(cmax, march_cp_cost(s, 2, 2));
        require(tb.done_cycles[0] == o.s + cmax - 1 + kDoneDelay - 1, "March C+ done moved");
      }
    }
  }
}

// Every step count with every gap: the END of every step, the entry marker
// and done by section 25.5.
TEST(margin_steps_and_gaps) {
  const unsigned masks[] = {0x1, 0x8, 0x3, 0x5, 0xA, 0x7, 0xB, 0xE, 0xF};
  for (unsigned mask : masks) {
    for (int gap = 1; gap <= 4; ++gap) {
      Case c = base_case(kMarchCp, 0xF, 1);
      c.lanes[2].topo.row_bits = 2;
      set_bgs(c, {kChecker, kLfsr}, 0x600D0000u + mask * 16 + uint32_t(gap));
      c.margin = mask;
      c.gap = gap;
      set_margin_table(c, 0x9E37u + mask);
      Outcome o = run_case(c);
      try {
        check_exact(c, o);
        const int steps = popcount4(mask);
        const int64_t s = o.s + gap;
        int64_t e_max = 0;
        for (int x = 0; x < 4; ++x) {
          const int64_t cost = march_cp_cost(x, c.lanes[x].topo.row_bits, 2);
          check_step_ends(*o.tb, x, s, cost, mask, gap);
          e_max = std::max(e_max, s + steps * cost + (steps - 1) * (gap - 1) - 1);
        }
        require(o.tb->done_cycles.size() == 1 && o.tb->done_cycles[0] == e_max + kDoneDelay - 1,
                fmt("done in %lld, expected e + 7 = %lld", (long long)o.tb->done_cycles[0],
                    (long long)(e_max + kDoneDelay - 1)));
      } catch (const Failure& f) {
        throw Failure{fmt("MARGIN %x gap %d: ", mask, gap) + f.msg};
      }
    }
  }
}

// The ROM read and two-port programs and an ECC group follow the same
// formula with their own cost.
TEST(margin_rom_two_port_ecc) {
  {
    Case c = base_case(kRomRead, 0xF, 2);
    set_bgs(c, {kChecker, kLfsr}, 17);
    c.margin = 0x6;
    c.gap = 3;
    set_margin_table(c, 0x1234u);
    Outcome o = run_case(c);
    check_exact(c, o);
    for (int x = 0; x < 4; ++x) check_step_ends(*o.tb, x, o.s + c.gap, rom_read_cost(x, 2), c.margin, c.gap);
  }
  {
    Case c = base_case(kTwoPort, 0xF, 1);
    c.margin = 0x9;
    c.gap = 2;
    set_margin_table(c, 0xBEEFu);
    Outcome o = run_case(c);
    check_exact(c, o);
    for (int x = 0; x < 4; ++x) check_step_ends(*o.tb, x, o.s + c.gap, two_port_cost(x, 1), c.margin, c.gap);
    const int64_t words = int64_t(1) << (1 + kGeom[2].col_bits);
    require(count_pairs(o.tb->rec[2]) == 2 * 8 * (words - 1), "concurrent reads of two steps");
  }
  for (bool corr : {false, true}) {
    Case c = base_case(kMarchCp, 0xF, 1);
    set_bgs(c, {kLfsr, kChecker, kLfsr}, corr ? 0u : 0x80000001u);
    c.ecc = true;
    c.ecc_corr = corr;
    c.margin = 0xD;
    c.gap = 4;
    set_margin_table(c, 0x0F1Eu);
    Outcome o = run_case(c);
    check_exact(c, o);
    for (int x = 0; x < 4; ++x) check_step_ends(*o.tb, x, o.s + c.gap, march_cp_cost(x, 1, 3), c.margin, c.gap);
  }
}

// The step of every operation on the lane bus and in its tag.
TEST(margin_tag_steps) {
  Case c = base_case(kMarchCp, 0xF, 1);
  set_bgs(c, {kColStripe, kLfsr}, 5);
  c.margin = 0xA;
  c.gap = 2;
  set_margin_table(c, 0x4321u);
  Outcome o = run_case(c);
  check_exact(c, o);
  for (int x = 0; x < 4; ++x) {
    const auto& tags = o.tb->tags[x];
    const size_t per_step = tags.size() / 2;
    require(tags.size() == 2 * per_step && per_step > 0, fmt("lane %s: %zu tags", kGeom[x].name, tags.size()));
    for (size_t i = 0; i < tags.size(); ++i) {
      const int want = i < per_step ? 1 : 3;
      require(tags[i].step == want, fmt("lane %s tag %zu: step %d expected %d", kGeom[x].name, i, tags[i].step, want));
    }
    const auto& m = o.tb->mgn[x];
    require(m.size() == 3 && m[0].step == 1 && m[1].step == 1 && m[2].step == 3 && m[2].exit,
            fmt("lane %s: marker steps", kGeom[x].name));
    require(m[0].value == int((c.lanes[x].margin >> 4) & 0xF) && m[1].value == int((c.lanes[x].margin >> 12) & 0xF),
            fmt("lane %s: marker settings", kGeom[x].name));
  }
}

// Holds and software holds inside the entry gap and the step gaps, and at
// random through a run. A freeze only adds idle cycles, so every change is
// still followed by G idle cycles or more.
TEST(margin_holds_in_gaps) {
  for (int gap : {2, 4}) {
    Case ref = base_case(kMarchCp, 0xF, 1);
    set_bgs(ref, {kChecker, kLfsr}, 0x77u);
    ref.margin = 0x7;
    ref.gap = gap;
    set_margin_table(ref, 0xA5A5u);
    const GroupResult g = model_case(ref);
    // a marker at pin offset p is on the bus in cycle t + 6 + p, and a hold
    // in cycle h freezes the bus in h + 1
    auto rel = [](int64_t pin) { return pin + kStartToPin - 2; };
    std::vector<std::set<int64_t>> holds;
    for (int64_t d = -1; d < gap; ++d) holds.push_back({rel(d)});
    holds.push_back({0, 1, 2, 3, 4, 5, 6, 7});
    for (int x = 0; x < 4; ++x) {
      const int64_t end = g.step_ends[x][0];
      for (int64_t d = -1; d < gap; ++d) holds.push_back({rel(end + d)});
      holds.push_back({rel(end), rel(end) + 1, rel(end) + 2, rel(end) + 3, rel(end) + 4});
      holds.push_back({rel(g.step_ends[x][1] + 1), rel(g.step_ends[x][1] + 1) + 2});
    }
    std::mt19937_64 rng(uint64_t(gap) * 31);
    for (int run = 0; run < 3; ++run) {
      std::set<int64_t> h;
      for (int k = 0; k < 80; ++k) h.insert(int64_t(rng() % uint64_t(g.end_max + 20)));
      holds.push_back(h);
    }
    for (size_t i = 0; i < holds.size(); ++i) {
      Case c = ref;
      if (i % 3 == 2) {
        c.sw_hold_rel = holds[i];
      } else {
        c.hold_rel = holds[i];
      }
      Outcome o = run_case(c);
      try {
        check_exact(c, o);
        for (int x = 0; x < 4; ++x) {
          for (const Marker& m : o.tb->mgn[x]) {
            if (!m.set) continue;
            for (const Op& op : o.tb->rec[x])
              require(op.cycle <= m.cycle || op.cycle >= m.cycle + gap,
                      fmt("lane %s: op in %lld within the gap of the change in %lld", kGeom[x].name,
                          (long long)op.cycle, (long long)m.cycle));
          }
        }
      } catch (const Failure& f) {
        throw Failure{fmt("gap %d hold set %zu: ", gap, i) + f.msg};
      }
    }
  }
}

// An abort in the entry gap or a step gap discards the markers behind it
// like any other slot, and the controller is clean for the next group.
TEST(margin_abort_in_gaps) {
  Case c = base_case(kMarchCp, 0xF, 1);
  set_bgs(c, {kChecker, kSolid}, 9);
  c.margin = 0x5;
  c.gap = 4;
  set_margin_table(c, 0x3C3Cu);
  const GroupResult g = model_case(c);
  std::vector<int64_t> points = {4, 5, 6, 7, 8, 9, 10};
  for (int x = 0; x < 4; ++x)
    for (int64_t d = 0; d < 5; ++d) points.push_back(g.step_ends[x][0] + kStartToPin - 1 + d);
  for (int64_t at : points) {
    Case k = c;
    k.abort_rel = at;
    Outcome o = run_case(k);
    Bench& tb = *o.tb;
    const int64_t a = o.t + at;
    const std::string what = fmt("abort at %lld: ", (long long)at);
    try {
      for (int x = 0; x < 4; ++x) {
        std::vector<Op> exp;
        for (const Op& m : o.model.ops[x])
          if (o.s + m.cycle <= a + 1) exp.push_back(m);
        require(tb.rec[x].size() == exp.size(), fmt("lane %s has %zu ops, expected %zu", kGeom[x].name,
                                                    tb.rec[x].size(), exp.size()));
        for (size_t i = 0; i < exp.size(); ++i) {
          exp[i].cycle += o.s;
          check_op(k.lanes[x], exp[i], tb.rec[x][i], x, i);
        }
        std::vector<Marker> want;
        for (Marker m : o.model.markers[x]) {
          m.cycle += o.s;
          if (m.cycle <= a + 1) want.push_back(m);
        }
        check_markers(tb.mgn[x], want, x);
      }
      require(tb.done_cycles.empty(), "done pulse after abort");
      require(!tb.busy_at[a + 1], "busy after abort");
    } catch (const Failure& f) {
      throw Failure{what + f.msg};
    }
    // a plain group and a sweep run exactly after the abort
    for (unsigned mask : {0x0u, 0xCu}) {
      tb.clear_records();
      tb.abort_cycle = -1;
      Case next = c;
      next.margin = mask;
      next.gap = 3;
      Outcome again;
      again.model = model_case(next);
      again.t = tb.cyc;
      again.s = again.t + kStartToPin;
      tb.set_margin(next.margin, next.gap, next.lanes);
      tb.start(kMarchCp, 0xF);
      while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
      again.tb = std::move(o.tb);
      try {
        check_exact(next, again);
      } catch (const Failure& f) {
        throw Failure{what + fmt("next group with MARGIN %x: ", mask) + f.msg};
      }
      o.tb = std::move(again.tb);
    }
  }
}

// A held controller aborts at once, also inside a gap.
TEST(margin_abort_while_held_in_gap) {
  Case c = base_case(kMarchCp, 0x4, 1);
  c.margin = 0x3;
  c.gap = 4;
  const GroupResult g = model_case(c);
  const int64_t end = g.step_ends[2][0] + kStartToPin - 1;  // END slot on the bus, from t
  for (int64_t k = end; k < end + 12; ++k) c.hold_rel.insert(k);
  c.abort_rel = end + 6;
  Outcome o = run_case(c);
  Bench& tb = *o.tb;
  for (const Op& op : tb.rec[2]) require(op.cycle <= o.t + end, "op after the hold");
  require(tb.mgn[2].size() == 2 && tb.mgn[2][1].cycle == o.t + end + 1 && tb.mgn[2][1].end,
          fmt("%zu markers, the step END must reach the pins before the hold", tb.mgn[2].size()));
  require(tb.done_cycles.empty(), "done pulse after abort");
  require(!tb.busy_at[o.t + end + 7], "busy after abort");
}

// A user program that starts with a PAUSE of c cycles has its first
// operation of every step G + c cycles after the change.
TEST(margin_user_leading_pause) {
  const uint32_t pause = 13;
  for (int gap : {1, 3, 4}) {
    Case plain = base_case(kUser, 0xF, 1);
    set_bgs(plain, {kChecker, kLfsr}, 0x51u);
    plain.ucode = {pause_word(pause), elem(0, false, {"w0", "r0"}, true), elem(1, true, {"r0", "w1", "r1"}),
                   loop_word(), pause_word(8), end_word()};
    const GroupResult one = model_case(plain);
    require_fetch_window(one, plain.lane_en);
    Case c = plain;
    c.margin = 0xB;
    c.gap = gap;
    set_margin_table(c, 0x7E57u);
    Outcome o = run_case(c);
    try {
      check_exact(c, o);
      const int steps = popcount4(c.margin);
      const int64_t s = o.s + gap;
      for (int x = 0; x < 4; ++x) {
        // the cost of one step is that of the program without a sweep
        const int64_t cost = one.end_t[x] + 1;
        check_step_ends(*o.tb, x, s, cost, c.margin, gap);
        int changes = 0;
        for (const Marker& m : o.tb->mgn[x]) {
          if (!m.set) continue;
          changes++;
          const Op* next = nullptr;
          for (const Op& op : o.tb->rec[x])
            if (op.cycle > m.cycle) {
              next = &op;
              break;
            }
          require(next && next->cycle == m.cycle + gap + int64_t(pause),
                  fmt("lane %s: first op after the change in %lld is in %lld, expected G + c later", kGeom[x].name,
                      (long long)m.cycle, (long long)(next ? next->cycle : -1)));
        }
        require(changes == steps, fmt("lane %s: %d changes", kGeom[x].name, changes));
        require(o.tb->mgn[x].back().cycle == s + steps * cost + (steps - 1) * (gap - 1) - 1, "exit cycle");
      }
    } catch (const Failure& f) {
      throw Failure{fmt("gap %d: ", gap) + f.msg};
    }
  }
}

// WAIT in every step, with lanes that reach it apart, and random user
// programs with several steps.
TEST(margin_user_wait_and_random) {
  Case w = base_case(kUser, 0x3, 1);
  w.lanes[0].topo.row_bits = 3;
  w.ucode = {elem(0, false, {"w0", "r0"}), wait_word(), elem(1, false, {"r0", "w1"}), pause_word(8), end_word()};
  w.margin = 0x6;
  w.gap = 3;
  set_margin_table(w, 0x2468u);
  w.release_delay = {2, 7, 0, 11};
  Outcome o = run_case(w);
  check_exact(w, o);
  // lanes A and B wait in the spare and the main pass of each of two steps
  require(o.model.paused_rise.size() == 4, fmt("%zu pauses, expected 4", o.model.paused_rise.size()));

  std::mt19937_64 rng(0x5eed25);
  const char* names[4] = {"r0", "r1", "w0", "w1"};
  for (int prog = 0; prog < 12; ++prog) {
    Case c = base_case(kUser, 0xF, 1 + int(rng() % 2));
    set_bgs(c, {kLfsr, kChecker}, uint32_t(rng()));
    c.ucode.push_back(pause_word(7 + uint32_t(rng() % 5)));
    const int len = 2 + int(rng() % 6);
    for (int k = 0; k < len; ++k) {
      std::vector<std::string> ops;
      const int n = 2 + int(rng() % 5);
      for (int i = 0; i < n; ++i) ops.push_back(names[rng() % 4]);
      c.ucode.push_back(elem(int(rng() % 4), rng() & 1, ops, k == 0, rng() % 3 == 0, rng() & 1));
      if (rng() % 3 == 0) c.ucode.push_back(pause_word(7 + uint32_t(rng() % 9)));
    }
    c.ucode.push_back(loop_word());
    c.ucode.push_back(pause_word(8));
    c.ucode.push_back(end_word());
    c.margin = 1 + unsigned(rng() % 15);
    c.gap = 1 + int(rng() % 4);
    set_margin_table(c, uint32_t(rng()));
    require_fetch_window(model_case(c), c.lane_en);
    try {
      run_exact(c);
    } catch (const Failure& f) {
      throw Failure{fmt("program %d, MARGIN %x gap %d: ", prog, c.margin, c.gap) + f.msg};
    }
  }
}

// Lane subsets, so a sweep of one lane and of lanes that switch apart.
TEST(margin_lane_subsets) {
  for (unsigned en : {0x1u, 0x2u, 0x4u, 0x8u, 0x5u, 0xAu}) {
    Case c = base_case(kMarchCp, en, 1);
    set_bgs(c, {kRowStripe}, 3);
    c.margin = 0xC;
    c.gap = 1;
    set_margin_table(c, en * 0x1111u);
    run_exact(c);
  }
}

// done waits while a member collar owns its margin pins. A collar that
// hands back in e + G - 1 leaves done in e + 7, a longer one moves it.
TEST(margin_done_waits_for_busy) {
  Case c = base_case(kMarchCp, 0xF, 1);
  c.margin = 0x3;
  c.gap = 4;
  const GroupResult g = model_case(c);
  const int64_t e = g.end_max + kStartToPin;  // pin offset of e from the start cycle
  for (int64_t until : {e + c.gap - 1, e + 6, e + 7, e + 8, e + 30}) {
    Case k = c;
    k.busy_from_rel = kStartToPin;
    k.busy_until_rel = until;
    Outcome o = run_case(k);
    check_exact(k, o);
    const int64_t due = o.t + e + kDoneDelay - 1;
    const int64_t want = o.t + until >= due ? o.t + until + 1 : due;
    require(o.tb->done_cycles.size() == 1 && o.tb->done_cycles[0] == want,
            fmt("mgn_busy until %lld: done in %lld, expected %lld", (long long)(o.t + until),
                (long long)o.tb->done_cycles[0], (long long)want));
  }
}

// A sweep and a plain group back to back on one controller, both orders.
TEST(margin_and_plain_back_to_back) {
  for (bool sweep_first : {true, false}) {
    Case first = base_case(kMarchCp, 0xF, 1);
    Case second = base_case(kMarchCp, 0xF, 1);
    set_bgs(first, {kLfsr, kChecker}, 99);
    set_bgs(second, {kLfsr, kSolid}, 98);
    (sweep_first ? first : second).margin = 0xE;
    (sweep_first ? first : second).gap = 2;
    set_margin_table(first, 0x1357u);
    set_margin_table(second, 0x2468u);
    Outcome o = run_case(first);
    check_exact(first, o);
    Bench& tb = *o.tb;
    while (tb.cyc < tb.done_cycles[0] + 1) tb.step();
    tb.clear_records();
    tb.set_cfg(second.lanes);
    tb.set_margin(second.margin, second.gap, second.lanes);
    Outcome again;
    again.model = model_case(second);
    again.t = tb.cyc;
    again.s = again.t + kStartToPin;
    tb.start(kMarchCp, 0xF);
    while (tb.cyc < again.s + again.model.end_max + 40) tb.step();
    again.tb = std::move(o.tb);
    check_exact(second, again);
  }
}

// ----------------------------------------------------------------------------
// Runner
// ----------------------------------------------------------------------------
// Each test runs in a child process, so an assertion that stops the
// simulation fails that test alone.
int main(int argc, char** argv) {
  // plain names or --test NAME select tests, --list prints the names, and
  // the options of the top-level runner (--seed N, --trace FILE) are ignored
  std::vector<std::string> only;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--list") {
      for (auto& t : registry()) printf("%s\n", t.first.c_str());
      return 0;
    }
    if (arg == "--test" && k + 1 < argc) {
      only.push_back(argv[++k]);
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
