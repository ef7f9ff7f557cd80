// ============================================================================
// margin_util.h : margin sweep runs checked against the March model
// ============================================================================
#ifndef MARGIN_UTIL_H
#define MARGIN_UTIL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "../model/log_model.h"
#include "../model/march_model.h"
#include "march_util.h"

// ----------------------------------------------------------------------------
// Registers
// ----------------------------------------------------------------------------
namespace margin_reg {
constexpr uint16_t GAP = 0x420;
constexpr int      GCFG_MASK_LO = 12;
constexpr uint16_t table(int shape) { return uint16_t(0x410 + 4 * shape); }
constexpr uint16_t fail(int word) { return uint16_t(0x300 + 4 * word); }
constexpr uint32_t gcfg_mask(int mask) { return uint32_t(mask & 15) << GCFG_MASK_LO; }
}  // namespace margin_reg

// ----------------------------------------------------------------------------
// Run description
// ----------------------------------------------------------------------------
struct MarginSweep {
  int      mask = 0;                // GROUP_CFG.MARGIN
  uint32_t table[4] = {};           // MARGIN[s]
  int      gap = kMarginGapReset;   // MARGIN_GAP
};

// what one member must show after the run
struct MarginExpect {
  unsigned margin_fail = 0;         // MARGIN_FAIL nibble
  bool     inst_fail = false;
  bool     spare_fail = false;
  bool     has_sig = false;         // ROM member whose last compare ran
  uint64_t sig = 0;                 // SIG after the run
  uint64_t end = 0;                 // cycle of its last main-pass END at the pins
};

// A MarchRun whose results come from the sweep model. Records and dyn_fail
// cycles follow the ops as the pins show them, so a freeze that the test
// cannot predict (a log stop) still gives exact records.
struct MarginRun : MarchRun {
  MarginSweep sweep;
  bool     partial = false;         // aborted: the pins show a prefix of the program
  // Edge of an abort's write. A step END in the two cycles after it may or
  // may not reach the pins, like an op in flight.
  uint64_t abort_edge = UINT64_MAX;
  std::map<int, std::vector<uint64_t>> op_cycles;
  std::map<int, MarginExpect> expect;
  std::vector<LogRecord> records;   // every fail of the run, placed at the pins
};

uint32_t margin_group_cfg(const MarginRun& run);
LaneCfg  margin_lane_cfg(const MarginRun& run, Shape shape);

// every register of the run: march_program, MARGIN[s], MARGIN_GAP and GROUP_CFG
void margin_program(Tb& tb, TestCtx& ctx, const MarginRun& run);

// march_invoke with the lanes and Cmax of the sweep
void margin_invoke(Tb& tb, TestCtx& ctx, MarginRun& run);

// ticks until mbist_done, then evaluates the model
bool margin_finish(Tb& tb, TestCtx& ctx, MarginRun& run, uint64_t max_cycles);

// Runs the model of every member from run.s with run.frozen (and, for a
// partial run, up to the first op the pins never showed), checks the op
// sequence at the pins, and places every fail at the pins' cycles.
void margin_evaluate(Tb& tb, TestCtx& ctx, MarginRun& run);

bool     margin_run(Tb& tb, TestCtx& ctx, MarginRun& run);
uint64_t margin_watchdog(const MarginRun& run);

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
struct MarginChecks {
  bool pins    = true;    // every test op at the model's cycle (known freezes only)
  bool fails   = true;    // dyn_fail, INST_FAIL, SPARE_FAIL, MARGIN_FAIL, SIG, STATUS
  bool done    = true;    // mbist_done in e + 8
  bool log     = true;    // count mode: every record and OVERFLOW
  bool margin  = true;    // margin pins of every member against the model
  bool exact   = true;    // margin changes at the model's cycles, not just in order
};

void margin_check(Tb& tb, TestCtx& ctx, const MarginRun& run, const MarginChecks& checks = {});

// MARGIN_FAIL nibbles of every instance, as read
std::vector<unsigned> margin_read_fail(Tb& tb, TestCtx& ctx);

void margin_check_fails(Tb& tb, TestCtx& ctx, const MarginRun& run);
void margin_check_log(Tb& tb, TestCtx& ctx, const MarginRun& run);

// The margin pins of every member: the setting of each step from its entry
// or switch to the next change, the functional value after the exit, the
// margin of every test op, G quiet cycles after every change, and
// mbist_test_active low only once functional ops may reach the pins again.
void margin_check_pins(Tb& tb, TestCtx& ctx, const MarginRun& run, bool exact);

// no op of either side in the G cycles that start with each margin change
void margin_check_quiet(Tb& tb, TestCtx& ctx, int inst, int gap, uint64_t from = 0);

// the cycle of the last main-pass END of the member at the pins
uint64_t margin_end_cycle(const MarginRun& run, int inst);

// ----------------------------------------------------------------------------
// Faults
// ----------------------------------------------------------------------------
// The threshold (0 to 3) at which `fault` fails exactly one step of the
// member's sweep in the model, or -1. The model decides, so the caller does
// not need to know which step that is.
int margin_single_step(const MarginRun& run, Shape shape, const MacroModel& mem, Fault fault,
                       int* step);

std::string margin_mask_text(unsigned mask);

#endif
