// ============================================================================
// march_model.h : transaction-level March lane reference model
// ============================================================================
#ifndef MARCH_MODEL_H
#define MARCH_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "bits.h"
#include "ecc_model.h"
#include "mem_model.h"

// ----------------------------------------------------------------------------
// Shape geometry
// ----------------------------------------------------------------------------
int shape_data_width(Shape shape);
int shape_macro_width(Shape shape);
int shape_addr_width(Shape shape);
int shape_full_row_bits(Shape shape);
int shape_full_col_bits(Shape shape);
int shape_spare_rows(Shape shape);

// ----------------------------------------------------------------------------
// Microcode
// ----------------------------------------------------------------------------
enum class InstrKind { Element, Loop, Pause, Wait, End };
enum class AddrOrder { ColumnFast, RowFast, AddrComplement };

constexpr int kUcodeDepth  = 64;
constexpr int kMaxOps      = 8;
constexpr int kMaxBg       = 8;
constexpr int kFailDelay   = 3;
constexpr int kDoneDelay   = 8;
// an RA slice with a fail cell may hold done this long past the fixed delay
constexpr int kRaFinalMax  = 96;
constexpr int kFetchWindow = 8;

// timing-margin sweep
constexpr int kMarginSteps  = 4;
constexpr int kMarginGapMin = 1;
constexpr int kMarginGapMax = 4;
constexpr int kMarginGapReset = 4;

struct Instr {
  InstrKind kind   = InstrKind::End;
  bool      mark   = false;
  AddrOrder order  = AddrOrder::ColumnFast;
  bool      down   = false;
  int       nops   = 1;             // operations per word, 1..8
  bool      write[kMaxOps]  = {};
  bool      invert[kMaxOps] = {};
  uint32_t  cycles = 1;             // pause length, zero already taken as one
  bool      conc   = false;         // CONC: every write carries a concurrent read
  bool      cpol   = false;         // CPOL: the concurrent read expects the inverse
};

Instr decode_instr(uint32_t word);
std::string instr_text(const Instr& instr);

// encoders for tests that build user programs
struct OpSpec { bool write; bool invert; };
uint32_t encode_element(AddrOrder order, bool down, const std::vector<OpSpec>& ops,
                        bool mark = false, bool conc = false, bool cpol = false);
uint32_t encode_loop(bool mark = false);
uint32_t encode_pause(uint32_t cycles, bool mark = false);
uint32_t encode_wait(bool mark = false);
uint32_t encode_end();

// ops written as text, e.g. "r0,w1,r1"
std::vector<OpSpec> parse_ops(const std::string& text);

std::vector<uint32_t> march_cp_program();
std::vector<uint32_t> rom_read_program();
std::vector<uint32_t> two_port_program();
// built-in transparent March C+ (PROG 0 with TRANSPARENT)
std::vector<uint32_t> transparent_march_cp_program();

// ----------------------------------------------------------------------------
// Addresses and data
// ----------------------------------------------------------------------------
struct PassGeom {
  bool     spare;
  int      row_bits;
  int      col_bits;
  uint32_t words;
};

// spare pass first (shapes A and B), then the main pass
std::vector<PassGeom> lane_passes(Shape shape, const Topo& topo);

uint32_t order_address(const PassGeom& pass, AddrOrder order, uint32_t step);

// row and column parities and scramble of data bit `bit` at address `addr`
struct CellParity {
  int prow;
  int pcol;
  int scramble;
};
CellParity cell_parity(const Topo& topo, const PassGeom& pass, uint32_t addr, int bit);

uint32_t lfsr_step(uint32_t value);
uint32_t lfsr_seed_value(uint32_t seed);

int  background_bit(int kind, const CellParity& cell, uint32_t lfsr, int bit);
Bits pin_word(Shape shape, const Topo& topo, const PassGeom& pass, uint32_t addr,
              int kind, uint32_t lfsr, bool invert);

// lane data code of section 9.4 and its expansion to a word
struct LaneCode {
  bool     lfsr_sel;
  bool     x_even;
  bool     x_odd;
  uint32_t lfsr;
};
LaneCode lane_code(const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
                   uint32_t lfsr, bool invert);
Bits expand_code(const LaneCode& code, int width);

// transparent pattern P of section 22.2 as a lane code; a true operation sends zero
LaneCode transparent_code(const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
                          uint32_t lfsr, bool invert);
Bits transparent_pattern(Shape shape, const Topo& topo, const PassGeom& pass, uint32_t addr,
                         int kind, uint32_t lfsr);

// ----------------------------------------------------------------------------
// Lane interpreter
// ----------------------------------------------------------------------------
struct LaneCfg {
  Shape    shape = Shape::A;
  Topo     topo  = {};              // as programmed in TOPO
  int      bg_count = 1;
  int      bg_kind[kMaxBg] = {};
  uint32_t seed = 1;
  std::vector<uint32_t> program;
  uint64_t base_cycle = 0;          // absolute cycle of s, handed to the macro model
  std::vector<uint64_t> wait_cycles; // cost of each executed WAIT in turn, 1 when absent
  bool     solid_only = false;      // built-in two-port program: solid, index 0, one pass
  // Transparent group (section 22). Shapes A, B and C run a prediction pass
  // and a test pass over the main array; shape D ignores it.
  bool     transparent = false;
  // Deferred abort: the abort's edge as a pin offset relative to s. A lane
  // still in its prediction pass stops at once; a lane in its test pass runs
  // on to its next restore point. UINT64_MAX means no abort.
  // A lane that stops at once issues the ops at offsets below abort_offset.
  // Standard lanes and shape D always stop at once.
  uint64_t abort_offset = UINT64_MAX;
  // ECC-aware test (section 23), on shapes A and B with code words only.
  // ecc_table is the tolerated-cell table at the start of the run.
  bool     ecc = false;
  bool     ecc_correct = false;
  EccTable ecc_table;
  // Timing-margin sweep. Every set bit k of `margin` runs the
  // whole program once at setting margin_table[4k+3:4k], in ascending order.
  int      margin = 0;              // GROUP_CFG.MARGIN
  uint32_t margin_table = 0;        // MARGIN[s] of the lane's shape
  int      margin_gap = kMarginGapReset;
  // ROM lane of a sweep: compare each step's signature with exp_sig and
  // report a mismatch as a fail of that step. Without a sweep the compare
  // belongs to the group's end and stays with the caller.
  bool     sig_check = false;
  uint64_t exp_sig = 0;
};

struct ModelOp {
  uint64_t offset;                  // cycle at the pins, relative to s
  bool     we;
  bool     spare;
  uint32_t addr;
  Bits     data;                    // write data, or expected word of a read
  int      pass;                    // 0 spare, 1 main
  int      bg;
  int      instr;
  int      op;
  // A concurrent read has we=false, the offset of its write, the next word's
  // address and expected word, and the write's op index. It is listed just
  // before its write.
  bool     concurrent = false;
  // A read of a transparent prediction pass. Transparent ops have pass 1. A
  // transparent read carries its pattern word, and a write the value written
  // over the data bits only.
  bool     predict = false;
  int      step = 0;                // margin step k, 0 without a sweep
};

struct ModelFail {
  uint64_t offset;                  // read at the pins, relative to s
  Bits     failing_bits;
  bool     spare_fail;              // counts towards SPARE_FAIL, not INST_FAIL
  int      pass;
  int      bg;
  int      instr;
  int      op;
  uint32_t addr;
  // a transparent ECC read fail: failing_bits holds syndrome s_w at 8w+7:8w
  bool     syndromes = false;
  int      step = 0;                // margin step k of the read or of the compare
  // A ROM signature fail of a sweep has offset x + 1 for the step's END in
  // cycle x, so dyn_offset() gives x + 4.
  uint64_t dyn_offset() const { return offset + kFailDelay; }
};

// one executed instruction, for gap and cost checks
struct ModelStep {
  uint64_t start;                   // first cycle, relative to s
  uint64_t cost;                    // cycles, including frozen ones
  int      pass;
  int      bg;
  int      instr;
  InstrKind kind;
  bool     predict = false;         // transparent prediction pass
  int      step = 0;                // margin step k
};

// One run of the program inside a sweep, or the single run without one.
// Offsets are pin cycles relative to s, frozen cycles included. The entry
// change of a sweep is G cycles before s and never frozen in the model.
struct MarginSpan {
  int      step = 0;                // bit index k of MARGIN
  int      setting = -1;            // value on the margin pins, -1 without a sweep
  uint64_t start = 0;               // first cycle of the step's first instruction
  uint64_t end = 0;                 // its main-pass END, which carries the next change
  bool     ended = false;           // the END was at the pins before an abort
  uint64_t signature = 0;           // ROM lane with a macro: MISR of the step's reads
};

struct LaneResult {
  std::vector<ModelOp>   ops;
  std::vector<ModelFail> fails;
  std::vector<ModelStep> steps;
  uint64_t cost = 0;                // unfrozen cost C, of every step and gap in a sweep
  uint64_t end_offset = 0;          // cycle of the main-pass END, frozen cycles included
  // transparent lanes: the rule check, the two signatures and the passes
  bool     transparent = false;     // ran as a transparent lane
  bool     rule_error = false;      // a rule of section 22.3 broke; no write was issued
  uint64_t error_offset = 0;        // cycle in which the breaking instruction would start
  int      rule = 0;                // the rule that broke, 1 to 3
  int      error_instr = -1;        // instruction that broke it, -1 past word 63
  uint64_t predicted = 0;           // signature at the end of the prediction pass
  uint64_t signature = 0;           // signature at the end of the test pass
  uint64_t test_start = 0;          // first cycle of the test pass
  bool     aborted = false;         // stopped by abort_offset (at once or at a restore point)
  uint64_t stop_offset = 0;         // last cycle of an aborted lane (its last op or restore point)
  EccResult ecc;                    // counts, capture and the tolerated-cell table after the run
  std::vector<MarginSpan> spans;    // one per step started, in order
  // An aborted lane has the cost up to its stop and ends at stop_offset, and a
  // lane that broke a rule ends at error_offset.
  bool inst_fail() const;
  bool spare_fail() const;
  std::vector<uint64_t> dyn_offsets() const;
  // MARGIN_FAIL bits of the instance, bit k for a fail at step k
  unsigned margin_fail() const;
};

// `frozen_cycles` are pin cycles (relative to s) with no operation because of a
// freeze. Every one that falls before the end delays the rest by one cycle.
LaneResult run_lane(const LaneCfg& cfg, MacroModel* mem,
                    const std::vector<uint64_t>& frozen_cycles = {});

// section 10.3 cost summed per instruction without expanding operations,
// section 22.6 for a transparent lane (up to the break of a rule); abort_offset
// is ignored
uint64_t lane_cost(const LaneCfg& cfg);

// ----------------------------------------------------------------------------
// Timing-margin sweep
// ----------------------------------------------------------------------------
// step indices of a MARGIN mask in ascending order, {0} for a mask of zero
std::vector<int> margin_steps(int mask);
int margin_setting(uint32_t table, int step);

// cost of S runs of cost C with the step-switch gaps, S x C + (S - 1) x (G - 1)
uint64_t margin_sweep_cost(uint64_t run_cost, int mask, int gap);

// built-in March C+ in closed form
uint64_t march_cp_closed_form(uint64_t words, int backgrounds);
uint64_t march_cp_lane_closed_form(Shape shape, const Topo& topo, int backgrounds);

// built-in two-port program, 18N + 1 per pass
uint64_t two_port_closed_form(uint64_t words);

// transparent March C+, B x (26N + 2) + 2 for both passes
uint64_t transparent_march_cp_closed_form(uint64_t words, int backgrounds);

// transparent signature step of section 22.5 over the data bits of `data`
uint64_t transparent_misr_step(uint64_t misr, const Bits& data, int data_width);

// writes of an element that follow a read and so take a bubble (K of section 22.6)
int transparent_bubbles(const Instr& instr);

// fixed tag of the transparent signature fail
constexpr int kTransparentSigInstr = 63;
constexpr int kTransparentSigOp    = 7;

// whether a user program runs without fetch stalls on this lane
bool fetch_exact(const LaneCfg& cfg);

// the lane's fails give its RA slice a fail cell, so done may come later
bool ra_final_work(Shape shape, const LaneResult& result);

// an op that reaches the macro pins (the ROM collar drops writes)
bool op_visible(Shape shape, const ModelOp& op);

#endif
