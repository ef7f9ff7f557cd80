// ============================================================================
// collar_bench.h : per-shape collar bench, included once per shape
// ============================================================================
#include <verilated.h>

#include <algorithm>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_collar_top.h"
#include "coverage_dump.h"
#include "collar_tests.h"

#if !defined(KIND_SRAM) && !defined(KIND_RF) && !defined(KIND_ROM)
#error "define KIND_SRAM, KIND_RF or KIND_ROM"
#endif

#ifndef PORT
#error "define PORT(name) to the prefixed port of the shape"
#endif

namespace BENCH_NS {

#ifndef KIND_SRAM
#define MACRO_W    DATA_W
#define SPARE_IO   0
#define SPARE_ROWS 0
#define COL_BITS   0
#endif

static constexpr int kNumCtrl  = 4;
static constexpr int kLfsrW    = 32;
static constexpr int kFailDly  = 3;
static constexpr int kWords    = 1 << ADDR_W;
static constexpr bool kPassMain = true;
// signature steps per transparent read, one per 64 data bits
static constexpr int kSigSteps = (DATA_W + 63) / 64;
static constexpr uint64_t kMisrPoly = 0x1b;
// code words per macro word, 72 data bits hold one and 144 hold two
#ifdef KIND_SRAM
static constexpr int kEccWords = (DATA_W == 72) ? 1 : ((DATA_W == 144) ? 2 : 0);
#else
static constexpr int kEccWords = 0;
#endif
static constexpr int kCodeW = 72;
static constexpr int kEccEntries = 4;
static constexpr uint32_t kCountMax = 0xffff;
static constexpr int kMarginMask = 0xf;
static constexpr int kGapReset = 4;
static constexpr int kMarginCountMax = 7;

// ============================================================================
// Bit vectors
// ============================================================================
struct Word {
  uint64_t w[3] = {0, 0, 0};

  bool get(int b) const { return (w[b >> 6] >> (b & 63)) & 1; }
  void set(int b, bool v) {
    if (v) {
      w[b >> 6] |= 1ull << (b & 63);
    } else {
      w[b >> 6] &= ~(1ull << (b & 63));
    }
  }
  Word operator^(const Word& o) const {
    Word r;
    for (int i = 0; i < 3; i++) r.w[i] = w[i] ^ o.w[i];
    return r;
  }
  Word operator&(const Word& o) const {
    Word r;
    for (int i = 0; i < 3; i++) r.w[i] = w[i] & o.w[i];
    return r;
  }
  Word operator|(const Word& o) const {
    Word r;
    for (int i = 0; i < 3; i++) r.w[i] = w[i] | o.w[i];
    return r;
  }
  Word operator~() const {
    Word r;
    for (int i = 0; i < 3; i++) r.w[i] = ~w[i];
    return r;
  }
  bool operator==(const Word& o) const {
    return w[0] == o.w[0] && w[1] == o.w[1] && w[2] == o.w[2];
  }
  bool operator!=(const Word& o) const { return !(*this == o); }
  bool any() const { return (w[0] | w[1] | w[2]) != 0; }
  bool any_in(int lo, int hi) const {
    for (int b = lo; b < hi; b++)
      if (get(b)) return true;
    return false;
  }
  std::string hex() const {
    char buf[64];
    snprintf(buf, sizeof buf, "%016llx_%016llx_%016llx", (unsigned long long)w[2],
             (unsigned long long)w[1], (unsigned long long)w[0]);
    return buf;
  }
};

static Word span(int lo, int hi) {
  Word r;
  for (int b = lo; b < hi; b++) r.set(b, true);
  return r;
}

static Word random_word(std::mt19937_64& rng, int width) {
  Word r;
  for (int i = 0; i < 3; i++) r.w[i] = rng();
  return r & span(0, width);
}

// ============================================================================
// Port access
// ============================================================================
template <typename T>
static void put(T& sig, const Word& v, int width) {
  sig = static_cast<T>(v.w[0] & (width >= 64 ? ~0ull : (1ull << width) - 1));
}

template <std::size_t N>
static void put(VlWide<N>& sig, const Word& v, int width) {
  for (std::size_t i = 0; i < N; i++) {
    uint32_t x = static_cast<uint32_t>(v.w[i / 2] >> (32 * (i % 2)));
    int left = width - 32 * static_cast<int>(i);
    if (left < 32) x &= (1u << left) - 1;
    sig[i] = x;
  }
}

template <typename T>
static Word take(const T& sig) {
  Word v;
  v.w[0] = static_cast<uint64_t>(sig);
  return v;
}

template <std::size_t N>
static Word take(const VlWide<N>& sig) {
  Word v;
  for (std::size_t i = 0; i < N; i++)
    v.w[i / 2] |= static_cast<uint64_t>(sig[i]) << (32 * (i % 2));
  return v;
}

// ============================================================================
// Stimulus
// ============================================================================
struct LaneOp {
  bool valid = false;
  bool we = false;
  bool spare = false;
  uint32_t addr = 0;
  bool lfsr_sel = false;
  bool x_even = false;
  bool x_odd = false;
  uint32_t lfsr = 0;
  // concurrent read of the register file lane
  bool rd_en = false;
  uint32_t rd_addr = 0;
  bool rd_x_even = false;
  bool rd_x_odd = false;
  // transparent test
  bool tp = false;
  bool sig_load = false;
  bool sig_check = false;
  // ECC-aware test, check bits of code word w at 8w+7:8w
  bool ecc = false;
  bool ecc_corr = false;
  uint32_t chk = 0;
  // margin markers, on idle slots only
  bool mgn_set = false;
  bool mgn_exit = false;
  bool mgn_end = false;
  uint32_t mgn_value = 0;
  uint32_t mgn_step = 0;
};

struct FuncReq {
  bool ce = false;  // SRAM and ROM
  bool we = false;  // SRAM
  bool wen = false; // RF
  bool ren = false; // RF
  uint32_t addr = 0;
  uint32_t raddr = 0;
  Word wmask;
  Word wdata;
};

struct Repair {
  uint32_t row_en = 0;
  uint32_t row[4] = {0, 0, 0, 0};
  uint32_t col_en = 0;
  uint32_t col[4] = {0, 0, 0, 0};
  bool operator==(const Repair& o) const {
    for (int k = 0; k < 4; k++)
      if (row[k] != o.row[k] || col[k] != o.col[k]) return false;
    return row_en == o.row_en && col_en == o.col_en;
  }
};

struct Stim {
  bool rst_n = true;
  bool test_sel = false;
  int ctrl_sel = 0;
  bool repair_ready = true;
  bool scan_mode = false;
  int scan_iso_mode = 0;
  bool clear_fail = false;
  LaneOp lane[kNumCtrl];
  FuncReq func;
  bool repair_load = false;
  Repair repair;
  bool ra_clear = false;
  // margin pins
  uint32_t func_margin = 0;
  uint32_t margin_gap = kGapReset;
  // signature register of the ROM, which follows test_sel
  uint32_t lanes_end = 0;
  bool abort = false;
  bool misr_clear = false;
  bool sweep = false;
  uint64_t exp_sig = 0;
};

// data code of the lane bus, bit b = (lfsr_sel & lfsr[b % 32]) ^ (b odd ? x_odd : x_even)
static Word expand(const LaneOp& op, int width) {
  Word d;
  for (int b = 0; b < width; b++) {
    bool lfsr_bit = op.lfsr_sel && ((op.lfsr >> (b % kLfsrW)) & 1);
    d.set(b, lfsr_bit ^ ((b & 1) ? op.x_odd : op.x_even));
  }
  return d;
}

// expected word of the concurrent read, which shares lfsr_sel and lfsr
static Word expand_read(const LaneOp& op, int width) {
  LaneOp code = op;
  code.x_even = op.rd_x_even;
  code.x_odd = op.rd_x_odd;
  return expand(code, width);
}

// ============================================================================
// ECC code words
// ============================================================================
// Data columns 0 to 63 of the parity-check matrix as printed in the code
// table of the interface specification. Check column 64+i is 1 << i.
static const char kEccDataColumns[] =
    "07 0b 0d 0e 13 15 16 19  1a 1c 23 25 26 29 2a 2c "
    "31 32 34 38 43 45 46 49  4a 4c 51 52 54 58 61 62 "
    "64 68 70 83 85 86 89 8a  8c 91 92 94 98 a1 a2 a4 "
    "a8 b0 c1 c2 c4 c8 d0 e0  1f 3e 7c f8 f1 e3 c7 8f";

static const std::vector<uint8_t>& ecc_columns() {
  static std::vector<uint8_t> cols;
  if (cols.empty()) {
    std::istringstream in(kEccDataColumns);
    unsigned v;
    while (in >> std::hex >> v) cols.push_back(static_cast<uint8_t>(v));
    for (int i = 0; i < 8; i++) cols.push_back(static_cast<uint8_t>(1u << i));
  }
  return cols;
}

// syndrome of code word cw of a macro word
static uint8_t ecc_syndrome(const Word& v, int cw) {
  uint8_t s = 0;
  for (int j = 0; j < kCodeW; j++)
    if (v.get(kCodeW * cw + j)) s ^= ecc_columns()[j];
  return s;
}

// check bits of the data bits of code word cw
static uint8_t ecc_check_bits(const Word& v, int cw) {
  uint8_t s = 0;
  for (int j = 0; j < 64; j++)
    if (v.get(kCodeW * cw + j)) s ^= ecc_columns()[j];
  return s;
}

// bit of the code word whose column equals the syndrome, -1 when none
static int ecc_column(uint8_t syndrome) {
  for (int j = 0; j < kCodeW; j++)
    if (ecc_columns()[j] == syndrome) return j;
  return -1;
}

// classes of the interface specification
static constexpr int kClean = 0;
static constexpr int kCorrectable = 1;
static constexpr int kUncorrectable = 2;

static int class_by_syndrome(uint8_t syndrome) {
  if (syndrome == 0) return kClean;
  return ecc_column(syndrome) >= 0 ? kCorrectable : kUncorrectable;
}

static int class_by_bits(const Word& diff, int cw) {
  int n = 0;
  for (int j = 0; j < kCodeW; j++) n += diff.get(kCodeW * cw + j);
  return n == 0 ? kClean : (n == 1 ? kCorrectable : kUncorrectable);
}

// replaces the check bits of every code word with the encoding of its data
static Word encode_word(Word v) {
  for (int w = 0; w < kEccWords; w++) {
    uint8_t chk = ecc_check_bits(v, w);
    for (int i = 0; i < 8; i++) v.set(kCodeW * w + 64 + i, (chk >> i) & 1);
  }
  return v;
}

// written or expected word of an operation, with the check bits of an ECC
// operation in the top byte of each code word
static Word lane_word(const LaneOp& op, int width) {
  Word d = expand(op, width);
  if (op.ecc)
    for (int w = 0; w < kEccWords; w++)
      for (int i = 0; i < 8; i++) d.set(kCodeW * w + 64 + i, (op.chk >> (8 * w + i)) & 1);
  return d;
}

// an ECC operation with the check bits of its data code
static LaneOp ecc_op(LaneOp op, bool corr) {
  op.ecc = true;
  op.ecc_corr = corr;
  op.chk = 0;
  Word d = expand(op, MACRO_W);
  for (int w = 0; w < kEccWords; w++) op.chk |= static_cast<uint32_t>(ecc_check_bits(d, w)) << (8 * w);
  return op;
}

static LaneOp random_lane(std::mt19937_64& rng, bool spare_allowed) {
  LaneOp op;
  op.valid = rng() & 1;
  op.we = rng() & 1;
  op.spare = spare_allowed && (rng() % 4 == 0);
  op.addr = rng() % kWords;
  op.lfsr_sel = rng() & 1;
  op.x_even = rng() & 1;
  op.x_odd = rng() & 1;
  op.lfsr = static_cast<uint32_t>(rng());
  return op;
}

static FuncReq random_func(std::mt19937_64& rng, uint32_t addr_span) {
  FuncReq f;
  f.ce = rng() & 1;
  f.we = rng() & 1;
  f.wen = rng() & 1;
  f.ren = rng() & 1;
  f.addr = rng() % addr_span;
  f.raddr = rng() % addr_span;
  f.wmask = random_word(rng, DATA_W);
  f.wdata = random_word(rng, DATA_W);
  return f;
}

// functional read and write of the request, by collar kind
static bool func_read(const FuncReq& f) {
#ifdef KIND_RF
  return f.ren;
#elif defined(KIND_SRAM)
  return f.ce && !f.we;
#else
  return f.ce;
#endif
}

static bool func_write(const FuncReq& f) {
#ifdef KIND_RF
  return f.wen;
#elif defined(KIND_SRAM)
  return f.ce && f.we;
#else
  (void)f;
  return false;
#endif
}

// scan isolation modes
static constexpr int kIsoBlackBox = 0;
static constexpr int kIsoTransparent = 1;
static constexpr int kIsoFakeWord = 2;

// ============================================================================
// Macro models
// ============================================================================
struct Stuck {
  bool spare_row;
  uint32_t word;
  int cell;
  bool value;
};

#ifdef KIND_SRAM
// Single-port SRAM with spare rows, spare I/O columns and parallel repair.
struct Macro {
  std::vector<Word> main_cells = std::vector<Word>(kWords);
  std::vector<Word> spare_cells = std::vector<Word>(SPARE_ROWS << COL_BITS);
  std::vector<Stuck> stuck;
  Word rdata;

  int cell_of(int b, const Repair& rep) const {
    if (b >= DATA_W) return b;
    for (int k = 0; k < SPARE_IO; k++)
      if (((rep.col_en >> k) & 1) && rep.col[k] == static_cast<uint32_t>(b)) return DATA_W + k;
    return b;
  }

  void locate(bool spare, uint32_t addr, const Repair& rep, bool& in_spare, uint32_t& word) const {
    uint32_t col = addr & ((1u << COL_BITS) - 1);
    uint32_t row = addr >> COL_BITS;
    if (spare) {
      in_spare = true;
      word = (SPARE_ROWS > 1 ? (row & 1) : 0) * (1u << COL_BITS) + col;
      return;
    }
    for (int k = 0; k < SPARE_ROWS; k++) {
      if (((rep.row_en >> k) & 1) && rep.row[k] == row) {
        in_spare = true;
        word = k * (1u << COL_BITS) + col;
        return;
      }
    }
    in_spare = false;
    word = addr;
  }

  bool cell_value(bool in_spare, uint32_t word, int cell) const {
    for (const Stuck& s : stuck)
      if (s.spare_row == in_spare && s.word == word && s.cell == cell) return s.value;
    return (in_spare ? spare_cells[word] : main_cells[word]).get(cell);
  }

  void edge(bool ce, bool we, bool spare, uint32_t addr, const Word& wmask, const Word& wdata,
            const Repair& rep) {
    if (!ce) return;
    bool in_spare;
    uint32_t word;
    locate(spare, addr, rep, in_spare, word);
    Word& cells = in_spare ? spare_cells[word] : main_cells[word];
    if (we) {
      for (int b = MACRO_W - 1; b >= 0; b--)
        if (wmask.get(b)) cells.set(cell_of(b, rep), wdata.get(b));
    } else {
      for (int b = 0; b < MACRO_W; b++) rdata.set(b, cell_value(in_spare, word, cell_of(b, rep)));
    }
  }
};
#endif

#ifdef KIND_RF
// 1R1W register file. A read and a write of one word in one cycle return old data.
struct Macro {
  std::vector<Word> cells = std::vector<Word>(kWords);
  std::vector<Stuck> stuck;
  Word rdata;

  void edge(bool wen, uint32_t waddr, const Word& wmask, const Word& wdata, bool ren,
            uint32_t raddr) {
    if (ren) {
      rdata = cells[raddr];
      for (const Stuck& s : stuck)
        if (s.word == raddr) rdata.set(s.cell, s.value);
    }
    if (wen) {
      for (int b = 0; b < DATA_W; b++)
        if (wmask.get(b)) cells[waddr].set(b, wdata.get(b));
    }
  }
};
#endif

#ifdef KIND_ROM
// A weak cell reads flipped while the margin pins carry weak_margin.
struct Macro {
  std::vector<Word> cells = std::vector<Word>(kWords);
  std::vector<Stuck> stuck;
  Word rdata;
  int weak_margin = -1;
  uint32_t weak_word = 0;
  int weak_bit = 0;

  void edge(bool ce, uint32_t addr, uint32_t margin) {
    if (!ce) return;
    rdata = cells[addr];
    if (static_cast<int>(margin) == weak_margin && addr == weak_word)
      rdata.set(weak_bit, !rdata.get(weak_bit));
  }
};
#endif

// ============================================================================
// Bench
// ============================================================================
struct Result {
  Word vec;
  uint32_t addr = 0;
  bool spare = false;
};

template <typename A, typename B, typename C, typename D, typename E, typename F>
static void zero_margin(A& set, B& exit, C& end, D& value, E& step, F& gap) {
  set = 0;
  exit = 0;
  end = 0;
  value = 0;
  step = 0;
  gap = kGapReset;
}

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng(seed) {
    ctx.reset(new VerilatedContext);
    ctx->randReset(2);
    ctx->randSeed(static_cast<int>(seed & 0x7fffffff));
    ctx->errorLimit(1 << 30);
    ctx->assertOn(true);
    dut.reset(new Vtb_collar_top{ctx.get()});
    dut->clk = 0;
    // Every bench instantiates the register file collar. Its random inputs
    // would pair reads with writes that never come, so the read enables
    // start low and only the shape C bench drives them.
    dut->c_s_lane_rd_en = 0;
    // The same holds for the transparent flags and the signature markers of
    // every collar, which only the bench of their shape drives.
    dut->a_s_lane_tp = 0;
    dut->a_s_lane_sig_load = 0;
    dut->a_s_lane_sig_check = 0;
    dut->b_s_lane_tp = 0;
    dut->b_s_lane_sig_load = 0;
    dut->b_s_lane_sig_check = 0;
    dut->c_s_lane_tp = 0;
    dut->c_s_lane_sig_load = 0;
    dut->c_s_lane_sig_check = 0;
    // ECC operations and the table clear likewise
    dut->a_s_lane_ecc = 0;
    dut->a_s_lane_ecc_corr = 0;
    dut->a_s_lane_chk = 0;
    dut->a_ra_clear = 0;
    dut->b_s_lane_ecc = 0;
    dut->b_s_lane_ecc_corr = 0;
    dut->b_s_lane_chk = 0;
    dut->b_ra_clear = 0;
    // margin markers and the signature register likewise
    zero_margin(dut->a_s_lane_mgn_set, dut->a_s_lane_mgn_exit, dut->a_s_lane_mgn_end,
                dut->a_s_lane_mgn_value, dut->a_s_lane_mgn_step, dut->a_cfg_margin_gap);
    zero_margin(dut->b_s_lane_mgn_set, dut->b_s_lane_mgn_exit, dut->b_s_lane_mgn_end,
                dut->b_s_lane_mgn_value, dut->b_s_lane_mgn_step, dut->b_cfg_margin_gap);
    zero_margin(dut->c_s_lane_mgn_set, dut->c_s_lane_mgn_exit, dut->c_s_lane_mgn_end,
                dut->c_s_lane_mgn_value, dut->c_s_lane_mgn_step, dut->c_cfg_margin_gap);
    zero_margin(dut->d_s_lane_mgn_set, dut->d_s_lane_mgn_exit, dut->d_s_lane_mgn_end,
                dut->d_s_lane_mgn_value, dut->d_s_lane_mgn_step, dut->d_cfg_margin_gap);
    dut->d_misr_test_sel = 0;
    dut->d_lanes_end = 0;
    dut->d_abort = 0;
    dut->d_misr_clear_fail = 0;
    dut->d_sweep = 0;
#ifdef KIND_ROM
    for (auto& w : macro.cells) w = random_word(rng, DATA_W);
#endif
  }

  ~Bench() {
    dut->final();
    smb_write_coverage(ctx.get());
  }

  std::mt19937_64 rng;
  Macro macro;

  // statistics of the current test
  uint64_t cycles = 0;
  uint64_t test_reads = 0;
  uint64_t test_writes = 0;
  uint64_t func_ops = 0;
  uint64_t dyn_fails = 0;
  uint64_t results = 0;
  uint64_t scan_cycles = 0;
  uint64_t scan_func_reqs = 0;
  uint64_t scan_test_reads = 0;
  uint64_t scan_rdata_checks = 0;
  uint64_t fake_word_reads = 0;
  uint64_t pair_reads = 0;
  uint64_t other_lane_pairs = 0;
  uint64_t tp_reads = 0;
  uint64_t tp_writes = 0;
  uint64_t tp_bypass_writes = 0;
  uint64_t sig_checks = 0;
  uint64_t sig_fails = 0;
  uint64_t ecc_reads = 0;
  uint64_t ecc_removed_reads = 0;
  uint64_t ecc_tp_fails = 0;
  uint64_t ecc_state_checks = 0;
  uint64_t ecc_code_writes = 0;
  uint64_t margin_checks = 0;
  uint64_t margin_func_moves = 0;
  uint64_t margin_sets = 0;
  uint64_t margin_exits = 0;
  uint64_t margin_aborts = 0;
  uint64_t margin_hand_backs = 0;
  uint64_t margin_gap_ops = 0;

  // cycles at the pins of every margin change, and of every op at the pins
  // (test or functional) with the number of idle cycles since the last change
  std::vector<uint64_t> margin_changes;
  std::vector<uint64_t> hand_backs;
  std::vector<uint64_t> func_op_cycles;
  std::vector<uint64_t> test_op_cycles;
  std::vector<uint32_t> margin_log;
#ifdef KIND_ROM
  // reads at the pins with their data, and the signature compares seen
  struct MisrFail {
    uint64_t diff;
    uint32_t step;
  };
  std::vector<std::pair<uint64_t, uint64_t>> rom_reads;
  std::map<uint64_t, MisrFail> misr_fails;
  std::vector<uint64_t> sig_log;
  uint64_t sig() const { return dut->d_sig; }
  uint32_t sig_step() const { return dut->d_sig_step; }
  bool misr_fail_sticky() const { return dut->d_misr_fail_sticky; }
  uint32_t final_busy() const { return dut->d_final_busy; }
#endif
  bool mgn_busy() const { return dut->PORT(mgn_busy); }
  // logged margin pins and SIG of a cycle, all ones outside the log
  uint32_t margin_at(uint64_t c) const { return c < margin_log.size() ? margin_log[c] : ~0u; }
#ifdef KIND_ROM
  uint64_t sig_at(uint64_t c) const { return c < sig_log.size() ? sig_log[c] : ~0ull; }
#endif
  static uint64_t last_of(const std::vector<uint64_t>& v) { return v.empty() ? ~0ull : v.back(); }
  uint32_t margin_pins() const { return dut->PORT(m_mem_margin); }

  // fail vector of every cycle with dyn_fail high
  std::map<uint64_t, Word> fails_seen;

  int errors = 0;
  std::string first_error;

  void check(bool cond, const char* fmt, ...) {
    if (cond) return;
    if (errors == 0) {
      char buf[512];
      va_list ap;
      va_start(ap, fmt);
      vsnprintf(buf, sizeof buf, fmt, ap);
      va_end(ap);
      first_error = "cycle " + std::to_string(cycle_) + ": " + buf;
    }
    errors++;
  }

  // check that also returns the condition
  bool check_ok(bool cond, const char* fmt, ...) {
    if (cond) return true;
    if (errors == 0) {
      char buf[512];
      va_list ap;
      va_start(ap, fmt);
      vsnprintf(buf, sizeof buf, fmt, ap);
      va_end(ap);
      first_error = "cycle " + std::to_string(cycle_) + ": " + buf;
    }
    errors++;
    return false;
  }

  int assertion_errors() const { return ctx->errorCount(); }
  uint64_t now() const { return cycle_; }

#ifndef KIND_ROM
  bool fail_sticky() const { return dut->PORT(fail_sticky); }
#endif
#ifdef KIND_SRAM
  bool spare_fail_sticky() const { return dut->PORT(spare_fail_sticky); }
  uint32_t ecc_count() const { return dut->PORT(ecc_count); }
  uint32_t ecc_capture() const { return dut->PORT(ecc_capture); }
  uint32_t ecc_syndrome_word() const { return dut->PORT(ecc_syndrome); }
  uint32_t ecc_tolerated() const { return dut->PORT(ecc_tolerated); }
#endif

  // ECC model: counts, capture and tolerated cells, from the specification
  struct EccRead {
    bool pass = false;
    uint32_t addr = 0;
    int cls[2] = {0, 0};
    uint8_t syn[2] = {0, 0};
  };
  struct TolCell {
    uint32_t addr;
    int word;
    int bit;
  };
  uint32_t model_cor = 0;
  uint32_t model_unc = 0;
  bool cap_valid = false;
  bool cap_unc = false;
  EccRead cap;
  std::vector<TolCell> table;

  static int read_class(const EccRead& r) {
    int c = kClean;
    for (int w = 0; w < kEccWords; w++) c = std::max(c, r.cls[w]);
    return c;
  }
  uint32_t model_count_word() const { return (model_unc << 16) | model_cor; }
  uint32_t model_capture_word() const {
    if (!cap_valid) return 0;
    return (1u << 31) | (static_cast<uint32_t>(cap.cls[1]) << 18) |
           (static_cast<uint32_t>(cap.cls[0]) << 16) | (static_cast<uint32_t>(cap.pass) << 13) |
           cap.addr;
  }
  uint32_t model_syndrome_word() const {
    if (!cap_valid) return 0;
    return (static_cast<uint32_t>(cap.syn[1]) << 8) | cap.syn[0];
  }

  void step(const Stim& s);

  void run(int n, const std::function<void(int, Stim&)>& gen) {
    for (int i = 0; i < n; i++) {
      Stim s;
      gen(i, s);
      step(s);
    }
  }

  void reset(int n = 4) {
    run(n, [](int, Stim& s) { s.rst_n = false; });
  }

 private:
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtb_collar_top> dut;
  uint64_t cycle_ = 0;
  bool have_prev_ = false;
  Stim prev_;
  Repair rep_;
  Repair rep_prev_;
  std::map<uint64_t, Result> pending_;
  bool exp_fail_ = false;
  bool exp_spare_fail_ = false;
  Word fake_word_;
  Word fake_rdata_;

  // transparent test: the held word, the signature and the steps, marker
  // acts and signature results due in later cycles
  struct Marks {
    bool load = false;
    bool check = false;
  };
  Word held_;
  bool held_known_ = false;
  bool sel_last_ = false;
  uint64_t last_tp_read_ = ~0ull;
  uint64_t misr_ = 0;
  uint64_t predicted_ = 0;
  std::map<uint64_t, Word> sig_steps_;
  std::map<uint64_t, Marks> sig_marks_;
  std::map<uint64_t, uint64_t> sig_results_;

  // classified reads by the cycle they reach the counts, transparent ECC
  // fails by their dyn_fail cycle
  std::map<uint64_t, EccRead> ecc_events_;
  std::map<uint64_t, Word> ecc_tp_results_;
  bool ecc_known_ = false;

  // margin pin model of the specification: ownership, exit gap, idle count
  // for the hand-back, and the idle cycles since the last change at the pins
  bool mgn_own_ = false;
  bool mgn_gap_ = false;
  int mgn_count_ = 0;
  uint32_t mgn_pins_ = 0;
  bool mgn_after_change_ = false;
  int mgn_idle_since_ = 0;
  int mgn_gap_now_ = kGapReset;
#ifdef KIND_ROM
  bool misr_known_ = false;
#endif

  struct TolJob {
    uint32_t addr;
    Word diff;
  };
  std::map<uint64_t, TolJob> tol_jobs_;

  void ecc_standard_read(const Word& diff, bool spare, uint32_t addr, bool corr);
  void ecc_tolerate(const TolJob& job, bool clear);
  Word ecc_transparent_read(const Word& diff, uint32_t addr, bool corr, bool& fail);
  void ecc_cycle(const Stim& s);
  void drive(const Stim& s);
  void expect_results(const Stim& s);
  void signature_cycle(const Stim& s);
  void margin_cycle(const Stim& s, bool op_at_pins);
};

#ifndef KIND_ROM
// M = (M << 1) ^ (M[63] ? poly : 0) ^ D[64k+63:64k] for each 64-bit slice k
static uint64_t misr_step(uint64_t m, const Word& data) {
  for (int k = 0; k < kSigSteps; k++) {
    uint64_t slice = (data & span(0, DATA_W)).w[k];
    m = (m << 1) ^ ((m >> 63) ? kMisrPoly : 0) ^ slice;
  }
  return m;
}
#endif

void Bench::drive(const Stim& s) {
  dut->rst_n = s.rst_n;
  dut->PORT(test_sel) = s.test_sel;
  dut->PORT(ctrl_sel) = s.ctrl_sel;
  dut->PORT(repair_ready) = s.repair_ready;
  dut->PORT(scan_mode) = s.scan_mode;
#ifndef KIND_ROM
  dut->PORT(scan_iso_mode) = s.scan_iso_mode & 3;
#endif

  uint8_t valid = 0;
  uint8_t we = 0;
  Word addr;
  for (int c = 0; c < kNumCtrl; c++) {
    valid |= s.lane[c].valid << c;
    we |= s.lane[c].we << c;
    for (int b = 0; b < ADDR_W; b++) addr.set(c * ADDR_W + b, (s.lane[c].addr >> b) & 1);
  }
  dut->PORT(s_lane_valid) = valid;
  dut->PORT(s_lane_we) = we;
  put(dut->PORT(s_lane_addr), addr, kNumCtrl * ADDR_W);

  uint8_t mgn_set = 0;
  uint8_t mgn_exit = 0;
  uint8_t mgn_end = 0;
  uint32_t mgn_value = 0;
  uint32_t mgn_step = 0;
  for (int c = 0; c < kNumCtrl; c++) {
    mgn_set |= s.lane[c].mgn_set << c;
    mgn_exit |= s.lane[c].mgn_exit << c;
    mgn_end |= s.lane[c].mgn_end << c;
    mgn_value |= (s.lane[c].mgn_value & kMarginMask) << (4 * c);
    mgn_step |= (s.lane[c].mgn_step & 3) << (2 * c);
  }
  dut->PORT(s_lane_mgn_set) = mgn_set;
  dut->PORT(s_lane_mgn_exit) = mgn_exit;
  dut->PORT(s_lane_mgn_end) = mgn_end;
  dut->PORT(s_lane_mgn_value) = mgn_value;
  dut->PORT(s_lane_mgn_step) = mgn_step;
  dut->PORT(cfg_margin_gap) = s.margin_gap & 7;
  dut->PORT(s_func_margin) = s.func_margin & kMarginMask;
#ifdef KIND_ROM
  dut->d_misr_test_sel = s.test_sel;
  dut->d_lanes_end = s.lanes_end;
  dut->d_abort = s.abort;
  dut->d_misr_clear_fail = s.misr_clear;
  dut->d_sweep = s.sweep;
  dut->d_exp_sig = s.exp_sig;
#endif

#ifndef KIND_ROM
  uint8_t spare = 0;
  uint8_t lfsr_sel = 0;
  uint8_t x_even = 0;
  uint8_t x_odd = 0;
  Word lfsr;
  for (int c = 0; c < kNumCtrl; c++) {
    spare |= s.lane[c].spare << c;
    lfsr_sel |= s.lane[c].lfsr_sel << c;
    x_even |= s.lane[c].x_even << c;
    x_odd |= s.lane[c].x_odd << c;
    lfsr.w[c / 2] |= static_cast<uint64_t>(s.lane[c].lfsr) << (32 * (c % 2));
  }
  dut->PORT(s_lane_spare) = spare;
  dut->PORT(s_lane_lfsr_sel) = lfsr_sel;
  dut->PORT(s_lane_x_even) = x_even;
  dut->PORT(s_lane_x_odd) = x_odd;
  put(dut->PORT(s_lane_lfsr), lfsr, kNumCtrl * kLfsrW);
  dut->PORT(clear_fail) = s.clear_fail;

  uint8_t tp = 0;
  uint8_t sig_load = 0;
  uint8_t sig_check = 0;
  for (int c = 0; c < kNumCtrl; c++) {
    tp |= s.lane[c].tp << c;
    sig_load |= s.lane[c].sig_load << c;
    sig_check |= s.lane[c].sig_check << c;
  }
  dut->PORT(s_lane_tp) = tp;
  dut->PORT(s_lane_sig_load) = sig_load;
  dut->PORT(s_lane_sig_check) = sig_check;
#endif

#ifdef KIND_SRAM
  uint8_t ecc = 0;
  uint8_t ecc_corr = 0;
  Word chk;
  const int chk_w = 8 * std::max(kEccWords, 1);
  for (int c = 0; c < kNumCtrl; c++) {
    ecc |= s.lane[c].ecc << c;
    ecc_corr |= s.lane[c].ecc_corr << c;
    for (int b = 0; b < chk_w; b++) chk.set(c * chk_w + b, (s.lane[c].chk >> b) & 1);
  }
  dut->PORT(s_lane_ecc) = ecc;
  dut->PORT(s_lane_ecc_corr) = ecc_corr;
  put(dut->PORT(s_lane_chk), chk, kNumCtrl * chk_w);
  dut->PORT(ra_clear) = s.ra_clear;

  dut->PORT(s_func_ce) = s.func.ce;
  dut->PORT(s_func_we) = s.func.we;
  put(dut->PORT(s_func_wmask), s.func.wmask, DATA_W);
  dut->PORT(s_func_addr) = s.func.addr;
  put(dut->PORT(s_func_wdata), s.func.wdata, DATA_W);

  dut->PORT(repair_load) = s.repair_load;
  Word row;
  Word col;
  for (int k = 0; k < SPARE_ROWS; k++)
    for (int b = 0; b < ROW_BITS; b++) row.set(k * ROW_BITS + b, (s.repair.row[k] >> b) & 1);
  for (int k = 0; k < SPARE_IO; k++)
    for (int b = 0; b < IO_IDX_W; b++) col.set(k * IO_IDX_W + b, (s.repair.col[k] >> b) & 1);
  dut->PORT(repair_row_en_in) = s.repair.row_en;
  put(dut->PORT(repair_row_in), row, SPARE_ROWS * ROW_BITS);
  dut->PORT(repair_col_en_in) = s.repair.col_en;
  put(dut->PORT(repair_col_in), col, SPARE_IO * IO_IDX_W);
#endif
#ifdef KIND_RF
  dut->PORT(s_func_wen) = s.func.wen;
  dut->PORT(s_func_waddr) = s.func.addr;
  put(dut->PORT(s_func_wmask), s.func.wmask, DATA_W);
  put(dut->PORT(s_func_wdata), s.func.wdata, DATA_W);
  dut->PORT(s_func_ren) = s.func.ren;
  dut->PORT(s_func_raddr) = s.func.raddr;

  uint8_t rd_en = 0;
  uint8_t rd_x_even = 0;
  uint8_t rd_x_odd = 0;
  Word rd_addr;
  for (int c = 0; c < kNumCtrl; c++) {
    rd_en |= s.lane[c].rd_en << c;
    rd_x_even |= s.lane[c].rd_x_even << c;
    rd_x_odd |= s.lane[c].rd_x_odd << c;
    for (int b = 0; b < ADDR_W; b++) rd_addr.set(c * ADDR_W + b, (s.lane[c].rd_addr >> b) & 1);
  }
  dut->PORT(s_lane_rd_en) = rd_en;
  put(dut->PORT(s_lane_rd_addr), rd_addr, kNumCtrl * ADDR_W);
  dut->PORT(s_lane_rd_x_even) = rd_x_even;
  dut->PORT(s_lane_rd_x_odd) = rd_x_odd;
#endif
#ifdef KIND_ROM
  dut->PORT(s_func_ce) = s.func.ce;
  dut->PORT(s_func_addr) = s.func.addr;
#endif

  put(dut->PORT(m_mem_rdata), macro.rdata, MACRO_W);
}

// A data-bit mismatch of a main-pass read sets fail. A mismatch in spare bits
// only, or any mismatch in the spare pass, sets spare fail.
void Bench::expect_results(const Stim& s) {
  // registers hold their random power-up state until the first edge
  if (!have_prev_) return;
  bool prev_rst = have_prev_ && !prev_.rst_n;
  if (prev_rst) {
    exp_fail_ = false;
    exp_spare_fail_ = false;
  } else if (have_prev_ && prev_.clear_fail) {
    exp_fail_ = false;
    exp_spare_fail_ = false;
  }

  auto it = pending_.find(cycle_);
  bool present = it != pending_.end();
#ifdef KIND_ROM
  check(dut->PORT(test_rd_valid) == present, "test_rd_valid %d, expected %d", dut->PORT(test_rd_valid),
        present);
  if (present) {
    results++;
    check(take(dut->PORT(test_rdata)) == it->second.vec, "test_rdata %s, expected %s",
          take(dut->PORT(test_rdata)).hex().c_str(), it->second.vec.hex().c_str());
    pending_.erase(it);
  }
  (void)s;
#else
  // A signature mismatch shows its difference in fail_vec bits 63:0 and
  // never comes with a comparator result.
  auto sig = sig_results_.find(cycle_);
  bool sig_miss = sig != sig_results_.end();
  auto ecc_tp = ecc_tp_results_.find(cycle_);
  bool ecc_tp_miss = ecc_tp != ecc_tp_results_.end();
  bool miss = (present && it->second.vec.any()) || sig_miss || ecc_tp_miss;
  check(dut->PORT(dyn_fail) == miss, "dyn_fail %d, expected %d", dut->PORT(dyn_fail), miss);
  check(dut->PORT(fail_valid) == present, "fail_valid %d, expected %d", dut->PORT(fail_valid), present);
  check(!(present && sig_miss), "bench error: signature result meets a read result");
  check(!(ecc_tp_miss && (present || sig_miss)), "bench error: syndrome fail meets another result");
  if (ecc_tp_miss) {
    ecc_tp_fails++;
    check(take(dut->PORT(fail_vec)) == ecc_tp->second, "syndrome fail_vec %s, expected %s",
          take(dut->PORT(fail_vec)).hex().c_str(), ecc_tp->second.hex().c_str());
    exp_fail_ = true;
    ecc_tp_results_.erase(ecc_tp);
  }
  if (dut->PORT(dyn_fail)) {
    dyn_fails++;
    fails_seen[cycle_] = take(dut->PORT(fail_vec));
  }
  if (sig_miss) {
    Word want;
    want.w[0] = sig->second;
    want = want & span(0, MACRO_W);
    sig_fails++;
    check(take(dut->PORT(fail_vec)) == want, "signature fail_vec %s, expected %s",
          take(dut->PORT(fail_vec)).hex().c_str(), want.hex().c_str());
    exp_fail_ = true;
    sig_results_.erase(sig);
  }
  if (present) {
    const Result& r = it->second;
    results++;
    if (!sig_miss)
      check(take(dut->PORT(fail_vec)) == r.vec, "fail_vec %s, expected %s",
            take(dut->PORT(fail_vec)).hex().c_str(), r.vec.hex().c_str());
    check(dut->PORT(fail_addr) == r.addr, "fail_addr %x, expected %x", dut->PORT(fail_addr), r.addr);
#ifdef KIND_SRAM
    check(dut->PORT(fail_pass) == (r.spare ? !kPassMain : kPassMain), "fail_pass %d, spare %d",
          dut->PORT(fail_pass), r.spare);
#endif
    bool data_miss = r.vec.any_in(0, DATA_W);
    bool spare_miss = r.vec.any_in(DATA_W, MACRO_W);
    if (data_miss && !r.spare) exp_fail_ = true;
    if ((spare_miss && !data_miss) || (r.spare && (data_miss || spare_miss)))
      exp_spare_fail_ = true;
    pending_.erase(it);
  }
  check(dut->PORT(fail_sticky) == exp_fail_, "fail_sticky %d, expected %d", dut->PORT(fail_sticky),
        exp_fail_);
#ifdef KIND_SRAM
  check(dut->PORT(spare_fail_sticky) == exp_spare_fail_, "spare_fail_sticky %d, expected %d",
        dut->PORT(spare_fail_sticky), exp_spare_fail_);
#endif
  (void)s;
#endif
}

#ifndef KIND_ROM
// Signature state of one cycle: marker acts read the signature first, the
// group start clears it, then a held word steps it. A reset flushes it all.
// The start acts in the cycle after the first cycle of test_sel.
void Bench::signature_cycle(const Stim& s) {
  bool sel_now = have_prev_ && prev_.rst_n && prev_.test_sel;
  bool start = sel_now && !sel_last_;
  sel_last_ = sel_now;
  auto marks = sig_marks_.find(cycle_);
  if (marks != sig_marks_.end()) {
    if (marks->second.check && misr_ != predicted_) sig_results_[cycle_ + 1] = misr_ ^ predicted_;
    if (marks->second.load) {
      predicted_ = misr_;
      misr_ = 0;
    }
    sig_marks_.erase(marks);
  }
  if (start) {
    misr_ = 0;
    predicted_ = 0;
  }
  auto step_due = sig_steps_.find(cycle_);
  if (step_due != sig_steps_.end()) {
    misr_ = misr_step(misr_, step_due->second);
    sig_steps_.erase(step_due);
  }
  if (!s.rst_n) {
    misr_ = 0;
    predicted_ = 0;
    sig_steps_.clear();
    sig_marks_.clear();
    sig_results_.clear();
  }
}
#endif

// Standard ECC read: classify by failing bits. A main-pass read with
// ECC_CORRECT meets the table two cycles after the pins, in the compare's
// second stage, where its result is still pending.
void Bench::ecc_standard_read(const Word& diff, bool spare, uint32_t addr, bool corr) {
  EccRead r;
  r.pass = !spare;
  r.addr = addr;
  for (int w = 0; w < kEccWords; w++) {
    r.cls[w] = class_by_bits(diff, w);
    r.syn[w] = ecc_syndrome(diff, w);
  }
  ecc_reads++;
  ecc_events_[cycle_ + kFailDly] = r;
  if (corr && !spare) tol_jobs_[cycle_ + 2] = {addr, diff};
}

// Remove the tolerated cells of a read, code word 0 first, and add the
// lowest new cell of a code word while the table has room. A clear in the
// same cycle keeps only the cells added with it.
void Bench::ecc_tolerate(const TolJob& job, bool clear) {
  Word left = job.diff;
  std::vector<TolCell> added;
  for (int w = 0; w < kEccWords; w++) {
    bool hit = false;
    for (const TolCell& t : table) {
      if (t.addr == job.addr && t.word == w) {
        hit = true;
        left.set(kCodeW * w + t.bit, false);
      }
    }
    if (hit || static_cast<int>(table.size() + added.size()) >= kEccEntries) continue;
    for (int j = 0; j < kCodeW; j++) {
      if (job.diff.get(kCodeW * w + j)) {
        added.push_back({job.addr, w, j});
        left.set(kCodeW * w + j, false);
        break;
      }
    }
  }
  if (clear) table.clear();
  table.insert(table.end(), added.begin(), added.end());
  if (left != job.diff) ecc_removed_reads++;
  auto result = pending_.find(cycle_ + 1);
  check(result != pending_.end(), "bench error: no pending result for a tolerated read");
  if (result != pending_.end()) result->second.vec = left;
}

// Transparent ECC read: classify by syndrome, fail on an uncorrectable code
// word or a correctable one without ECC_CORRECT. Returns the word that the
// signature compacts.
Word Bench::ecc_transparent_read(const Word& held, uint32_t addr, bool corr, bool& fail) {
  EccRead r;
  r.pass = true;
  r.addr = addr;
  Word sig_word = held;
  fail = false;
  for (int w = 0; w < kEccWords; w++) {
    r.syn[w] = ecc_syndrome(held, w);
    r.cls[w] = class_by_syndrome(r.syn[w]);
    if (r.cls[w] == kUncorrectable || (r.cls[w] == kCorrectable && !corr)) fail = true;
    if (r.cls[w] == kCorrectable && corr) {
      int j = kCodeW * w + ecc_column(r.syn[w]);
      sig_word.set(j, !sig_word.get(j));
    }
  }
  ecc_reads++;
  ecc_events_[cycle_ + kFailDly] = r;
  return sig_word;
}

// Counts and capture take a read three cycles after it is at the pins, after
// the clear of that cycle. The outputs show the state of the cycle before.
void Bench::ecc_cycle(const Stim& s) {
#ifdef KIND_SRAM
  if (ecc_known_) {
    ecc_state_checks++;
    check(ecc_count() == model_count_word(), "ecc_count %08x, expected %08x", ecc_count(),
          model_count_word());
    check(ecc_capture() == model_capture_word(), "ecc_capture %08x, expected %08x",
          ecc_capture(), model_capture_word());
    check(ecc_syndrome_word() == model_syndrome_word(), "ecc_syndrome %04x, expected %04x",
          ecc_syndrome_word(), model_syndrome_word());
  }
#endif
  if (!s.rst_n) {
    model_cor = model_unc = 0;
    cap_valid = cap_unc = false;
    cap = EccRead();
    table.clear();
    ecc_events_.clear();
    tol_jobs_.clear();
    ecc_known_ = kEccWords > 0;
    return;
  }
  auto job = tol_jobs_.find(cycle_);
  if (job != tol_jobs_.end()) {
    ecc_tolerate(job->second, s.ra_clear);
    tol_jobs_.erase(job);
  } else if (s.ra_clear) {
    table.clear();
  }
  if (s.clear_fail) {
    model_cor = model_unc = 0;
    cap_valid = cap_unc = false;
    cap = EccRead();
  }
  auto due = ecc_events_.find(cycle_);
  if (due != ecc_events_.end()) {
    const EccRead& r = due->second;
    int c = read_class(r);
    if (c == kCorrectable && model_cor < kCountMax) model_cor++;
    if (c == kUncorrectable && model_unc < kCountMax) model_unc++;
    if ((c == kCorrectable && !cap_valid) || (c == kUncorrectable && !cap_unc)) {
      cap = r;
      cap_valid = true;
      cap_unc = c == kUncorrectable;
    }
    ecc_events_.erase(due);
  }
}

// Margin pins of one cycle, from the slot of the cycle before. A set marker
// loads its value, an exit marker or test_sel falling while the lane drives
// returns the functional value of that slot, and the exit gap then holds it
// until G idle cycles (the change cycle counted) have passed at the pins.
// Out of ownership and in reset the pins carry the functional input of the
// cycle before.
void Bench::margin_cycle(const Stim& s, bool op_at_pins) {
  (void)s;
  if (!have_prev_) return;
  const Stim& p = prev_;
  const LaneOp& l = p.lane[p.ctrl_sel];
  uint32_t want = p.func_margin & kMarginMask;
  bool change = false;
  if (!p.rst_n) {
    mgn_own_ = false;
    mgn_gap_ = false;
    mgn_count_ = 0;
    mgn_after_change_ = false;
  } else {
    bool driving = mgn_own_ && !mgn_gap_;
    if (p.test_sel && l.mgn_set) {
      want = l.mgn_value & kMarginMask;
      mgn_own_ = true;
      mgn_gap_ = false;
      change = true;
      margin_sets++;
    } else if (driving && (!p.test_sel || l.mgn_exit)) {
      mgn_gap_ = true;
      change = true;
      if (p.test_sel) {
        margin_exits++;
      } else {
        margin_aborts++;
      }
    } else if (mgn_own_) {
      want = mgn_pins_;
    }
  }
  uint32_t pins = dut->PORT(m_mem_margin);
  margin_checks++;
  if (!mgn_own_ && !change && have_prev_ && want != mgn_pins_) margin_func_moves++;
  check(pins == want, "margin pins %x, expected %x (own %d, gap %d)", pins, want, mgn_own_,
        mgn_gap_);
  mgn_pins_ = want;

  // idle cycles at the pins since the change, for the hand-back
  bool idle = !op_at_pins;
  if (change) {
    mgn_count_ = idle ? 1 : 0;
    margin_changes.push_back(cycle_);
    check(idle, "margin change in a cycle with an operation at the pins");
  } else if (mgn_count_ < kMarginCountMax) {
    mgn_count_ += idle;
  }
  if (p.rst_n && mgn_own_ && mgn_gap_ && mgn_count_ >= static_cast<int>(p.margin_gap)) {
    mgn_own_ = false;
    mgn_gap_ = false;
    margin_hand_backs++;
    hand_backs.push_back(cycle_);
  }
  check(mgn_busy() == mgn_own_, "mgn_busy %d, expected %d", mgn_busy(), mgn_own_);

  // no operation of either side before G idle cycles follow a change
  if (!p.rst_n) {
    mgn_after_change_ = false;
  } else if (change) {
    mgn_after_change_ = true;
    mgn_idle_since_ = 0;
    mgn_gap_now_ = static_cast<int>(p.margin_gap);
  }
  if (mgn_after_change_) {
    if (op_at_pins) {
      margin_gap_ops++;
      check(mgn_idle_since_ >= mgn_gap_now_,
            "operation at the pins %d idle cycles after a change, gap %d",
            mgn_idle_since_, mgn_gap_now_);
      mgn_after_change_ = false;
    } else {
      mgn_idle_since_++;
    }
  }
}

void Bench::step(const Stim& s) {
  drive(s);
  dut->clk = 0;
  dut->eval();

  const Stim& p = prev_;
  // functional requests are dropped while the collar owns its margin pins
  bool prev_own = have_prev_ && p.rst_n && mgn_own_;
  bool prev_func = have_prev_ && p.rst_n && !p.test_sel && p.repair_ready && !prev_own;
  bool prev_test = have_prev_ && p.rst_n && p.test_sel;
  // the macro input register loads functional requests in scan mode too
  bool prev_load =
      have_prev_ && p.rst_n && !p.test_sel && (p.repair_ready || p.scan_mode) && !prev_own;
  uint32_t margin_now = dut->PORT(m_mem_margin);
  bool scan = s.scan_mode;
  const LaneOp& op = p.lane[p.ctrl_sel];
  bool test_rd = prev_test && op.valid && !op.we;
  bool test_wr = prev_test && op.valid && op.we;
#ifdef KIND_ROM
  bool tp_op = false;
#else
  bool tp_op = op.tp;
#endif
  // a transparent read is not compared and a transparent write has no pair
  bool tp_rd = test_rd && tp_op;
  bool tp_wr = test_wr && tp_op;
#ifdef KIND_RF
  bool test_pair = test_wr && op.rd_en && !tp_op;
  if (prev_test) {
    for (int c = 0; c < kNumCtrl; c++)
      if (c != p.ctrl_sel && p.lane[c].valid && p.lane[c].we && p.lane[c].rd_en) other_lane_pairs++;
  }
#else
  bool test_pair = false;
#endif
  bool test_cmp = (test_rd && !tp_op) || test_pair;
  bool at_pins_rd = test_cmp || tp_rd;
#ifndef KIND_ROM
  Word expected = lane_word(op, MACRO_W);
  Word read_expected = test_pair ? expand_read(op, MACRO_W) : expected;
  // A transparent write stores the held word XOR its own pattern. The held
  // word is zero after a reset and unknown before the first one.
  Word tp_wdata = (held_ ^ expected) & span(0, DATA_W);
  if (tp_wr) {
    tp_writes++;
    if (last_tp_read_ + 2 == cycle_) tp_bypass_writes++;
  }
#endif

  // functional read data passes straight through, or is replaced in scan mode
  Word func_rdata = take(dut->PORT(s_func_rdata));
  if (!scan) {
    check(func_rdata == (macro.rdata & span(0, DATA_W)), "s_func_rdata mismatch");
  } else {
    scan_cycles++;
    bool known = true;
    Word want;
#ifndef KIND_ROM
    int mode = s.scan_iso_mode & 3;
    if (mode == kIsoTransparent) {
      // data bits of the write data in the macro input register
      known = have_prev_;
      want = (p.test_sel ? lane_word(op, DATA_W) : p.func.wdata) & span(0, DATA_W);
    } else if (mode == kIsoFakeWord) {
      want = fake_rdata_;
    }
#endif
    if (known) {
      check(func_rdata == want, "scan s_func_rdata %s, expected %s", func_rdata.hex().c_str(),
            want.hex().c_str());
      if (want.any() || macro.rdata.any()) scan_rdata_checks++;
    }
  }

  // macro input register
#ifdef KIND_SRAM
  bool ce = dut->PORT(m_mem_ce);
  bool we = dut->PORT(m_mem_we);
  bool spare = dut->PORT(m_mem_spare);
  uint32_t addr = dut->PORT(m_mem_addr);
  Word wmask = take(dut->PORT(m_mem_wmask));
  Word wdata = take(dut->PORT(m_mem_wdata));
  if (have_prev_) {
    if (scan) check(!ce && !we, "macro op in scan mode");
    if (!p.rst_n) {
      check(!ce && !we, "macro op after a reset cycle");
    } else if (p.test_sel) {
      check(ce == (op.valid && !scan) && we == (op.valid && op.we && !scan),
            "test ce/we %d/%d, lane %d/%d", ce, we, op.valid, op.we);
      if (op.valid) {
        check(spare == op.spare, "test spare %d, expected %d", spare, op.spare);
        check(addr == op.addr, "test addr %x, expected %x", addr, op.addr);
        if (tp_wr) {
          // the spare I/O bits of a transparent write are masked off
          Word data = wdata & span(0, DATA_W);
          check(data == tp_wdata || !held_known_, "transparent wdata %s, expected %s",
                data.hex().c_str(), tp_wdata.hex().c_str());
        } else {
          check(wdata == expected, "test wdata %s, expected %s", wdata.hex().c_str(),
                expected.hex().c_str());
        }
      }
      // a standard ECC write is a code word at the pins
      if (test_wr && !tp_wr && op.ecc && kEccWords > 0) {
        ecc_code_writes++;
        for (int w = 0; w < kEccWords; w++)
          check(ecc_syndrome(wdata, w) == 0, "ECC write %s, code word %d has syndrome %02x",
                wdata.hex().c_str(), w, ecc_syndrome(wdata, w));
      }
      if (test_wr) {
        Word mask = span(0, DATA_W);
        for (int k = 0; k < SPARE_IO; k++)
          mask.set(DATA_W + k, !tp_wr && !((rep_prev_.col_en >> k) & 1));
        check(wmask == mask, "test wmask %s, expected %s", wmask.hex().c_str(),
              mask.hex().c_str());
      }
    } else if (prev_load) {
      check(ce == (p.func.ce && !scan) && we == (p.func.we && !scan) && !spare,
            "functional ce/we/spare");
      check(addr == p.func.addr, "functional addr %x, expected %x", addr, p.func.addr);
      check(wmask == p.func.wmask, "functional wmask %s", wmask.hex().c_str());
      check(wdata == p.func.wdata, "functional wdata %s", wdata.hex().c_str());
    } else {
      check(!ce && !we, "functional op before repair_ready or while the margin pins are owned");
    }
  }
  Repair rep_out;
  Word row = take(dut->PORT(m_mem_rep_row));
  Word col = take(dut->PORT(m_mem_rep_col));
  rep_out.row_en = dut->PORT(m_mem_rep_row_en);
  rep_out.col_en = dut->PORT(m_mem_rep_col_en);
  for (int k = 0; k < SPARE_ROWS; k++)
    for (int b = 0; b < ROW_BITS; b++) rep_out.row[k] |= row.get(k * ROW_BITS + b) << b;
  for (int k = 0; k < SPARE_IO; k++)
    for (int b = 0; b < IO_IDX_W; b++) rep_out.col[k] |= col.get(k * IO_IDX_W + b) << b;
  if (have_prev_) check(rep_out == rep_, "repair outputs differ from the loaded repair");
  bool read_at_pins = ce && !we;
  if (prev_func && ce) func_ops++;
#endif
#ifdef KIND_RF
  bool wen = dut->PORT(m_mem_wen);
  bool ren = dut->PORT(m_mem_ren);
  uint32_t waddr = dut->PORT(m_mem_waddr);
  uint32_t raddr = dut->PORT(m_mem_raddr);
  Word wmask = take(dut->PORT(m_mem_wmask));
  Word wdata = take(dut->PORT(m_mem_wdata));
  if (have_prev_) {
    if (scan) check(!wen && !ren, "macro op in scan mode");
    if (!p.rst_n) {
      check(!wen && !ren, "macro op after a reset cycle");
    } else if (p.test_sel) {
      check(wen == (test_wr && !scan) && ren == (at_pins_rd && !scan),
            "test wen/ren %d/%d, lane %d/%d/%d", wen, ren, op.valid, op.we, op.rd_en);
      if (test_wr) {
        Word want = tp_wr ? tp_wdata : expected;
        check(waddr == op.addr, "test waddr %x, expected %x", waddr, op.addr);
        check(wmask == span(0, DATA_W), "test wmask not all ones");
        check(wdata == want || (tp_wr && !held_known_), "test wdata %s, expected %s",
              wdata.hex().c_str(), want.hex().c_str());
      }
      if (test_rd) check(raddr == op.addr, "test raddr %x, expected %x", raddr, op.addr);
      if (test_pair)
        check(raddr == op.rd_addr, "concurrent raddr %x, expected %x (waddr %x)", raddr, op.rd_addr,
              op.addr);
    } else if (prev_load) {
      check(wen == (p.func.wen && !scan) && ren == (p.func.ren && !scan), "functional wen/ren");
      check(waddr == p.func.addr && raddr == p.func.raddr, "functional addresses");
      check(wmask == p.func.wmask, "functional wmask %s", wmask.hex().c_str());
      check(wdata == p.func.wdata, "functional wdata %s", wdata.hex().c_str());
    } else {
      check(!wen && !ren, "functional op before repair_ready or while the margin pins are owned");
    }
  }
  bool read_at_pins = ren;
  uint32_t addr = raddr;
  bool spare = false;
  if (prev_func && (wen || ren)) func_ops++;
#endif
#ifdef KIND_ROM
  bool ce = dut->PORT(m_mem_ce);
  uint32_t addr = dut->PORT(m_mem_addr);
  if (have_prev_) {
    if (scan) check(!ce, "macro op in scan mode");
    if (!p.rst_n) {
      check(!ce, "macro op after a reset cycle");
    } else if (p.test_sel) {
      check(ce == (test_rd && !scan), "test ce %d, lane %d/%d", ce, op.valid, op.we);
      if (test_rd) check(addr == op.addr, "test addr %x, expected %x", addr, op.addr);
    } else if (prev_load) {
      check(ce == (p.func.ce && !scan), "functional ce");
      check(addr == p.func.addr, "functional addr %x, expected %x", addr, p.func.addr);
    } else {
      check(!ce, "functional op before repair_ready or while the margin pins are owned");
    }
  }
  bool read_at_pins = ce;
  if (prev_func && ce) func_ops++;
#endif

  margin_log.push_back(margin_now);
#ifdef KIND_SRAM
  margin_cycle(s, ce && !scan);
  if (ce && !scan) (prev_test ? test_op_cycles : func_op_cycles).push_back(cycle_);
#endif
#ifdef KIND_RF
  margin_cycle(s, (wen || ren) && !scan);
  if ((wen || ren) && !scan) (prev_test ? test_op_cycles : func_op_cycles).push_back(cycle_);
#endif
#ifdef KIND_ROM
  margin_cycle(s, ce && !scan);
  if (ce && !scan) (prev_test ? test_op_cycles : func_op_cycles).push_back(cycle_);
  // signature register outputs, reads of the stream and the compares seen
  // the signature register holds its power-up state until the first reset
  if (misr_known_ && dut->d_misr_dyn_fail) misr_fails[cycle_] = {dut->d_misr_fail_vec,
                                                                 dut->d_sig_step};
  if (!s.rst_n) misr_known_ = true;
  sig_log.push_back(dut->d_sig);
#endif

  expect_results(s);

  // macro edge on the pins the collar drives
#ifdef KIND_SRAM
  macro.edge(ce, we, spare, addr, wmask, wdata, rep_out);
#endif
#ifdef KIND_RF
  macro.edge(wen, waddr, wmask, wdata, ren, raddr);
#endif
#ifdef KIND_ROM
  macro.edge(ce, addr, margin_now);
#endif

  // read result due after the compare pipeline, also in scan mode where the
  // read compares against the macro's held read data
  check(scan || !prev_test || read_at_pins == at_pins_rd, "test read %d at the pins %d", at_pins_rd,
        read_at_pins);
  if (test_cmp) {
    test_reads++;
    if (test_pair) pair_reads++;
    if (scan) scan_test_reads++;
    Result r;
    r.addr = addr;
#ifdef KIND_ROM
    r.vec = macro.rdata;
    pending_[cycle_ + 1] = r;
    rom_reads.emplace_back(cycle_, macro.rdata.w[0]);
#else
    Word mask = span(0, DATA_W);
    for (int k = 0; k < SPARE_IO; k++) mask.set(DATA_W + k, !((rep_.col_en >> k) & 1));
    r.vec = (macro.rdata ^ read_expected) & mask;
    r.spare = spare;
    pending_[cycle_ + kFailDly] = r;
    if (kEccWords > 0 && op.ecc) ecc_standard_read(r.vec, spare, addr, op.ecc_corr);
#endif
  }
  if (test_wr) test_writes++;

#ifndef KIND_ROM
  // A transparent read gives the held word one cycle later and steps the
  // signature one cycle after that. A reset in this cycle drops it.
  if (tp_rd) {
    tp_reads++;
    if (s.rst_n) {
      held_ = (macro.rdata ^ expected) & span(0, DATA_W);
      held_known_ = true;
      last_tp_read_ = cycle_;
      Word sig_word = held_;
      if (kEccWords > 0 && op.ecc) {
        bool fail = false;
        sig_word = ecc_transparent_read(held_, addr, op.ecc_corr, fail);
        if (fail) {
          Word syndromes;
          for (int w = 0; w < kEccWords; w++)
            for (int i = 0; i < 8; i++) syndromes.set(8 * w + i, (ecc_syndrome(held_, w) >> i) & 1);
          ecc_tp_results_[cycle_ + kFailDly] = syndromes;
        }
      }
      sig_steps_[cycle_ + 2] = sig_word;
    }
  }
  // a marker at the pins acts two cycles later
  if (prev_test && (op.sig_load || op.sig_check)) {
    Marks& m = sig_marks_[cycle_ + 2];
    m.load |= op.sig_load;
    m.check |= op.sig_check;
    if (op.sig_check) sig_checks++;
  }
  signature_cycle(s);
#endif

  // a reset cycle flushes every result still in the pipeline
  if (!s.rst_n) {
#ifndef KIND_ROM
    held_ = Word();
    held_known_ = true;
#endif
    for (uint64_t c = cycle_ + 1; c <= cycle_ + kFailDly; c++) pending_.erase(c);
    for (uint64_t c = cycle_ + 1; c <= cycle_ + kFailDly; c++) ecc_tp_results_.erase(c);
  }
  ecc_cycle(s);

  // fake word register and its read data
  if (s.scan_mode && s.rst_n && !s.test_sel && (func_read(s.func) || func_write(s.func)))
    scan_func_reqs++;
  bool fake_read = prev_load && func_read(p.func);
  if (!s.rst_n) {
    fake_rdata_ = Word();
  } else if (s.scan_mode && fake_read) {
    fake_rdata_ = fake_word_;
    if (fake_word_.any()) fake_word_reads++;
  }
  if (!s.rst_n) {
    fake_word_ = Word();
  } else if (s.scan_mode && !s.test_sel && func_write(s.func)) {
    fake_word_ = (fake_word_ & ~s.func.wmask) | (s.func.wdata & s.func.wmask);
  }

  rep_prev_ = rep_;
  if (!s.rst_n) {
    rep_ = Repair();
  } else if (s.repair_load) {
    rep_ = s.repair;
  }

  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();

  prev_ = s;
  have_prev_ = true;
  cycle_++;
  cycles++;
}

// ============================================================================
// Stimulus helpers
// ============================================================================
static const int kTestCtrl = 2;

// lanes other than the selected one carry random traffic
static void noise_lanes(Bench& tb, Stim& s) {
  for (int c = 0; c < kNumCtrl; c++)
    if (c != s.ctrl_sel) s.lane[c] = random_lane(tb.rng, SPARE_ROWS > 0);
}

struct March {
  std::vector<LaneOp> ops;

  // March C- over `words` addresses, spare rows first when the shape has them
  void build(int words, const LaneOp& code, bool spare_pass) {
    auto elem = [&](bool up, std::vector<std::pair<bool, bool>> seq, bool spare) {
      for (int i = 0; i < words; i++) {
        uint32_t a = up ? i : words - 1 - i;
        for (auto [we, inv] : seq) {
          LaneOp op = code;
          op.valid = true;
          op.we = we;
          op.spare = spare;
          op.addr = a;
          op.x_even = code.x_even ^ inv;
          op.x_odd = code.x_odd ^ inv;
          ops.push_back(op);
        }
      }
    };
    elem(true, {{true, false}}, spare_pass);
    elem(true, {{false, false}, {true, true}}, spare_pass);
    elem(true, {{false, true}, {true, false}}, spare_pass);
    elem(false, {{false, false}, {true, true}}, spare_pass);
    elem(false, {{false, true}, {true, false}}, spare_pass);
    elem(false, {{false, false}}, spare_pass);
  }
};

static LaneOp random_code(std::mt19937_64& rng) { return random_lane(rng, false); }

static void run_march(Bench& tb, const March& m, const Repair* load = nullptr) {
  tb.run(static_cast<int>(m.ops.size()) + 8, [&](int i, Stim& s) {
    s.test_sel = true;
    s.ctrl_sel = kTestCtrl;
    if (i < static_cast<int>(m.ops.size())) s.lane[kTestCtrl] = m.ops[i];
    if (load) s.repair = *load;
    noise_lanes(tb, s);
  });
}

static void load_repair(Bench& tb, const Repair& rep) {
  tb.run(2, [&](int i, Stim& s) {
    s.repair = rep;
    s.repair_load = (i == 0);
  });
}

// ============================================================================
// Tests
// ============================================================================
static std::vector<std::pair<const char*, std::function<void(Bench&)>>> tests;

static void add(const char* name, std::function<void(Bench&)> body) {
  tests.emplace_back(name, std::move(body));
}

static void common_tests() {
  add("reset_idle", [](Bench& tb) {
    tb.run(40, [&](int, Stim& s) {
      s.rst_n = false;
      s.test_sel = tb.rng() & 1;
      s.ctrl_sel = tb.rng() % kNumCtrl;
      s.repair_ready = tb.rng() & 1;
      s.func = random_func(tb.rng, kWords);
      s.func.ce = s.func.wen = s.func.ren = true;
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
    });
    tb.check(tb.cycles == 40, "bench did not run");
  });

  add("func_before_ready", [](Bench& tb) {
    tb.reset();
    tb.run(200, [&](int, Stim& s) {
      s.repair_ready = false;
      s.func = random_func(tb.rng, kWords);
      noise_lanes(tb, s);
    });
    tb.check(tb.func_ops == 0, "functional ops reached the macro before repair_ready");
  });

  add("func_pipeline", [](Bench& tb) {
    tb.reset();
    tb.run(2000, [&](int, Stim& s) {
      s.func = random_func(tb.rng, 16);
      noise_lanes(tb, s);
    });
    tb.check(tb.func_ops > 500, "only %llu functional ops", (unsigned long long)tb.func_ops);
  });

  add("ready_rises_mid_traffic", [](Bench& tb) {
    tb.reset();
    tb.run(300, [&](int i, Stim& s) {
      s.repair_ready = i >= 100;
      s.func = random_func(tb.rng, 16);
    });
    tb.check(tb.func_ops > 50, "no functional ops after repair_ready");
  });

  add("test_drops_func", [](Bench& tb) {
    tb.reset();
    tb.run(1000, [&](int i, Stim& s) {
      s.test_sel = (i / 50) % 2;
      s.ctrl_sel = (i / 100) % kNumCtrl;
      s.func = random_func(tb.rng, kWords);
      s.func.ce = s.func.wen = s.func.ren = true;
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
    });
    tb.check(tb.test_reads > 50 && tb.func_ops > 50, "traffic too thin");
  });

  add("reset_mid_traffic", [](Bench& tb) {
    tb.reset();
    tb.run(600, [&](int i, Stim& s) {
      s.rst_n = !(i % 150 >= 70 && i % 150 < 73);
      s.test_sel = (i / 37) % 2;
      s.ctrl_sel = tb.rng() % kNumCtrl;
      s.func = random_func(tb.rng, 16);
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
    });
    tb.check(tb.results > 20, "no read results around the resets");
  });
}

// ============================================================================
// Scan isolation tests
// ============================================================================
// functional traffic on a few addresses, so reads return written words
static void func_traffic(Bench& tb, int n) {
  tb.run(n, [&](int, Stim& s) {
    s.func = random_func(tb.rng, 4);
    noise_lanes(tb, s);
  });
}

static void scan_run(Bench& tb, int n, int mode, bool ready) {
  tb.run(n, [&](int, Stim& s) {
    s.scan_mode = true;
    s.scan_iso_mode = mode;
    s.repair_ready = ready;
    s.func = random_func(tb.rng, 4);
    noise_lanes(tb, s);
  });
}

static void scan_tests() {
  add("scan_pins_idle", [](Bench& tb) {
    tb.reset();
    func_traffic(tb, 200);
    tb.run(3000, [&](int i, Stim& s) {
      s.scan_mode = true;
      s.scan_iso_mode = static_cast<int>(tb.rng() % 4);
      s.test_sel = (i / 60) % 3 == 1;
      s.ctrl_sel = static_cast<int>(tb.rng() % kNumCtrl);
      s.repair_ready = (i / 500) % 2 == 0;
      s.func = random_func(tb.rng, kWords);
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
    });
    tb.check(tb.scan_cycles == 3000 && tb.scan_func_reqs > 600 && tb.scan_test_reads > 100,
             "scan traffic too thin: %llu requests, %llu test reads",
             (unsigned long long)tb.scan_func_reqs, (unsigned long long)tb.scan_test_reads);
  });

  for (int mode = 0; mode < 4; mode++) {
    static const char* names[4] = {"scan_black_box", "scan_transparency", "scan_fake_word",
                                   "scan_mode_3"};
    add(names[mode], [mode](Bench& tb) {
      tb.reset();
      func_traffic(tb, 300);
      scan_run(tb, 2000, mode, true);
      tb.check(tb.scan_rdata_checks > 1000, "only %llu read data checks with nonzero data",
               (unsigned long long)tb.scan_rdata_checks);
#ifndef KIND_ROM
      if (mode == kIsoFakeWord)
        tb.check(tb.fake_word_reads > 100, "only %llu fake word reads",
                 (unsigned long long)tb.fake_word_reads);
#endif
    });
  }

  // The macro must hold read data from a real read before the scan phase,
  // because the ROM returns zero in every mode and that check means nothing
  // against zero read data. The reset that follows keeps the macro untouched.
  add("scan_before_ready", [](Bench& tb) {
    tb.reset();
    func_traffic(tb, 300);
    tb.run(4, [](int, Stim& s) {
      s.rst_n = false;
      s.repair_ready = false;
    });
    tb.run(2000, [&](int i, Stim& s) {
      s.scan_mode = true;
      s.scan_iso_mode = (i / 250) % 4;
      s.repair_ready = false;
      s.func = random_func(tb.rng, 4);
      noise_lanes(tb, s);
    });
#ifndef KIND_ROM
    tb.check(tb.fake_word_reads > 50, "fake word not used before repair_ready");
#endif
    tb.check(tb.scan_rdata_checks > 500, "scan read data barely checked");
  });

  add("scan_mode_toggles", [](Bench& tb) {
    tb.reset();
    tb.run(4000, [&](int i, Stim& s) {
      s.rst_n = (i % 1000) != 999;
      s.scan_mode = (i / 70) % 2 == 1;
      s.scan_iso_mode = (i / 140) % 4;
      s.test_sel = (i / 330) % 3 == 2;
      s.ctrl_sel = (i / 330) % kNumCtrl;
      s.func = random_func(tb.rng, 4);
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
      for (auto& l : s.lane) l.addr %= 4;
    });
    tb.check(tb.func_ops > 300 && tb.scan_rdata_checks > 300 && tb.test_reads > 100,
             "toggle traffic too thin");
  });

  // A run keeps going in scan mode without reaching the macro. Its reads
  // compare against the read data the macro held when scan mode rose.
  add("scan_during_test", [](Bench& tb) {
    tb.reset();
    func_traffic(tb, 100);
    tb.run(1500, [&](int i, Stim& s) {
      s.test_sel = true;
      s.ctrl_sel = kTestCtrl;
      s.scan_mode = i >= 500;
      s.scan_iso_mode = (i / 100) % 4;
      s.func = random_func(tb.rng, kWords);
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
      for (auto& l : s.lane) l.addr %= 8;
    });
    tb.check(tb.scan_test_reads > 200 && tb.results > 300, "reads %llu in scan, results %llu",
             (unsigned long long)tb.scan_test_reads, (unsigned long long)tb.results);
  });
}

#ifndef KIND_ROM
static void compare_tests() {
  add("lane_select_expand", [](Bench& tb) {
    tb.reset();
    tb.run(3000, [&](int, Stim& s) {
      s.test_sel = true;
      s.ctrl_sel = tb.rng() % kNumCtrl;
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
      for (auto& l : s.lane) l.addr %= 8;
      s.clear_fail = tb.rng() % 64 == 0;
    });
    tb.check(tb.dyn_fails > 100 && tb.test_writes > 100, "random reads found no mismatch");
  });

  add("march_clean", [](Bench& tb) {
    tb.reset();
    March m;
    LaneOp code = random_code(tb.rng);
    if (SPARE_ROWS > 0) m.build(SPARE_ROWS << COL_BITS, code, true);
    m.build(64, code, false);
    run_march(tb, m);
    tb.check(tb.test_reads > 300, "march issued %llu reads", (unsigned long long)tb.test_reads);
    tb.check(tb.dyn_fails == 0, "clean march failed %llu reads",
             (unsigned long long)tb.dyn_fails);
    tb.check(!tb.fail_sticky(), "fail_sticky set on a clean march");
  });

  add("data_fault_main", [](Bench& tb) {
    tb.reset();
    tb.macro.stuck.push_back({false, 21, 5, true});
    March m;
    m.build(32, random_code(tb.rng), false);
    run_march(tb, m);
    tb.check(tb.dyn_fails > 0 && tb.fail_sticky(), "stuck-at-1 data cell not detected");
#ifdef KIND_SRAM
    tb.check(!tb.spare_fail_sticky(), "spare fail set by a data fault");
#endif
  });

  add("clear_fail", [](Bench& tb) {
    tb.reset();
    tb.macro.stuck.push_back({false, 3, 0, false});
    March m;
    m.build(8, random_code(tb.rng), false);
    run_march(tb, m);
    tb.check(tb.fail_sticky(), "fault not detected");
    tb.run(3, [&](int i, Stim& s) { s.clear_fail = (i == 0); });
    tb.check(!tb.fail_sticky(), "fail_sticky survived clear_fail");
  });

  add("random_mix", [](Bench& tb) {
    tb.reset();
    for (int k = 0; k < 6; k++)
      tb.macro.stuck.push_back(
          {SPARE_ROWS > 0 && (tb.rng() & 1), static_cast<uint32_t>(tb.rng() % 16),
           static_cast<int>(tb.rng() % MACRO_W), static_cast<bool>(tb.rng() & 1)});
    Repair rep;
    tb.run(8000, [&](int i, Stim& s) {
      s.rst_n = (i % 2000) != 1999;
      s.test_sel = (i / 300) % 3 != 0;
      s.ctrl_sel = (i / 900) % kNumCtrl;
      s.repair_ready = (i % 2000) > 20;
      s.clear_fail = tb.rng() % 500 == 0;
      for (auto& l : s.lane) l = random_lane(tb.rng, SPARE_ROWS > 0);
      for (auto& l : s.lane) l.addr %= 16;
      s.func = random_func(tb.rng, 16);
      if (i % 700 == 5) {
        for (int k = 0; k < SPARE_ROWS; k++) rep.row[k] = tb.rng() % 2;
        for (int k = 0; k < SPARE_IO; k++) rep.col[k] = tb.rng() % DATA_W;
        rep.row_en = tb.rng() & ((1u << SPARE_ROWS) - 1);
        rep.col_en = tb.rng() & ((1u << SPARE_IO) - 1);
        s.repair_load = true;
      }
      s.repair = rep;
    });
    tb.check(tb.results > 1000 && tb.dyn_fails > 100, "random mix too thin");
  });
}
#endif

#ifdef KIND_RF
// ============================================================================
// Concurrent read tests
// ============================================================================
// Words below kHalf are read and words above it are written, so a pair never
// disturbs the word that a later read of the same test expects.
static constexpr uint32_t kHalf = kWords / 2;

static LaneOp random_pair(std::mt19937_64& rng, uint32_t waddr, uint32_t raddr) {
  LaneOp op = random_code(rng);
  op.valid = true;
  op.we = true;
  op.addr = waddr;
  op.rd_en = true;
  op.rd_addr = raddr;
  op.rd_x_even = rng() & 1;
  op.rd_x_odd = rng() & 1;
  return op;
}

static LaneOp plain_read(std::mt19937_64& rng, uint32_t addr) {
  LaneOp op = random_code(rng);
  op.valid = true;
  op.we = false;
  op.addr = addr;
  return op;
}

// random lane traffic where a valid write may carry a concurrent read
static LaneOp random_lane_pairs(std::mt19937_64& rng) {
  LaneOp op = random_lane(rng, false);
  op.rd_en = op.valid && op.we && (rng() & 1);
  op.rd_addr = rng() % kWords;
  op.rd_x_even = rng() & 1;
  op.rd_x_odd = rng() & 1;
  return op;
}

// read code that differs from the write code in x_even, x_odd or both
static void split_codes(std::mt19937_64& rng, LaneOp& op) {
  int pick = static_cast<int>(rng() % 3);
  op.rd_x_even = op.x_even ^ (pick != 1);
  op.rd_x_odd = op.x_odd ^ (pick != 0);
}

static void pair_noise(Bench& tb, Stim& s) {
  for (int c = 0; c < kNumCtrl; c++)
    if (c != s.ctrl_sel) s.lane[c] = random_lane_pairs(tb.rng);
}

// ops on the tested controller from the current cycle, then the compare drain
static uint64_t run_ops(Bench& tb, const std::vector<LaneOp>& ops) {
  uint64_t base = tb.now();
  tb.run(static_cast<int>(ops.size()) + 8, [&](int i, Stim& s) {
    s.test_sel = true;
    s.ctrl_sel = kTestCtrl;
    if (i < static_cast<int>(ops.size())) s.lane[kTestCtrl] = ops[i];
    pair_noise(tb, s);
  });
  return base;
}

// dyn_fail cycle of the op given in cycle `base + index` of run_ops
static uint64_t fail_cycle(uint64_t base, size_t index) { return base + index + 1 + kFailDly; }

// The two-port March over `words` addresses: w0, then four elements of
// (rv, w!v || rn v) up, up, down, down, then a final r0.
static std::vector<LaneOp> two_port_march(int words, const LaneOp& code) {
  std::vector<LaneOp> ops;
  auto make = [&](bool we, uint32_t addr, bool inv) {
    LaneOp op = code;
    op.valid = true;
    op.we = we;
    op.addr = addr;
    op.x_even = code.x_even ^ inv;
    op.x_odd = code.x_odd ^ inv;
    return op;
  };
  for (int a = 0; a < words; a++) ops.push_back(make(true, a, false));
  const std::pair<bool, bool> elements[4] = {{false, false}, {false, true}, {true, false}, {true, true}};
  for (auto [down, value] : elements) {
    for (int k = 0; k < words; k++) {
      uint32_t a = down ? words - 1 - k : k;
      ops.push_back(make(false, a, value));
      LaneOp wr = make(true, a, !value);
      if (k < words - 1) {
        wr.rd_en = true;
        wr.rd_addr = down ? a - 1 : a + 1;
        wr.rd_x_even = code.x_even ^ value;
        wr.rd_x_odd = code.x_odd ^ value;
      }
      ops.push_back(wr);
    }
  }
  for (int a = words - 1; a >= 0; a--) ops.push_back(make(false, a, false));
  return ops;
}

static void pair_tests() {
  add("pair_ports", [](Bench& tb) {
    tb.reset();
    tb.run(3000, [&](int i, Stim& s) {
      s.test_sel = true;
      s.ctrl_sel = (i / 500) % kNumCtrl;
      for (auto& l : s.lane) l = random_lane_pairs(tb.rng);
      for (auto& l : s.lane) {
        l.addr %= 16;
        l.rd_addr %= 16;
      }
    });
    tb.check(tb.pair_reads > 300 && tb.test_writes > 600 && tb.dyn_fails > 100,
             "pair traffic too thin: %llu pairs, %llu fails", (unsigned long long)tb.pair_reads,
             (unsigned long long)tb.dyn_fails);
  });

  add("pair_compares_read_code", [](Bench& tb) {
    tb.reset();
    std::vector<LaneOp> ops;
    for (uint32_t a = 0; a < kHalf; a++) {
      LaneOp op = random_pair(tb.rng, kHalf + tb.rng() % kHalf, a);
      split_codes(tb.rng, op);
      tb.macro.cells[a] = expand_read(op, DATA_W);
      ops.push_back(op);
    }
    run_ops(tb, ops);
    tb.check(tb.pair_reads == kHalf, "%llu concurrent reads, expected %u",
             (unsigned long long)tb.pair_reads, kHalf);
    tb.check(tb.dyn_fails == 0 && !tb.fail_sticky(), "%llu reads of their own code failed",
             (unsigned long long)tb.dyn_fails);
  });

  // The macro returns the write data of the pair. Where the two codes
  // differ the read must fail, and where they agree it must pass.
  add("pair_ignores_write_data", [](Bench& tb) {
    tb.reset();
    std::vector<LaneOp> ops;
    uint64_t differ = 0;
    for (uint32_t a = 0; a < kHalf; a++) {
      LaneOp op = random_pair(tb.rng, kHalf + tb.rng() % kHalf, a);
      if (a & 1) {
        split_codes(tb.rng, op);
        differ++;
      } else {
        op.rd_x_even = op.x_even;
        op.rd_x_odd = op.x_odd;
      }
      tb.macro.cells[a] = expand(op, DATA_W);
      ops.push_back(op);
    }
    run_ops(tb, ops);
    tb.check(tb.pair_reads == kHalf, "%llu concurrent reads, expected %u",
             (unsigned long long)tb.pair_reads, kHalf);
    tb.check(tb.dyn_fails == differ && tb.fail_sticky(), "%llu fails, expected %llu",
             (unsigned long long)tb.dyn_fails, (unsigned long long)differ);
  });

  // The same word read with the same code, once plainly and once as the
  // concurrent read of a pair, gives the same fail vector at the same delay.
  add("pair_fail_matches_plain_read", [](Bench& tb) {
    tb.reset();
    for (int trial = 0; trial < 32; trial++) {
      uint32_t word = static_cast<uint32_t>(tb.rng() % kHalf);
      LaneOp plain = plain_read(tb.rng, word);
      LaneOp pair = random_pair(tb.rng, kHalf + tb.rng() % kHalf, word);
      pair.lfsr_sel = plain.lfsr_sel;
      pair.lfsr = plain.lfsr;
      pair.rd_x_even = plain.x_even;
      pair.rd_x_odd = plain.x_odd;
      Word flips;
      for (int k = 0; k < 1 + trial % 4; k++) flips.set(static_cast<int>(tb.rng() % DATA_W), true);
      tb.macro.cells[word] = expand(plain, DATA_W) ^ flips;

      std::vector<LaneOp> ops;
      size_t plain_at;
      size_t pair_at;
      auto gap = [&] {
        for (int k = static_cast<int>(tb.rng() % 4); k > 0; k--) ops.push_back(LaneOp());
      };
      gap();
      if (trial & 1) {
        plain_at = ops.size();
        ops.push_back(plain);
        gap();
        pair_at = ops.size();
        ops.push_back(pair);
      } else {
        pair_at = ops.size();
        ops.push_back(pair);
        gap();
        plain_at = ops.size();
        ops.push_back(plain);
      }

      size_t seen_before = tb.fails_seen.size();
      uint64_t base = run_ops(tb, ops);
      auto plain_fail = tb.fails_seen.find(fail_cycle(base, plain_at));
      auto pair_fail = tb.fails_seen.find(fail_cycle(base, pair_at));
      tb.check(tb.fails_seen.size() == seen_before + 2, "trial %d: %zu dyn_fail cycles, expected 2",
               trial, tb.fails_seen.size() - seen_before);
      tb.check(plain_fail != tb.fails_seen.end(), "trial %d: no dyn_fail for the plain read", trial);
      tb.check(pair_fail != tb.fails_seen.end(), "trial %d: no dyn_fail for the concurrent read",
               trial);
      if (plain_fail != tb.fails_seen.end() && pair_fail != tb.fails_seen.end()) {
        tb.check(plain_fail->second == flips && pair_fail->second == flips,
                 "trial %d: fail_vec plain %s, concurrent %s, expected %s", trial,
                 plain_fail->second.hex().c_str(), pair_fail->second.hex().c_str(),
                 flips.hex().c_str());
      }
    }
  });

  // Each read below holds exactly its own expected word. Back to back, the
  // read after a pair has a code that differs from the pair's read code.
  add("plain_read_after_pair", [](Bench& tb) {
    tb.reset();
    for (int phase = 0; phase < 2; phase++) {
      std::vector<LaneOp> ops;
      uint64_t after_pair = 0;
      for (uint32_t a = 0; a < kHalf; a++) {
        bool pair = tb.rng() % 2;
        LaneOp op;
        if (pair) {
          op = random_pair(tb.rng, kHalf + tb.rng() % kHalf, a);
          split_codes(tb.rng, op);
          tb.macro.cells[a] = expand_read(op, DATA_W);
        } else {
          op = plain_read(tb.rng, a);
          bool follows_pair = !ops.empty() && ops.back().rd_en;
          if (follows_pair) {
            const LaneOp& last = ops.back();
            op.lfsr_sel = last.lfsr_sel;
            op.lfsr = last.lfsr;
            op.x_even = !last.rd_x_even;
            op.x_odd = last.rd_x_odd ^ (tb.rng() & 1);
            after_pair++;
          }
          // the second phase gives such a read the word the pair expected
          bool wrong_word = follows_pair && phase == 1;
          tb.macro.cells[a] = wrong_word ? expand_read(ops.back(), DATA_W) : expand(op, DATA_W);
        }
        ops.push_back(op);
      }
      uint64_t fails_before = tb.dyn_fails;
      uint64_t pairs_before = tb.pair_reads;
      run_ops(tb, ops);
      uint64_t fails = tb.dyn_fails - fails_before;
      uint64_t want = phase == 0 ? 0 : after_pair;
      tb.check(after_pair > 20 && tb.pair_reads - pairs_before > 40, "phase %d: too few pairs",
               phase);
      tb.check(fails == want, "phase %d: %llu fails, expected %llu", phase,
               (unsigned long long)fails, (unsigned long long)want);
    }
  });

  add("pair_other_controllers_ignored", [](Bench& tb) {
    tb.reset();
    tb.run(4000, [&](int i, Stim& s) {
      s.test_sel = i < 3000;
      s.ctrl_sel = (i / 250) % kNumCtrl;
      for (auto& l : s.lane) l = random_pair(tb.rng, tb.rng() % 16, tb.rng() % 16);
      s.lane[s.ctrl_sel] = random_lane(tb.rng, false);
      s.lane[s.ctrl_sel].addr %= 16;
      s.func = random_func(tb.rng, 16);
    });
    tb.check(tb.pair_reads == 0, "%llu concurrent reads from the selected lane",
             (unsigned long long)tb.pair_reads);
    tb.check(tb.other_lane_pairs > 2000 && tb.test_reads > 300 && tb.func_ops > 300,
             "traffic too thin: %llu pairs elsewhere, %llu reads, %llu functional ops",
             (unsigned long long)tb.other_lane_pairs, (unsigned long long)tb.test_reads,
             (unsigned long long)tb.func_ops);
  });

  add("pair_march_clean", [](Bench& tb) {
    tb.reset();
    const int words = 64;
    run_ops(tb, two_port_march(words, random_code(tb.rng)));
    tb.check(tb.pair_reads == 4 * (words - 1), "%llu concurrent reads, expected %d",
             (unsigned long long)tb.pair_reads, 4 * (words - 1));
    tb.check(tb.dyn_fails == 0 && !tb.fail_sticky(), "clean two-port march failed %llu reads",
             (unsigned long long)tb.dyn_fails);
  });

  add("pair_march_fault", [](Bench& tb) {
    tb.reset();
    const int words = 64;
    tb.macro.stuck.push_back({false, 37, 90, true});
    tb.macro.stuck.push_back({false, 12, 7, false});
    std::vector<LaneOp> ops = two_port_march(words, random_code(tb.rng));
    uint64_t base = run_ops(tb, ops);
    uint64_t pair_fails = 0;
    for (size_t i = 0; i < ops.size(); i++)
      if (ops[i].rd_en && tb.fails_seen.count(fail_cycle(base, i))) pair_fails++;
    tb.check(tb.fail_sticky() && pair_fails > 0, "stuck cells not seen by a concurrent read");
  });

  add("pair_random_mix", [](Bench& tb) {
    tb.reset();
    for (int k = 0; k < 6; k++)
      tb.macro.stuck.push_back({false, static_cast<uint32_t>(tb.rng() % 16),
                                static_cast<int>(tb.rng() % DATA_W), static_cast<bool>(tb.rng() & 1)});
    tb.run(8000, [&](int i, Stim& s) {
      s.rst_n = (i % 2000) != 1999;
      s.test_sel = (i / 300) % 3 != 0;
      s.ctrl_sel = (i / 900) % kNumCtrl;
      s.repair_ready = (i % 2000) > 20;
      s.scan_mode = (i / 400) % 5 == 4;
      s.scan_iso_mode = (i / 1100) % 4;
      s.clear_fail = tb.rng() % 500 == 0;
      for (auto& l : s.lane) l = random_lane_pairs(tb.rng);
      for (auto& l : s.lane) {
        l.addr %= 16;
        l.rd_addr %= 16;
      }
      s.func = random_func(tb.rng, 16);
    });
    tb.check(tb.pair_reads > 500 && tb.results > 1000 && tb.dyn_fails > 100,
             "mix too thin: %llu pairs, %llu results", (unsigned long long)tb.pair_reads,
             (unsigned long long)tb.results);
  });
}
#endif

#ifdef KIND_SRAM
static void sram_tests() {
  add("spare_io_fault", [](Bench& tb) {
    tb.reset();
    tb.macro.stuck.push_back({false, 9, DATA_W + 1, true});
    March m;
    m.build(16, random_code(tb.rng), false);
    run_march(tb, m);
    tb.check(tb.dyn_fails > 0, "spare I/O fault not seen");
    tb.check(tb.spare_fail_sticky() && !tb.fail_sticky(), "spare I/O fault flags %d/%d",
             tb.fail_sticky(), tb.spare_fail_sticky());
  });

  add("spare_row_fault", [](Bench& tb) {
    tb.reset();
    tb.macro.stuck.push_back({true, (SPARE_ROWS - 1) << COL_BITS, 3, true});
    March m;
    m.build(SPARE_ROWS << COL_BITS, random_code(tb.rng), true);
    run_march(tb, m);
    tb.check(tb.dyn_fails > 0, "spare row fault not seen");
    tb.check(tb.spare_fail_sticky() && !tb.fail_sticky(), "spare row fault flags %d/%d",
             tb.fail_sticky(), tb.spare_fail_sticky());
  });

  add("column_repair", [](Bench& tb) {
    tb.reset();
    Repair rep;
    rep.col_en = 1;
    rep.col[0] = 6;
    load_repair(tb, rep);
    tb.macro.stuck.push_back({false, 12, 6, true});
    March m;
    m.build(32, random_code(tb.rng), false);
    run_march(tb, m, &rep);
    tb.check(tb.test_reads > 100 && tb.dyn_fails == 0, "repaired column failed %llu reads",
             (unsigned long long)tb.dyn_fails);
    tb.check(!tb.fail_sticky() && !tb.spare_fail_sticky(), "flags set on a repaired column");
  });

  add("row_repair", [](Bench& tb) {
    tb.reset();
    Repair rep;
    rep.row_en = 1u << (SPARE_ROWS - 1);
    rep.row[SPARE_ROWS - 1] = 2;
    load_repair(tb, rep);
    uint32_t word = (2u << COL_BITS) + 1;
    tb.macro.stuck.push_back({false, word, 17, false});
    March m;
    m.build(64, random_code(tb.rng), false);
    run_march(tb, m, &rep);
    tb.check(tb.test_reads > 100 && tb.dyn_fails == 0, "repaired row failed %llu reads",
             (unsigned long long)tb.dyn_fails);
    tb.check(!tb.fail_sticky(), "fail_sticky set on a repaired row");
  });

  add("fault_in_used_spare_column", [](Bench& tb) {
    tb.reset();
    Repair rep;
    rep.col_en = 1u << (SPARE_IO - 1);
    rep.col[SPARE_IO - 1] = DATA_W - 1;
    load_repair(tb, rep);
    tb.macro.stuck.push_back({false, 4, DATA_W + SPARE_IO - 1, true});
    March m;
    m.build(8, random_code(tb.rng), false);
    run_march(tb, m, &rep);
    tb.check(tb.dyn_fails > 0 && tb.fail_sticky(), "fault in the used spare column not seen");
  });
}
#endif

#ifdef KIND_ROM
static void rom_tests() {
  add("rom_test_read", [](Bench& tb) {
    tb.reset();
    tb.run(2000, [&](int, Stim& s) {
      s.test_sel = true;
      s.ctrl_sel = tb.rng() % kNumCtrl;
      for (auto& l : s.lane) l = random_lane(tb.rng, false);
    });
    // let the result of a read in the last cycle arrive
    tb.run(2, [](int, Stim&) {});
    tb.check(tb.test_reads > 200 && tb.results == tb.test_reads, "reads %llu, results %llu",
             (unsigned long long)tb.test_reads, (unsigned long long)tb.results);
  });

  add("rom_ignores_test_writes", [](Bench& tb) {
    tb.reset();
    tb.run(500, [&](int, Stim& s) {
      s.test_sel = true;
      s.ctrl_sel = kTestCtrl;
      for (auto& l : s.lane) l = random_lane(tb.rng, false);
      s.lane[kTestCtrl].valid = true;
      s.lane[kTestCtrl].we = true;
    });
    tb.check(tb.test_reads == 0 && tb.test_writes > 400, "writes reached the ROM");
  });
}
#endif

#ifndef KIND_ROM
// ============================================================================
// Transparent test
// ============================================================================
// An element of a transparent program: each op is (write, invert). A true op
// carries an all-zero code, an inverted one the pattern code of its word.
struct TpElement {
  bool down;
  std::vector<std::pair<bool, bool>> ops;
};

// transparent March C+ without its LOOP and END
static const std::vector<TpElement> kTpMarchCp = {
    {false, {{false, false}, {true, true}, {false, true}}},
    {false, {{false, true}, {true, false}, {false, false}}},
    {true, {{false, false}, {true, true}, {false, true}}},
    {true, {{false, true}, {true, false}, {false, false}}},
    {true, {{false, false}}},
};

using PatternFn = std::function<LaneOp(int background, uint32_t addr)>;

struct TpRun {
  std::vector<LaneOp> ops;
  size_t check_at = 0;
  uint64_t reads = 0;
};

// Both passes over `words` words and `backgrounds` backgrounds. The
// prediction pass issues the reads only, each with an all-zero code, and its
// END carries sig_load. The test pass puts one idle cycle before a write that
// follows a read, and its END carries sig_check. With `gaps`, frozen cycles
// are added at random between operations.
static TpRun tp_program(const std::vector<TpElement>& elements, int words, int backgrounds,
                        const PatternFn& pattern, std::mt19937_64* gaps = nullptr) {
  TpRun run;
  auto idle = [&] { run.ops.push_back(LaneOp()); };
  for (int pass = 0; pass < 2; pass++) {
    for (int g = 0; g < backgrounds; g++) {
      for (const TpElement& e : elements) {
        for (int k = 0; k < words; k++) {
          uint32_t a = e.down ? words - 1 - k : k;
          bool after_read = false;
          for (auto [we, inv] : e.ops) {
            if (pass == 0 && we) continue;
            if (gaps && (*gaps)() % 8 == 0)
              for (int n = 1 + static_cast<int>((*gaps)() % 3); n > 0; n--) idle();
            if (pass == 1 && we && after_read) idle();
            LaneOp op;
            if (pass == 1 && inv) op = pattern(g, a);
            op.valid = true;
            op.we = we;
            op.addr = a;
            op.tp = true;
            run.ops.push_back(op);
            if (!we) run.reads++;
            after_read = !we;
          }
        }
      }
      idle();  // LOOP
    }
    LaneOp end;
    end.tp = true;
    end.sig_load = pass == 0;
    end.sig_check = pass == 1;
    if (pass == 1) run.check_at = run.ops.size();
    run.ops.push_back(end);
  }
  return run;
}

static LaneOp random_pattern(std::mt19937_64& rng) {
  LaneOp code;
  code.lfsr_sel = rng() & 1;
  code.lfsr = static_cast<uint32_t>(rng());
  code.x_even = rng() & 1;
  code.x_odd = rng() & 1;
  return code;
}

// other controllers carry any mix of operations, flags and markers
static void tp_noise(Bench& tb, Stim& s) {
  for (int c = 0; c < kNumCtrl; c++) {
    if (c == s.ctrl_sel) continue;
    LaneOp& l = s.lane[c];
    l = random_lane(tb.rng, SPARE_ROWS > 0);
    l.tp = tb.rng() & 1;
    l.sig_load = tb.rng() % 4 == 0;
    l.sig_check = tb.rng() % 4 == 0;
#ifdef KIND_RF
    l.rd_en = l.valid && l.we && (tb.rng() & 1);
    l.rd_addr = static_cast<uint32_t>(tb.rng() % kWords);
#endif
  }
}

static uint64_t run_tp(Bench& tb, const std::vector<LaneOp>& ops) {
  uint64_t base = tb.now();
  tb.run(static_cast<int>(ops.size()) + 8, [&](int i, Stim& s) {
    s.test_sel = true;
    s.ctrl_sel = kTestCtrl;
    if (i < static_cast<int>(ops.size())) s.lane[kTestCtrl] = ops[i];
    s.func = random_func(tb.rng, kWords);
    tp_noise(tb, s);
  });
  return base;
}

// random live contents, spare I/O bits and spare rows included
static void fill_random(Bench& tb) {
#ifdef KIND_SRAM
  for (auto& w : tb.macro.main_cells) w = random_word(tb.rng, MACRO_W);
  for (auto& w : tb.macro.spare_cells) w = random_word(tb.rng, MACRO_W);
#else
  for (auto& w : tb.macro.cells) w = random_word(tb.rng, DATA_W);
#endif
}

#ifdef KIND_SRAM
using Contents = std::pair<std::vector<Word>, std::vector<Word>>;
static Contents contents(const Bench& tb) { return {tb.macro.main_cells, tb.macro.spare_cells}; }
#else
using Contents = std::vector<Word>;
static Contents contents(const Bench& tb) { return tb.macro.cells; }
#endif

// dyn_fail cycle of a sig_check given in cycle `base + index`
static uint64_t sig_fail_cycle(uint64_t base, size_t index) { return base + index + 1 + kFailDly; }

static void tp_tests() {
  add("tp_march_restores", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    Contents before = contents(tb);
    const int words = 64;
    const int backgrounds = 2;
    std::vector<std::vector<LaneOp>> codes(backgrounds);
    for (auto& list : codes)
      for (int a = 0; a < words; a++) list.push_back(random_pattern(tb.rng));
    TpRun run = tp_program(kTpMarchCp, words, backgrounds,
                           [&](int g, uint32_t a) { return codes[g][a]; });
    // cost of the two passes, B x (26N + 2) + 2
    tb.check(run.ops.size() == static_cast<size_t>(backgrounds * (26 * words + 2) + 2),
             "program of %zu cycles", run.ops.size());
    run_tp(tb, run.ops);
    tb.check(contents(tb) == before, "contents changed by the transparent test");
    // nine reads per word and background in each pass
    uint64_t reads = 18ull * words * backgrounds;
    tb.check(tb.tp_reads == run.reads && tb.tp_reads == reads,
             "%llu transparent reads, expected %llu", (unsigned long long)tb.tp_reads,
             (unsigned long long)reads);
    tb.check(tb.tp_bypass_writes == tb.tp_writes && tb.tp_writes == 4ull * words * backgrounds,
             "%llu transparent writes, %llu from the bypass", (unsigned long long)tb.tp_writes,
             (unsigned long long)tb.tp_bypass_writes);
    tb.check(tb.sig_checks == 1 && tb.dyn_fails == 0 && tb.results == 0 && !tb.fail_sticky(),
             "good memory gave %llu fails and %llu compares", (unsigned long long)tb.dyn_fails,
             (unsigned long long)tb.results);
  });

  // Writes after writes and frozen cycles take the held word register.
  add("tp_held_register", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    Contents before = contents(tb);
    const int words = 48;
    const std::vector<TpElement> elements = {
        {false, {{false, false}, {true, true}, {true, true}, {false, true}}},
        {true, {{false, true}, {true, false}, {false, false}, {true, true}, {true, false}}},
        {false, {{false, false}}},
    };
    std::vector<std::vector<LaneOp>> codes(3);
    for (auto& list : codes)
      for (int a = 0; a < words; a++) list.push_back(random_pattern(tb.rng));
    std::mt19937_64 gaps(tb.rng());
    TpRun run =
        tp_program(elements, words, 3, [&](int g, uint32_t a) { return codes[g][a]; }, &gaps);
    run_tp(tb, run.ops);
    tb.check(contents(tb) == before, "contents changed by the transparent test");
    tb.check(tb.tp_writes - tb.tp_bypass_writes > 100 && tb.tp_bypass_writes > 100,
             "%llu writes, %llu from the bypass", (unsigned long long)tb.tp_writes,
             (unsigned long long)tb.tp_bypass_writes);
    tb.check(tb.dyn_fails == 0 && !tb.fail_sticky(), "good memory failed");
  });

  add("tp_fault_signature", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    const int words = 32;
    uint32_t word = static_cast<uint32_t>(tb.rng() % words);
    int bit = static_cast<int>(tb.rng() % DATA_W);
    tb.macro.stuck.push_back({false, word, bit, static_cast<bool>(tb.rng() & 1)});
    LaneOp solid;
    solid.x_even = true;
    solid.x_odd = true;
    TpRun run = tp_program(kTpMarchCp, words, 1, [&](int, uint32_t) { return solid; });
    size_t seen_before = tb.fails_seen.size();
    uint64_t base = run_tp(tb, run.ops);
    auto fail = tb.fails_seen.find(sig_fail_cycle(base, run.check_at));
    tb.check(tb.fails_seen.size() == seen_before + 1 && fail != tb.fails_seen.end(),
             "stuck bit %d of word %u: %zu fails, none at the compare", bit, word,
             tb.fails_seen.size() - seen_before);
    if (fail != tb.fails_seen.end())
      tb.check(fail->second.any() && !fail->second.any_in(64, MACRO_W),
               "fail_vec %s outside bits 63:0", fail->second.hex().c_str());
    tb.check(tb.sig_fails == 1 && tb.results == 0 && tb.fail_sticky(),
             "signature fail not flagged");
    tb.run(3, [&](int i, Stim& s) { s.clear_fail = i == 0; });
    tb.check(!tb.fail_sticky(), "fail_sticky survived clear_fail");
  });

  // Reads with any pattern and any read data never reach the comparator.
  add("tp_reads_not_compared", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    std::vector<LaneOp> ops;
    for (int i = 0; i < 2000; i++) {
      LaneOp op = random_pattern(tb.rng);
      op.valid = tb.rng() % 4 != 0;
      op.tp = true;
      op.addr = static_cast<uint32_t>(tb.rng() % 64);
      ops.push_back(op);
    }
    run_tp(tb, ops);
    tb.check(tb.tp_reads > 1000 && tb.results == 0 && tb.dyn_fails == 0 && !tb.fail_sticky(),
             "%llu transparent reads gave %llu compares and %llu fails",
             (unsigned long long)tb.tp_reads, (unsigned long long)tb.results,
             (unsigned long long)tb.dyn_fails);
  });

  // The group start clears both the signature and the predicted register.
  // Each case below ends with one compare, which fails only in the first.
  add("tp_start_clears", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    std::vector<LaneOp> reads;
    for (uint32_t a = 0; a < 16; a++) {
      LaneOp op;
      op.valid = true;
      op.tp = true;
      op.addr = a;
      reads.push_back(op);
    }
    LaneOp load;
    load.sig_load = true;
    LaneOp check;
    check.sig_check = true;
    auto restart = [&] { tb.run(6, [&](int, Stim& s) { s.ctrl_sel = kTestCtrl; }); };
    for (int c = 0; c < 3; c++) {
      uint64_t fails_before = tb.sig_fails;
      std::vector<LaneOp> ops = reads;
      if (c == 0) {
        ops.push_back(load);
        ops.push_back(check);
        run_tp(tb, ops);
      } else if (c == 1) {
        ops.push_back(load);
        run_tp(tb, ops);
        restart();
        run_tp(tb, {check});
      } else {
        run_tp(tb, ops);
        restart();
        ops.push_back(load);
        ops.insert(ops.end(), reads.begin(), reads.end());
        ops.push_back(check);
        run_tp(tb, ops);
      }
      uint64_t fails = tb.sig_fails - fails_before;
      tb.check(fails == (c == 0 ? 1u : 0u), "case %d: %llu signature fails", c,
               (unsigned long long)fails);
    }
  });

  // Markers count only from the selected controller while the group runs.
  add("tp_markers_selected", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    tb.run(3000, [&](int i, Stim& s) {
      s.test_sel = (i / 250) % 2 == 0;
      s.ctrl_sel = kTestCtrl;
      tp_noise(tb, s);
      LaneOp& op = s.lane[kTestCtrl];
      op.tp = true;
      op.valid = tb.rng() % 3 == 0;
      op.we = false;
      op.addr = static_cast<uint32_t>(tb.rng() % 32);
      if (!s.test_sel && tb.rng() % 8 == 0) {
        op.valid = false;
        op.sig_load = tb.rng() & 1;
        op.sig_check = !op.sig_load;
      }
    });
    tb.check(tb.tp_reads > 300 && tb.sig_checks == 0 && tb.dyn_fails == 0,
             "%llu reads, %llu checks, %llu fails", (unsigned long long)tb.tp_reads,
             (unsigned long long)tb.sig_checks, (unsigned long long)tb.dyn_fails);
    LaneOp read;
    read.valid = true;
    read.tp = true;
    LaneOp load;
    load.sig_load = true;
    LaneOp check;
    check.sig_check = true;
    run_tp(tb, {load, read, check});
    tb.check(tb.sig_fails == 1, "%llu signature fails from the selected lane",
             (unsigned long long)tb.sig_fails);
  });

  add("tp_random_mix", [](Bench& tb) {
    tb.reset();
    fill_random(tb);
    for (int k = 0; k < 4; k++)
      tb.macro.stuck.push_back({false, static_cast<uint32_t>(tb.rng() % 16),
                                static_cast<int>(tb.rng() % MACRO_W),
                                static_cast<bool>(tb.rng() & 1)});
    Stim last;
    tb.run(12000, [&](int i, Stim& s) {
      s.rst_n = (i % 3000) != 2999;
      s.test_sel = (i / 400) % 4 != 0;
      s.ctrl_sel = (i / 1000) % kNumCtrl;
      s.scan_mode = (i / 700) % 7 == 6;
      s.scan_iso_mode = (i / 1100) % 4;
      s.clear_fail = tb.rng() % 300 == 0;
      s.func = random_func(tb.rng, 16);
      tp_noise(tb, s);
      LaneOp& op = s.lane[s.ctrl_sel];
      op = random_lane(tb.rng, SPARE_ROWS > 0);
      op.addr %= 16;
      op.tp = tb.rng() % 4 != 0;
      op.sig_load = tb.rng() % 24 == 0;
      op.sig_check = !op.sig_load && tb.rng() % 24 == 0;
#ifdef KIND_RF
      op.rd_en = op.valid && op.we && (tb.rng() & 1);
      op.rd_addr = static_cast<uint32_t>(tb.rng() % 16);
#endif
      // a marker carries no operation, and a transparent write never
      // follows a transparent read without an idle cycle
      const LaneOp& before = last.lane[last.ctrl_sel];
      bool after_tp_read = before.valid && !before.we && before.tp;
      if (op.sig_load || op.sig_check || (after_tp_read && op.we && op.tp)) op.valid = false;
      last = s;
    });
    tb.check(tb.tp_reads > 1000 && tb.tp_writes > 600 && tb.tp_bypass_writes > 50 &&
                 tb.results > 300 && tb.sig_fails > 20,
             "mix too thin: %llu reads, %llu writes, %llu from the bypass, %llu signature fails",
             (unsigned long long)tb.tp_reads, (unsigned long long)tb.tp_writes,
             (unsigned long long)tb.tp_bypass_writes, (unsigned long long)tb.sig_fails);
  });

#ifdef KIND_SRAM
  // Spare I/O bits keep their contents, a fault in an unused one is not in
  // the signature, and a repaired bit stays in its spare column.
  add("tp_spare_io_kept", [](Bench& tb) {
    tb.reset();
    Repair rep;
    rep.col_en = 1;
    rep.col[0] = static_cast<uint32_t>(tb.rng() % DATA_W);
    load_repair(tb, rep);
    fill_random(tb);
    const int words = 32;
    tb.macro.stuck.push_back({false, static_cast<uint32_t>(tb.rng() % words), DATA_W + SPARE_IO - 1,
                              static_cast<bool>(tb.rng() & 1)});
    Contents before = contents(tb);
    std::vector<std::vector<LaneOp>> codes(2);
    for (auto& list : codes)
      for (int a = 0; a < words; a++) list.push_back(random_pattern(tb.rng));
    TpRun run = tp_program(kTpMarchCp, words, 2, [&](int g, uint32_t a) { return codes[g][a]; });
    run_tp(tb, run.ops);
    tb.check(contents(tb) == before, "contents changed by the transparent test");
    tb.check(tb.tp_writes > 0 && tb.dyn_fails == 0 && !tb.fail_sticky() && !tb.spare_fail_sticky(),
             "spare I/O fault reached the signature");
  });
#endif
}
#endif


#ifdef KIND_SRAM
// ============================================================================
// ECC-aware test
// ============================================================================
static LaneOp solid_code(bool value) {
  LaneOp code;
  code.x_even = value;
  code.x_odd = value;
  return code;
}

static LaneOp ecc_access(bool we, uint32_t addr, const LaneOp& code, bool corr, bool spare = false) {
  LaneOp op = ecc_op(code, corr);
  op.valid = true;
  op.we = we;
  op.addr = addr;
  op.spare = spare;
  return op;
}

// other controllers carry random ECC flags and check bits
static void ecc_noise(Bench& tb, Stim& s) {
  for (int c = 0; c < kNumCtrl; c++) {
    if (c == s.ctrl_sel) continue;
    s.lane[c] = random_lane(tb.rng, true);
    s.lane[c].ecc = tb.rng() & 1;
    s.lane[c].ecc_corr = tb.rng() & 1;
    s.lane[c].chk = static_cast<uint32_t>(tb.rng());
  }
}

static uint64_t run_lane(Bench& tb, const std::vector<LaneOp>& ops) {
  uint64_t base = tb.now();
  tb.run(static_cast<int>(ops.size()) + 8, [&](int i, Stim& s) {
    s.test_sel = true;
    s.ctrl_sel = kTestCtrl;
    if (i < static_cast<int>(ops.size())) s.lane[kTestCtrl] = ops[i];
    ecc_noise(tb, s);
  });
  return base;
}

// dyn_fail cycle of the operation at `index` of a run that started at `base`
static uint64_t op_fail_cycle(uint64_t base, size_t index) { return base + index + 1 + kFailDly; }

// fail vector seen for the operation, or an empty word when it did not fail
static Word fail_of(const Bench& tb, uint64_t base, size_t index) {
  auto it = tb.fails_seen.find(op_fail_cycle(base, index));
  return it == tb.fails_seen.end() ? Word() : it->second;
}

static Word bit_word(int b) {
  Word v;
  v.set(b, true);
  return v;
}

static uint32_t capture_word(uint32_t addr, bool pass, const int cls[2]) {
  return (1u << 31) | (static_cast<uint32_t>(cls[1]) << 18) | (static_cast<uint32_t>(cls[0]) << 16) |
         (static_cast<uint32_t>(pass) << 13) | addr;
}

// stuck cell of code word w, bit j, at the inverse of what an ECC write of
// the solid code of value v stores there
static void stick(Bench& tb, uint32_t word, int w, int j, bool v, bool spare_row = false) {
  int b = kCodeW * w + j;
  bool stored = lane_word(ecc_op(solid_code(v), false), MACRO_W).get(b);
  tb.macro.stuck.push_back({spare_row, word, b, !stored});
}

// random data bit of a random code word, with the solid value of the code
static int random_code_word(Bench& tb) { return static_cast<int>(tb.rng() % kEccWords); }

static void ecc_tests() {
  // The encoding tables of the specification follow from its matrix: E, O
  // and the LFSR bytes G_w(L).
  add("ecc_lane_check_bits", [](Bench& tb) {
    static const char kLfsrBytes[2][200] = {
        "63 63 7d 8d 96 93 9f 93 96 8d b1 b1 be 88 88 88 "
        "99 82 f5 fa 87 8d 96 a9 55 72 2d aa a5 bb a6 ed",
        "55 72 2d aa a5 bb a6 ed 63 63 7d 8d 96 93 9f 93 "
        "96 8d b1 b1 be 88 88 88 99 82 f5 fa 87 8d 96 a9"};
    for (int w = 0; w < kEccWords; w++) {
      tb.check(ecc_check_bits(expand(solid_code(true), DATA_W), w) == 0,
               "all-ones data of code word %d does not encode to zero", w);
      LaneOp even;
      even.x_even = true;
      LaneOp odd;
      odd.x_odd = true;
      tb.check(ecc_check_bits(expand(even, DATA_W), w) == 0 &&
                   ecc_check_bits(expand(odd, DATA_W), w) == 0,
               "E or O of code word %d is not zero", w);
      std::istringstream in(kLfsrBytes[w]);
      for (int k = 0; k < 32; k++) {
        unsigned want = 0;
        in >> std::hex >> want;
        LaneOp code;
        code.lfsr_sel = true;
        code.lfsr = 1u << k;
        unsigned got = ecc_check_bits(expand(code, DATA_W), w);
        tb.check(got == want, "G_%d of L bit %d is %02x, table %02x", w, k, got, want);
      }
    }
    tb.check(kEccWords > 0, "no code words");
  });

  add("ecc_write_code_word", [](Bench& tb) {
    tb.reset();
    std::vector<LaneOp> ops;
    for (int i = 0; i < 300; i++) {
      LaneOp code = random_code(tb.rng);
      bool corr = tb.rng() & 1;
      uint32_t a = static_cast<uint32_t>(tb.rng() % 64);
      ops.push_back(ecc_access(true, a, code, corr));
      ops.push_back(ecc_access(false, a, code, corr));
    }
    run_lane(tb, ops);
    tb.check(tb.ecc_code_writes == 300, "%llu ECC writes checked",
             (unsigned long long)tb.ecc_code_writes);
    tb.check(tb.dyn_fails == 0 && tb.ecc_count() == 0 && tb.ecc_capture() == 0,
             "good memory gave %llu fails, counts %08x", (unsigned long long)tb.dyn_fails,
             tb.ecc_count());
  });

  add("ecc_stuck_data_bit", [](Bench& tb) {
    tb.reset();
    int w = random_code_word(tb);
    int j = static_cast<int>(tb.rng() % 64);
    bool v = tb.rng() & 1;
    stick(tb, 5, w, j, v);
    std::vector<LaneOp> ops = {ecc_access(true, 5, solid_code(v), false),
                               ecc_access(false, 5, solid_code(v), false)};
    uint64_t base = run_lane(tb, ops);
    tb.check(fail_of(tb, base, 1) == bit_word(kCodeW * w + j), "read of the stuck bit logged %s",
             fail_of(tb, base, 1).hex().c_str());
    int cls[2] = {0, 0};
    cls[w] = kCorrectable;
    tb.check(tb.ecc_count() == 1, "ecc_count %08x", tb.ecc_count());
    tb.check(tb.ecc_capture() == capture_word(5, true, cls), "ecc_capture %08x", tb.ecc_capture());
    tb.check(tb.ecc_syndrome_word() == static_cast<uint32_t>(ecc_columns()[j]) << (8 * w),
             "ecc_syndrome %04x for bit %d", tb.ecc_syndrome_word(), j);
    tb.check(tb.fail_sticky(), "stuck data bit did not fail");
  });

  add("ecc_stuck_check_bit", [](Bench& tb) {
    tb.reset();
    int w = random_code_word(tb);
    int i = static_cast<int>(tb.rng() % 8);
    LaneOp code = random_code(tb.rng);
    LaneOp op = ecc_access(true, 9, code, false);
    bool v = (op.chk >> (8 * w + i)) & 1;
    tb.macro.stuck.push_back({false, 9, kCodeW * w + 64 + i, !v});
    uint64_t base = run_lane(tb, {op, ecc_access(false, 9, code, false)});
    tb.check(fail_of(tb, base, 1) == bit_word(kCodeW * w + 64 + i), "read logged %s",
             fail_of(tb, base, 1).hex().c_str());
    int cls[2] = {0, 0};
    cls[w] = kCorrectable;
    tb.check(tb.ecc_count() == 1 && tb.ecc_capture() == capture_word(9, true, cls),
             "count %08x, capture %08x", tb.ecc_count(), tb.ecc_capture());
    tb.check(tb.ecc_syndrome_word() == (1u << i) << (8 * w), "ecc_syndrome %04x",
             tb.ecc_syndrome_word());
  });

  // Five words with one new cell each, the first with a second cell above
  // it in the same code word. Only the lowest cell of the first word and
  // the cells of the next three are tolerated.
  add("ecc_tolerate_fill", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    int w[5];
    int j[5];
    for (int k = 0; k < 5; k++) {
      w[k] = random_code_word(tb);
      j[k] = static_cast<int>(tb.rng() % 70);
      stick(tb, 10 + k, w[k], j[k], v);
    }
    stick(tb, 10, w[0], j[0] + 1, v);
    std::vector<LaneOp> ops;
    for (int k = 0; k < 5; k++) ops.push_back(ecc_access(true, 10 + k, solid_code(v), true));
    for (int pass = 0; pass < 2; pass++)
      for (int k = 0; k < 5; k++) ops.push_back(ecc_access(false, 10 + k, solid_code(v), true));
    uint64_t base = run_lane(tb, ops);
    for (int pass = 0; pass < 2; pass++) {
      size_t first = 5 + 5 * pass;
      tb.check(fail_of(tb, base, first) == bit_word(kCodeW * w[0] + j[0] + 1),
               "word 10 logged %s", fail_of(tb, base, first).hex().c_str());
      for (int k = 1; k < 4; k++)
        tb.check(!fail_of(tb, base, first + k).any(), "tolerated word %d failed", 10 + k);
      tb.check(fail_of(tb, base, first + 4) == bit_word(kCodeW * w[4] + j[4]),
               "fifth word logged %s", fail_of(tb, base, first + 4).hex().c_str());
    }
    tb.check(tb.ecc_tolerated() == 4, "%u tolerated cells", tb.ecc_tolerated());
    tb.check(tb.ecc_count() == ((2u << 16) | 8u), "ecc_count %08x", tb.ecc_count());
    tb.check(tb.fail_sticky(), "the fifth word did not fail");
  });

  add("ecc_spare_never_tolerated", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    int j = static_cast<int>(tb.rng() % 72);
    stick(tb, 1, 0, j, v, true);
    std::vector<LaneOp> ops = {ecc_access(true, 1, solid_code(v), true, true),
                               ecc_access(false, 1, solid_code(v), true, true),
                               ecc_access(false, 1, solid_code(v), true, true)};
    uint64_t base = run_lane(tb, ops);
    tb.check(fail_of(tb, base, 1) == bit_word(j) && fail_of(tb, base, 2) == bit_word(j),
             "spare-pass reads logged %s and %s", fail_of(tb, base, 1).hex().c_str(),
             fail_of(tb, base, 2).hex().c_str());
    tb.check(tb.ecc_tolerated() == 0, "spare pass added %u cells", tb.ecc_tolerated());
    tb.check(tb.spare_fail_sticky() && !tb.fail_sticky(), "spare fail %d, fail %d",
             tb.spare_fail_sticky(), tb.fail_sticky());
    int cls[2] = {kCorrectable, 0};
    tb.check(tb.ecc_count() == 2 && tb.ecc_capture() == capture_word(1, false, cls),
             "count %08x, capture %08x", tb.ecc_count(), tb.ecc_capture());
  });

  // Reads of one word in consecutive cycles, the first adding the cell.
  add("ecc_back_to_back", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    stick(tb, 20, random_code_word(tb), static_cast<int>(tb.rng() % 72), v);
    stick(tb, 21, random_code_word(tb), static_cast<int>(tb.rng() % 72), v);
    int cells = 2;
    if (kEccWords > 1) {
      stick(tb, 22, 0, static_cast<int>(tb.rng() % 72), v);
      stick(tb, 22, 1, static_cast<int>(tb.rng() % 72), v);
      cells = 4;
    }
    std::vector<LaneOp> ops;
    for (uint32_t a = 20; a <= 22; a++) ops.push_back(ecc_access(true, a, solid_code(v), true));
    for (uint32_t a : {20u, 20u, 20u, 21u, 22u, 21u, 22u, 22u})
      ops.push_back(ecc_access(false, a, solid_code(v), true));
    run_lane(tb, ops);
    tb.check(tb.dyn_fails == 0 && !tb.fail_sticky(), "%llu fails with tolerated cells",
             (unsigned long long)tb.dyn_fails);
    tb.check(static_cast<int>(tb.ecc_tolerated()) == cells, "%u tolerated cells, expected %d",
             tb.ecc_tolerated(), cells);
    tb.check(tb.ecc_removed_reads >= 5, "%llu reads had a cell removed",
             (unsigned long long)tb.ecc_removed_reads);
  });

  add("ecc_count_saturation", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    stick(tb, 30, 0, 3, v);
    stick(tb, 31, 0, 4, v);
    stick(tb, 31, 0, 5, v);
    const int reads = 65540;
    for (uint32_t a : {30u, 31u}) {
      std::vector<LaneOp> ops = {ecc_access(true, a, solid_code(v), false)};
      for (int i = 0; i < reads; i++) ops.push_back(ecc_access(false, a, solid_code(v), false));
      run_lane(tb, ops);
      if (a == 30) {
        tb.check(tb.ecc_count() == 0xffffu, "ecc_count %08x after %d correctable reads",
                 tb.ecc_count(), reads);
      }
    }
    tb.check(tb.ecc_count() == 0xffffffffu, "ecc_count %08x after %d uncorrectable reads",
             tb.ecc_count(), reads);
  });

  add("ecc_capture_replace_once", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    stick(tb, 40, 0, 7, v);
    stick(tb, 41, 0, 1, v);
    stick(tb, 41, 0, 66, v);
    stick(tb, 42, 0, 2, v);
    stick(tb, 42, 0, 3, v);
    stick(tb, 43, 0, 9, v);
    std::vector<LaneOp> ops;
    for (uint32_t a = 40; a <= 43; a++) ops.push_back(ecc_access(true, a, solid_code(v), false));
    for (uint32_t a : {40u, 43u})
      ops.push_back(ecc_access(false, a, solid_code(v), false));
    run_lane(tb, ops);
    int cor[2] = {kCorrectable, 0};
    tb.check(tb.ecc_capture() == capture_word(40, true, cor), "first capture %08x",
             tb.ecc_capture());
    run_lane(tb, {ecc_access(false, 41, solid_code(v), false), ecc_access(false, 42, solid_code(v), false),
                  ecc_access(false, 40, solid_code(v), false)});
    int unc[2] = {kUncorrectable, 0};
    tb.check(tb.ecc_capture() == capture_word(41, true, unc), "replaced capture %08x",
             tb.ecc_capture());
    uint32_t syndrome = ecc_columns()[1] ^ ecc_columns()[66];
    tb.check(tb.ecc_syndrome_word() == syndrome, "ecc_syndrome %04x, expected %04x",
             tb.ecc_syndrome_word(), syndrome);
    tb.check(tb.ecc_count() == ((2u << 16) | 3u), "ecc_count %08x", tb.ecc_count());
  });

  // clear_fail empties counts and capture and leaves the table
  add("ecc_clear_fail", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    stick(tb, 50, 0, 11, v);
    stick(tb, 51, 0, 12, v);
    stick(tb, 51, 0, 13, v);
    run_lane(tb, {ecc_access(true, 50, solid_code(v), true), ecc_access(true, 51, solid_code(v), true),
                  ecc_access(false, 50, solid_code(v), true), ecc_access(false, 51, solid_code(v), true)});
    tb.check(tb.ecc_count() == ((1u << 16) | 1u) && (tb.ecc_capture() >> 31) &&
                 tb.ecc_tolerated() == 2,
             "before clear: count %08x, capture %08x, %u cells", tb.ecc_count(), tb.ecc_capture(),
             tb.ecc_tolerated());
    tb.run(3, [&](int i, Stim& s) { s.clear_fail = i == 0; });
    tb.check(tb.ecc_count() == 0 && tb.ecc_capture() == 0 && tb.ecc_syndrome_word() == 0,
             "after clear: count %08x, capture %08x", tb.ecc_count(), tb.ecc_capture());
    tb.check(tb.ecc_tolerated() == 2, "clear_fail changed the table to %u cells",
             tb.ecc_tolerated());
  });

  add("ecc_ra_clear", [](Bench& tb) {
    tb.reset();
    bool v = tb.rng() & 1;
    for (uint32_t a = 60; a < 65; a++) stick(tb, a, 0, static_cast<int>(a - 60), v);
    std::vector<LaneOp> ops;
    for (uint32_t a = 60; a < 65; a++) ops.push_back(ecc_access(true, a, solid_code(v), true));
    for (uint32_t a = 60; a < 64; a++) ops.push_back(ecc_access(false, a, solid_code(v), true));
    run_lane(tb, ops);
    tb.check(tb.ecc_tolerated() == 4 && tb.dyn_fails == 0, "%u cells, %llu fails",
             tb.ecc_tolerated(), (unsigned long long)tb.dyn_fails);
    tb.run(3, [&](int i, Stim& s) { s.ra_clear = i == 0; });
    tb.check(tb.ecc_tolerated() == 0, "ra_clear left %u cells", tb.ecc_tolerated());
    run_lane(tb, {ecc_access(false, 64, solid_code(v), true)});
    tb.check(tb.ecc_tolerated() == 1 && tb.dyn_fails == 0, "fifth word after the clear: %u cells, "
             "%llu fails", tb.ecc_tolerated(), (unsigned long long)tb.dyn_fails);
  });

  // The transparent tests run on contents that are code words.
  auto encode_contents = [](Bench& tb) {
    fill_random(tb);
    for (auto& word : tb.macro.main_cells) word = encode_word(word);
  };
  auto tp_ecc = [](std::vector<LaneOp> ops, bool corr) {
    for (auto& op : ops) {
      bool valid = op.valid;
      op = ecc_op(op, corr);
      op.valid = valid;
    }
    return ops;
  };

  add("ecc_tp_syndrome_fail", [=](Bench& tb) {
    tb.reset();
    encode_contents(tb);
    const int words = 32;
    int w = random_code_word(tb);
    // the live word holds the other value in both cells, so its reads are
    // uncorrectable and those after the inverting writes correctable
    Word& live = tb.macro.main_cells[7];
    live.set(kCodeW * w + 3, true);
    live.set(kCodeW * w + 40, false);
    live = encode_word(live);
    tb.macro.stuck.push_back({false, 7, kCodeW * w + 3, false});
    tb.macro.stuck.push_back({false, 7, kCodeW * w + 40, true});
    TpRun run = tp_program(kTpMarchCp, words, 1, [](int, uint32_t) { return solid_code(true); });
    run_tp(tb, tp_ecc(run.ops, false));
    tb.check(tb.ecc_tp_fails > 0 && tb.fail_sticky() && tb.results == 0,
             "%llu syndrome fails, %llu compare results", (unsigned long long)tb.ecc_tp_fails,
             (unsigned long long)tb.results);
    // every syndrome fail was checked against its syndromes in fail_vec
    tb.check((tb.ecc_count() >> 16) != 0 && (tb.ecc_capture() >> 31) &&
                 ((tb.ecc_capture() >> 13) & 1) &&
                 (tb.ecc_capture() & 0x1fff) == 7,
             "count %08x, capture %08x", tb.ecc_count(), tb.ecc_capture());
  });

  add("ecc_tp_corrected_signature", [=](Bench& tb) {
    for (bool corr : {true, false}) {
      tb.reset();
      encode_contents(tb);
      tb.fails_seen.clear();
      uint64_t sig_fails = tb.sig_fails;
      uint64_t dyn_fails = tb.dyn_fails;
      int w = random_code_word(tb);
      // a data cell, since the solid pattern never flips a check cell
      tb.macro.stuck.push_back({false, 5, kCodeW * w + static_cast<int>(tb.rng() % 64),
                                static_cast<bool>(tb.rng() & 1)});
      TpRun run = tp_program(kTpMarchCp, 16, 1, [](int, uint32_t) { return solid_code(true); });
      run_tp(tb, tp_ecc(run.ops, corr));
      if (corr) {
        tb.check(tb.dyn_fails == dyn_fails && !tb.fail_sticky(),
                 "corrected stuck cell gave %llu fails", (unsigned long long)(tb.dyn_fails - dyn_fails));
        tb.check((tb.ecc_count() & 0xffff) > 0, "no correctable read, count %08x", tb.ecc_count());
      } else {
        tb.check(tb.dyn_fails > dyn_fails && tb.fail_sticky() && tb.sig_fails > sig_fails,
                 "stuck cell without ECC_CORRECT: %llu fails, %llu signature fails",
                 (unsigned long long)(tb.dyn_fails - dyn_fails),
                 (unsigned long long)(tb.sig_fails - sig_fails));
      }
    }
  });

  add("ecc_random_mix", [](Bench& tb) {
    tb.reset();
    for (int k = 0; k < 10; k++)
      tb.macro.stuck.push_back({SPARE_ROWS > 0 && (tb.rng() % 4 == 0),
                                static_cast<uint32_t>(tb.rng() % 16),
                                static_cast<int>(tb.rng() % MACRO_W), static_cast<bool>(tb.rng() & 1)});
    tb.run(20000, [&](int i, Stim& s) {
      s.test_sel = (i / 400) % 5 != 0;
      s.ctrl_sel = kTestCtrl;
      s.clear_fail = i % 5000 == 4999;
      s.ra_clear = i % 7000 == 6999;
      ecc_noise(tb, s);
      LaneOp code = random_code(tb.rng);
      LaneOp op = ecc_access(tb.rng() & 1, static_cast<uint32_t>(tb.rng() % 16), code,
                             (i / 3000) % 2 == 0, tb.rng() % 4 == 0);
      op.valid = tb.rng() % 4 != 0;
      op.ecc = (i / 1000) % 4 != 3;
      s.lane[kTestCtrl] = op;
    });
    tb.check(tb.ecc_reads > 3000 && tb.ecc_removed_reads > 20 && tb.ecc_state_checks > 19000,
             "mix too thin: %llu ECC reads, %llu with removed cells",
             (unsigned long long)tb.ecc_reads, (unsigned long long)tb.ecc_removed_reads);
  });
}
#endif

// ============================================================================
// Margin sweep
// ============================================================================
// A sweep on the lane: an entry slot sets the first step's value and G-1
// idle slots follow, then come the step's ops and its main-pass END, which
// sets the next step's value or exits. Idle slots stand for pauses and
// freezes, which may fall anywhere, gaps included.
struct Sweep {
  std::vector<LaneOp> slots;
  std::vector<int> slot_step;   // position in steps of each slot
  size_t entry = 0;             // entry slot
  std::vector<size_t> ends;     // END slot of each step
  std::vector<int> steps;       // bit index of each step
  std::vector<uint32_t> values; // setting of each step
};

// ops of one step: a March on the writable kinds, reads in address order on
// the ROM
static std::vector<LaneOp> step_body(std::mt19937_64& rng, int words) {
#ifdef KIND_ROM
  (void)rng;
  std::vector<LaneOp> ops;
  for (int a = 0; a < words; a++) {
    LaneOp op;
    op.valid = true;
    op.addr = static_cast<uint32_t>(a);
    ops.push_back(op);
  }
  return ops;
#else
  March m;
  m.build(words, random_code(rng), false);
  return m.ops;
#endif
}

// pause_pct is the chance in percent of an idle stretch before each slot
static Sweep build_sweep(std::mt19937_64& rng, uint32_t mask, int gap, int words, int pause_pct) {
  Sweep sw;
  for (int k = 0; k < 4; k++) {
    if ((mask >> k) & 1) {
      sw.steps.push_back(k);
      sw.values.push_back(static_cast<uint32_t>(rng() & kMarginMask));
    }
  }
  auto push = [&](const LaneOp& op, int pos) {
    if (pause_pct > 0 && static_cast<int>(rng() % 100) < pause_pct) {
      for (int n = 1 + static_cast<int>(rng() % 5); n > 0; n--) {
        sw.slots.push_back(LaneOp());
        sw.slot_step.push_back(pos);
      }
    }
    sw.slots.push_back(op);
    sw.slot_step.push_back(pos);
  };
  auto gap_slots = [&](int pos) {
    for (int n = 1; n < gap; n++) push(LaneOp(), pos);
  };

  LaneOp entry;
  entry.mgn_set = true;
  entry.mgn_value = sw.values[0];
  entry.mgn_step = static_cast<uint32_t>(sw.steps[0]);
  push(entry, 0);
  sw.entry = sw.slots.size() - 1;
  gap_slots(0);
  for (size_t i = 0; i < sw.steps.size(); i++) {
    int pos = static_cast<int>(i);
    for (LaneOp op : step_body(rng, words)) {
      op.mgn_step = static_cast<uint32_t>(sw.steps[i]);
      push(op, pos);
    }
    LaneOp end;
    end.mgn_end = true;
    end.mgn_step = static_cast<uint32_t>(sw.steps[i]);
    bool last = i + 1 == sw.steps.size();
    if (last) {
      end.mgn_exit = true;
    } else {
      end.mgn_set = true;
      end.mgn_value = sw.values[i + 1];
    }
    push(end, pos);
    sw.ends.push_back(sw.slots.size() - 1);
    if (!last) gap_slots(pos + 1);
  }
  return sw;
}

// lanes of other controllers carry random markers
static void margin_noise(Bench& tb, Stim& s) {
  for (int c = 0; c < kNumCtrl; c++) {
    if (c == s.ctrl_sel) continue;
    LaneOp& l = s.lane[c];
    l = random_lane(tb.rng, SPARE_ROWS > 0);
    l.mgn_set = tb.rng() % 4 == 0;
    l.mgn_exit = tb.rng() % 4 == 0;
    l.mgn_end = tb.rng() % 4 == 0;
    l.mgn_value = static_cast<uint32_t>(tb.rng() & kMarginMask);
    l.mgn_step = static_cast<uint32_t>(tb.rng() & 3);
  }
}

// functional traffic, or a write (a read on the ROM) to a new word every cycle
static FuncReq margin_func(Bench& tb, bool writes) {
  FuncReq f = random_func(tb.rng, 8);
  if (writes) {
    f.ce = true;
    f.we = true;
    f.wen = true;
    f.ren = false;
    f.addr = static_cast<uint32_t>(tb.now() % kWords);
    f.wmask = span(0, DATA_W);
  }
  return f;
}

struct SweepRun {
  uint64_t base = 0; // slot i is on the lane bus in base + i, at the pins one cycle later
  uint64_t drop = 0; // first cycle with test_sel low
  std::map<uint64_t, FuncReq> func;
  std::map<uint64_t, uint32_t> func_margin;
};

// Runs the sweep with a new functional margin every cycle. test_sel falls
// `tail` cycles after the last slot, or in slot drop_at, and the lane bus of
// the controller carries random slots from then on.
static SweepRun run_sweep(Bench& tb, const Sweep& sw, int gap, int tail, int drop_at, bool writes,
                          int after, const std::function<void(int, Stim&)>& extra = nullptr) {
  SweepRun r;
  r.base = tb.now();
  const int slots = static_cast<int>(sw.slots.size());
  const int drop = drop_at >= 0 ? drop_at : slots + tail;
  r.drop = r.base + static_cast<uint64_t>(drop);
  tb.run(drop + after, [&](int i, Stim& s) {
    s.test_sel = i < drop;
    s.ctrl_sel = kTestCtrl;
    margin_noise(tb, s);
    if (!s.test_sel) {
      s.lane[kTestCtrl] = s.lane[(kTestCtrl + 1) % kNumCtrl];
    } else if (i < slots) {
      s.lane[kTestCtrl] = sw.slots[i];
    } else {
      s.lane[kTestCtrl] = LaneOp();
    }
    s.func = margin_func(tb, writes);
    s.func_margin = static_cast<uint32_t>(tb.rng() & kMarginMask);
    s.margin_gap = static_cast<uint32_t>(gap);
    if (extra) extra(i, s);
    r.func[tb.now()] = s.func;
    r.func_margin[tb.now()] = s.func_margin;
  });
  return r;
}

static uint64_t first_after(const std::vector<uint64_t>& cycles, uint64_t from) {
  for (uint64_t c : cycles)
    if (c >= from) return c;
  return ~0ull;
}

template <typename T>
static size_t count_of(const std::vector<T>& v, size_t from) {
  return v.size() - from;
}

// the pins of every operation carry the setting of its step
static void check_step_values(Bench& tb, const Sweep& sw, const SweepRun& r, size_t upto) {
  for (size_t i = 0; i < std::min(upto, sw.slots.size()); i++) {
    if (!sw.slots[i].valid) continue;
    uint64_t c = r.base + i + 1;
    uint32_t want = sw.values[sw.slot_step[i]];
    tb.check(tb.margin_at(c) == want,
             "op of slot %zu at the pins in cycle %llu with margin %x, step setting %x",
             i, (unsigned long long)c, tb.margin_at(c), want);
  }
}

// The functional request of cycle c-1 is the first op at the pins, in cycle
// c, and a write there has reached the macro.
static void check_hand_back_op(Bench& tb, const SweepRun& r, uint64_t c) {
  uint64_t first = first_after(tb.func_op_cycles, r.drop);
  tb.check(first == c, "first functional op at the pins in cycle %llu, expected %llu",
           (unsigned long long)first, (unsigned long long)c);
  tb.check(first_after(tb.test_op_cycles, r.drop + 1) == ~0ull, "test op after test_sel fell");
#ifndef KIND_ROM
  auto it = r.func.find(c - 1);
  if (it == r.func.end()) {
    tb.check(false, "no functional request recorded for cycle %llu", (unsigned long long)(c - 1));
    return;
  }
  const FuncReq& f = it->second;
#ifdef KIND_SRAM
  Word stored = tb.macro.main_cells[f.addr] & span(0, DATA_W);
#else
  Word stored = tb.macro.cells[f.addr] & span(0, DATA_W);
#endif
  tb.check(stored == (f.wdata & span(0, DATA_W)),
           "functional write of cycle %llu to word %x missing: %s",
           (unsigned long long)(c - 1), f.addr, stored.hex().c_str());
#endif
}

#ifdef KIND_ROM
static uint64_t rom_misr(uint64_t m,
                         uint64_t d) { return (m << 1) ^ ((m >> 63) ? kMisrPoly : 0) ^ d; }

// signature of reads of words 0 to words-1, with the weak cell flipped
static uint64_t rom_signature(const Bench& tb, int words, bool weak) {
  uint64_t m = 0;
  for (int a = 0; a < words; a++) {
    uint64_t d = tb.macro.cells[a].w[0];
    if (weak && static_cast<uint32_t>(a) == tb.macro.weak_word) d ^= 1ull << tb.macro.weak_bit;
    m = rom_misr(m, d);
  }
  return m;
}
#endif

static void margin_tests() {
  // Without markers on the collar's lane the pins are the functional input
  // delayed by one cycle, whatever the other lanes carry.
  add("margin_zero_follows_func", [](Bench& tb) {
    tb.reset();
    tb.run(4000, [&](int i, Stim& s) {
      s.rst_n = (i % 1000) < 995;
      s.test_sel = (i / 150) % 2 == 1;
      s.ctrl_sel = (i / 300) % kNumCtrl;
      s.func = random_func(tb.rng, 16);
      s.func_margin = static_cast<uint32_t>(tb.rng() & kMarginMask);
      s.margin_gap = 1 + static_cast<uint32_t>(tb.rng() % 4);
      margin_noise(tb, s);
      s.lane[s.ctrl_sel] = random_lane(tb.rng, SPARE_ROWS > 0);
      s.lane[s.ctrl_sel].addr %= 16;
    });
    tb.check(tb.margin_sets == 0 && tb.margin_hand_backs == 0 && tb.margin_changes.empty(),
             "collar took the pins without a marker");
    tb.check(tb.margin_checks >= 3999 && tb.margin_func_moves > 2500,
             "margin checks %llu, functional moves %llu", (unsigned long long)tb.margin_checks,
             (unsigned long long)tb.margin_func_moves);
    tb.check(tb.test_reads > 200 && tb.func_ops > 200,
             "traffic too thin: %llu reads, %llu func ops",
             (unsigned long long)tb.test_reads, (unsigned long long)tb.func_ops);
  });

  // Entry, step switches and exit for every gap, with pauses and freezes
  // anywhere. Each change is idle and G idle cycles precede the next op.
  add("margin_sweep_gaps", [](Bench& tb) {
    tb.reset();
    static const uint32_t masks[8] = {0xf, 0x5, 0x8, 0xb, 0x6, 0x1, 0xe, 0x3};
    for (int run = 0; run < 8; run++) {
      int gap = 1 + run % 4;
      Sweep sw = build_sweep(tb.rng, masks[run], gap, 8, 20);
      size_t changes = tb.margin_changes.size();
      size_t backs = tb.hand_backs.size();
      uint64_t sets = tb.margin_sets;
      uint64_t exits = tb.margin_exits;
      SweepRun r = run_sweep(tb, sw, gap, 8, -1, false, 30);
      size_t steps = sw.steps.size();
      tb.check(tb.margin_sets - sets == steps && tb.margin_exits - exits == 1,
               "%llu sets and %llu exits for %zu steps",
               (unsigned long long)(tb.margin_sets - sets),
               (unsigned long long)(tb.margin_exits - exits), steps);
      if (!tb.check_ok(count_of(tb.margin_changes, changes) == steps + 1,
                       "%zu changes for %zu steps",
                       count_of(tb.margin_changes, changes), steps))
        return;
      uint64_t s0 = r.base + sw.entry + 1;
      tb.check(tb.margin_changes[changes] == s0,
               "entry change in cycle %llu, slot at the pins in %llu",
               (unsigned long long)tb.margin_changes[changes], (unsigned long long)s0);
      for (size_t i = 0; i < steps; i++) {
        uint64_t x = r.base + sw.ends[i] + 1;
        tb.check(tb.margin_changes[changes + 1 + i] == x,
                 "END of step %d at the pins in %llu, change in %llu", sw.steps[i],
                 (unsigned long long)x, (unsigned long long)tb.margin_changes[changes + 1 + i]);
      }
      check_step_values(tb, sw, r, sw.slots.size());
      uint64_t e = r.base + sw.ends.back() + 1;
      tb.check(count_of(tb.hand_backs, backs) == 1 && Bench::last_of(tb.hand_backs) == e + gap - 1,
               "hand-back in cycle %llu, exit change in %llu, gap %d",
               (unsigned long long)Bench::last_of(tb.hand_backs), (unsigned long long)e, gap);
    }
    tb.check(tb.margin_aborts == 0, "abort without a fall of test_sel");
    tb.check(tb.margin_gap_ops >= tb.margin_changes.size(), "only %llu ops after %zu changes",
             (unsigned long long)tb.margin_gap_ops, tb.margin_changes.size());
#ifndef KIND_ROM
    tb.check(tb.dyn_fails == 0, "clean sweep failed %llu reads", (unsigned long long)tb.dyn_fails);
#endif
  });

  // test_sel falls in the cycle after the exit END, and a functional op
  // waits exactly G cycles from the change.
  add("margin_exit_hand_back", [](Bench& tb) {
    tb.reset();
    for (int gap = 1; gap <= 4; gap++) {
      Sweep sw = build_sweep(tb.rng, 1 + static_cast<uint32_t>(tb.rng() % 15), gap, 4, 0);
      SweepRun r = run_sweep(tb, sw, gap, 0, -1, true, 12);
      uint64_t e = r.base + sw.ends.back() + 1;
      tb.check(Bench::last_of(tb.margin_changes) == e, "exit change in cycle %llu, expected %llu",
               (unsigned long long)Bench::last_of(tb.margin_changes), (unsigned long long)e);
      for (uint64_t c = e; c < e + gap; c++)
        tb.check(tb.margin_at(c) == r.func_margin[e - 1],
                 "gap cycle %llu: margin %x, functional value %x",
                 (unsigned long long)c, tb.margin_at(c), r.func_margin[e - 1]);
      tb.check(tb.margin_at(e + gap) == r.func_margin[e + gap - 1],
               "margin does not follow after the gap");
      tb.check(Bench::last_of(tb.hand_backs) == e + gap - 1,
               "hand-back in cycle %llu, exit change %llu",
               (unsigned long long)Bench::last_of(tb.hand_backs), (unsigned long long)e);
      check_hand_back_op(tb, r, e + gap);
    }
  });

  // Aborts in the entry gap, in a step gap, at a step's last op and in a
  // freeze after it. The pins return in the first cycle after test_sel
  // falls and a functional write follows G cycles later.
  add("margin_abort", [](Bench& tb) {
    tb.reset();
    for (int run = 0; run < 16; run++) {
      int kind = run % 4;
      int gap = (kind < 2) ? 2 + (run / 4) % 3 : 1 + (run / 4) % 4;
      Sweep sw = build_sweep(tb.rng, 0x3 | (static_cast<uint32_t>(tb.rng()) & 0xc), gap, 4, 0);
      int drop = 0;
      if (kind == 0) {
        drop = 1 + static_cast<int>(tb.rng() % (gap - 1));
      } else if (kind == 1) {
        drop = static_cast<int>(sw.ends[0]) + 1 + static_cast<int>(tb.rng() % (gap - 1));
      } else if (kind == 2) {
        drop = static_cast<int>(sw.ends[0]);
      } else {
        // a freeze of six slots after the step's last op
        sw.slots.insert(sw.slots.begin() + sw.ends[0], 6, LaneOp());
        sw.slot_step.insert(sw.slot_step.begin() + sw.ends[0], 6, 0);
        drop = static_cast<int>(sw.ends[0]) + 1 + static_cast<int>(tb.rng() % 5);
      }
      size_t changes = tb.margin_changes.size();
      uint64_t aborts = tb.margin_aborts;
      SweepRun r = run_sweep(tb, sw, gap, 0, drop, true, 12);
      uint64_t t = r.drop;
      uint64_t c = t + 1;
      tb.check(tb.margin_aborts - aborts == 1, "run %d: %llu aborts", run,
               (unsigned long long)(tb.margin_aborts - aborts));
      tb.check(count_of(tb.margin_changes, changes) > 0 && Bench::last_of(tb.margin_changes) == c,
               "run %d: abort change in cycle %llu, test_sel fell in %llu", run,
               (unsigned long long)Bench::last_of(tb.margin_changes), (unsigned long long)t);
      if (kind == 2)
        tb.check(first_after(tb.test_op_cycles, t) == t,
                 "run %d: no op at the pins when test_sel fell", run);
      check_step_values(tb, sw, r, static_cast<size_t>(drop));
      for (uint64_t k = c; k < c + gap; k++)
        tb.check(tb.margin_at(k) == r.func_margin[t],
                 "run %d: cycle %llu margin %x, functional value %x", run,
                 (unsigned long long)k, tb.margin_at(k), r.func_margin[t]);
      tb.check(Bench::last_of(tb.hand_backs) == c + gap - 1,
               "run %d: hand-back in %llu, change in %llu", run,
               (unsigned long long)Bench::last_of(tb.hand_backs), (unsigned long long)c);
      check_hand_back_op(tb, r, c + gap);
    }
  });

  // test_sel falling inside the exit gap is no abort: the gap runs on.
  add("margin_abort_in_exit_gap", [](Bench& tb) {
    tb.reset();
    for (int gap = 2; gap <= 4; gap++) {
      Sweep sw = build_sweep(tb.rng, 0x9, gap, 4, 0);
      int drop = static_cast<int>(sw.ends.back()) + 1 + static_cast<int>(tb.rng() % (gap - 1));
      uint64_t aborts = tb.margin_aborts;
      SweepRun r = run_sweep(tb, sw, gap, 0, drop, true, 12);
      uint64_t e = r.base + sw.ends.back() + 1;
      tb.check(tb.margin_aborts == aborts && Bench::last_of(tb.margin_changes) == e,
               "second change in the exit gap");
      check_hand_back_op(tb, r, e + gap);
    }
  });

  // A reset in the middle of a step returns the pins to the functional path
  // at once, and a later sweep runs normally.
  add("margin_reset_mid_step", [](Bench& tb) {
    tb.reset();
    for (int run = 0; run < 4; run++) {
      int gap = 1 + run;
      Sweep sw = build_sweep(tb.rng, 0x7, gap, 6, 10);
      size_t cut = sw.ends[0] + 3 + static_cast<size_t>(tb.rng() % (sw.ends[1] - sw.ends[0] - 3));
      uint64_t backs = tb.margin_hand_backs;
      SweepRun r = run_sweep(tb, sw, gap, 0, static_cast<int>(cut) + 3, true, 10, [&](int i,
                                                                                      Stim& s) {
        s.rst_n = !(i >= static_cast<int>(cut) && i < static_cast<int>(cut) + 3);
      });
      uint64_t first_reset = r.base + cut;
      tb.check(tb.margin_hand_backs == backs, "run %d: hand-back counted through a reset", run);
      tb.check(!tb.mgn_busy(), "run %d: mgn_busy after the reset", run);
      for (uint64_t k = first_reset + 1; k < r.drop + 10; k++)
        tb.check(tb.margin_at(k) == r.func_margin[k - 1],
                 "run %d: cycle %llu margin %x, functional %x", run,
                 (unsigned long long)k, tb.margin_at(k), r.func_margin[k - 1]);
      uint64_t first = first_after(tb.func_op_cycles, first_reset + 1);
      tb.check(first == r.drop + 1, "run %d: first functional op in %llu, reset ended in %llu", run,
               (unsigned long long)first, (unsigned long long)(r.drop - 1));

      Sweep again = build_sweep(tb.rng, 0x5, gap, 4, 0);
      uint64_t exits = tb.margin_exits;
      backs = tb.margin_hand_backs;
      run_sweep(tb, again, gap, 4, -1, false, 10);
      tb.check(tb.margin_exits == exits + 1 && tb.margin_hand_backs == backs + 1,
               "run %d: sweep after the reset did not hand back", run);
    }
  });

#ifdef KIND_ROM
  // With G = 1 the next step's first read follows the END at once. One step
  // runs at the weak cell's setting, and only its compare fails.
  add("margin_rom_step_compare", [](Bench& tb) {
    const int words = 16;
    for (int run = 0; run < 6; run++) {
      tb.reset();
      uint32_t mask = (run % 2) ? 0xf : 0xb;
      Sweep sw = build_sweep(tb.rng, mask, 1, words, 0);
      const size_t steps = sw.steps.size();
      size_t weak = static_cast<size_t>(run % 3 == 2 ? steps - 1 : run % 3);
      for (size_t i = 0; i < steps; i++)
        while (i != weak &&
               sw.values[i] == sw.values[weak]) sw.values[i] = (sw.values[i] + 1) & kMarginMask;
      for (size_t i = 0; i + 1 < steps; i++) sw.slots[sw.ends[i]].mgn_value = sw.values[i + 1];
      sw.slots[0].mgn_value = sw.values[0];
      tb.macro.weak_margin = static_cast<int>(sw.values[weak]);
      tb.macro.weak_word = static_cast<uint32_t>(tb.rng() % words);
      tb.macro.weak_bit = static_cast<int>(tb.rng() % 64);
      const uint64_t clean = rom_signature(tb, words, false);
      const uint64_t faulty = rom_signature(tb, words, true);
      size_t reads = tb.rom_reads.size();

      SweepRun r = run_sweep(tb, sw, 1, 8, -1, false, 8, [&](int, Stim& s) {
        s.sweep = s.test_sel;
        s.exp_sig = clean;
      });

      uint64_t from = r.base;
      for (size_t i = 0; i < steps; i++) {
        uint64_t x = r.base + sw.ends[i] + 1;
        uint64_t m = 0;
        int n = 0;
        for (size_t k = reads; k < tb.rom_reads.size(); k++) {
          if (tb.rom_reads[k].first > from && tb.rom_reads[k].first < x) {
            m = rom_misr(m, tb.rom_reads[k].second);
            n++;
          }
        }
        uint64_t want = (i == weak) ? faulty : clean;
        tb.check(n == words && m == want,
                 "run %d step %d: %d reads, signature %016llx, expected %016llx", run,
                 sw.steps[i], n, (unsigned long long)m, (unsigned long long)want);
        if (i + 1 < steps) {
          bool next_read = false;
          for (size_t k = reads; k < tb.rom_reads.size(); k++)
            next_read |= tb.rom_reads[k].first == x + 1;
          tb.check(next_read, "run %d: no read in the cycle after the END of step %d", run,
                   sw.steps[i]);
        }
        uint64_t before = (i == 0) ? 0 : ((i - 1 == weak) ? faulty : clean);
        tb.check(tb.sig_at(x + 3) == before && tb.sig_at(x + 4) == want,
                 "run %d step %d: SIG %016llx in x+3 and %016llx in x+4", run, sw.steps[i],
                 (unsigned long long)tb.sig_at(x + 3), (unsigned long long)tb.sig_at(x + 4));
        auto f = tb.misr_fails.find(x + 4);
        if (i == weak) {
          bool seen = f != tb.misr_fails.end();
          tb.check(seen, "run %d: no signature fail in x+4 of the weak step %d", run, sw.steps[i]);
          if (seen)
            tb.check(f->second.diff == (faulty ^ clean) &&
                     f->second.step == static_cast<uint32_t>(sw.steps[i]),
                     "run %d: fail vector %016llx step %u, expected %016llx step %d", run,
                     (unsigned long long)f->second.diff, f->second.step,
                     (unsigned long long)(faulty ^ clean),
                     sw.steps[i]);
        }
        from = x;
      }
      tb.check(tb.misr_fails.size() == 1, "run %d: %zu signature fails, expected one", run,
               tb.misr_fails.size());
      tb.check(tb.misr_fail_sticky(), "run %d: MISR fail_sticky not set", run);
      tb.check(tb.sig() == (weak == steps - 1 ? faulty : clean),
               "run %d: SIG %016llx after the sweep", run,
               (unsigned long long)tb.sig());
      tb.misr_fails.clear();
      tb.macro.weak_margin = -1;
    }
  });

  // An abort between a step's END and its compare drops the compare, and
  // one after the compare leaves it in place.
  add("margin_rom_abort_skips_compare", [](Bench& tb) {
    const int words = 16;
    for (int late = 0; late < 2; late++) {
      for (int gap = 1; gap <= 2; gap++) {
        tb.reset();
        Sweep sw = build_sweep(tb.rng, 0x3, gap, words, 0);
        if (sw.values[1] == sw.values[0]) sw.values[1] = (sw.values[0] + 1) & kMarginMask;
        sw.slots[sw.ends[0]].mgn_value = sw.values[1];
        tb.macro.weak_margin = static_cast<int>(sw.values[0]);
        tb.macro.weak_word = 3;
        tb.macro.weak_bit = 5;
        const uint64_t clean = rom_signature(tb, words, false);
        tb.misr_fails.clear();
        int drop = static_cast<int>(sw.ends[0]) + 1 + (late ? 4 : 1 + gap % 2);
        SweepRun r = run_sweep(tb, sw, gap, 0, drop, false, 12, [&](int i, Stim& s) {
          s.sweep = s.test_sel;
          s.exp_sig = clean;
          s.abort = i == drop;
        });
        uint64_t x = r.base + sw.ends[0] + 1;
        if (late) {
          tb.check(tb.misr_fails.size() == 1 && tb.misr_fails.count(x + 4) == 1,
                   "abort after the compare: %zu fails", tb.misr_fails.size());
        } else {
          tb.check(tb.misr_fails.empty() && tb.sig() == 0 && !tb.misr_fail_sticky(),
                   "abort in cycle %llu, END at %llu: the compare was not skipped",
                   (unsigned long long)r.drop, (unsigned long long)x);
        }
        tb.macro.weak_margin = -1;
      }
    }
  });

  // Without a sweep the compare waits for lanes_end and carries step 0,
  // whatever markers the lane carries.
  add("rom_misr_lanes_end", [](Bench& tb) {
    const int words = 32;
    for (int run = 0; run < 4; run++) {
      tb.reset();
      tb.misr_fails.clear();
      std::vector<LaneOp> ops = step_body(tb.rng, words);
      const uint64_t clean = rom_signature(tb, words, false);
      const uint64_t exp = (run & 1) ? clean : clean ^ (1ull << (tb.rng() % 64));
      const int slots = static_cast<int>(ops.size());
      // END at the pins in cycle e = base + slots + 1, lanes_end in e + 3 or later
      const int end_at = slots + 4 + run;
      uint64_t base = tb.now();
      tb.run(slots + 12, [&](int i, Stim& s) {
        s.test_sel = true;
        s.ctrl_sel = kTestCtrl;
        margin_noise(tb, s);
        s.lane[kTestCtrl] = i < slots ? ops[i] : LaneOp();
        if (i == slots) {
          s.lane[kTestCtrl].mgn_end = true;
          s.lane[kTestCtrl].mgn_step = 3;
        }
        s.lanes_end = (i == end_at) ? (1u << kTestCtrl) : 0;
        s.exp_sig = exp;
      });
      uint64_t l = base + end_at;
      tb.check(tb.sig_at(l) == 0 && tb.sig_at(l + 1) == clean,
               "run %d: SIG %016llx after lanes_end", run,
               (unsigned long long)tb.sig_at(l + 1));
      if (run & 1) {
        tb.check(tb.misr_fails.empty(), "run %d: matching signature failed", run);
      } else {
        auto f = tb.misr_fails.find(l + 1);
        tb.check(tb.misr_fails.size() == 1 && f != tb.misr_fails.end() &&
                 f->second.diff == (clean ^ exp) &&
                     f->second.step == 0,
                 "run %d: signature fail not in cycle %llu with step 0", run,
                 (unsigned long long)(l + 1));
      }
      tb.check(tb.sig_step() == 0, "run %d: sig_step %u without a sweep", run, tb.sig_step());
    }
  });
#endif
}

// ============================================================================
// Registration
// ============================================================================
static void append(std::vector<CollarTest>& list) {
  for (auto& test : tests) {
    auto body = test.second;
    list.push_back({std::string(SHAPE_NAME) + "." + test.first, [body](uint64_t seed) {
                      Bench tb(seed);
                      body(tb);
                      if (tb.errors) return tb.first_error;
                      if (tb.assertion_errors()) return std::string("bound assertion failed");
                      return std::string();
                    }});
  }
  tests.clear();
}

void register_tests(std::vector<CollarTest>& list) {
  common_tests();
  scan_tests();
#ifndef KIND_ROM
  compare_tests();
#endif
#ifdef KIND_SRAM
  sram_tests();
#endif
#ifdef KIND_RF
  pair_tests();
#endif
#ifdef KIND_ROM
  rom_tests();
#endif
  append(list);
}

#ifndef KIND_ROM
void register_tp_tests(std::vector<CollarTest>& list) {
  tp_tests();
  append(list);
}
#endif

#ifdef KIND_SRAM
void register_ecc_tests(std::vector<CollarTest>& list) {
  ecc_tests();
  append(list);
}
#endif

void register_margin_tests(std::vector<CollarTest>& list) {
  margin_tests();
  append(list);
}

}  // namespace BENCH_NS
