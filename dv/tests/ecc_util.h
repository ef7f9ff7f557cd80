// ============================================================================
// ecc_util.h : standard ECC group runs against the model
// ============================================================================
#ifndef ECC_UTIL_H
#define ECC_UTIL_H

#include <cstdint>
#include <string>
#include <vector>

#include "repair_util.h"

// ----------------------------------------------------------------------------
// Faults and contents
// ----------------------------------------------------------------------------
// cell of macro bit `bit` at main word `addr` stuck at a pin value, with the
// scramble of its physical site taken into account
Fault ecc_stuck_pin(const MacroModel& mem, uint32_t addr, int bit, int pin_value);
// the same in spare row k at column position `column`
Fault ecc_stuck_spare_pin(const MacroModel& mem, int k, int column, int bit, int pin_value);

// ----------------------------------------------------------------------------
// Standard ECC replay
// ----------------------------------------------------------------------------
// Replays the ops-only lanes of a finished standard group on copies of the
// member macros at the invoke: written and expected words become code words,
// every read is classified by its failing bits per code word, and with
// ECC_CORRECT the tolerated-cell table of run.ecc_before removes cells of
// main-pass reads. Fills run.result (ops, fails and ecc) and run.after.
void ecc_replay(Tb& tb, MarchRun& run);

// differences between two evaluations of one run, the fails taken as the
// comparator passes them on; empty when they agree
std::string ecc_compare_results(Tb& tb, const MarchRun& seen, const MarchRun& want, int inst);

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
struct EccBench {
  explicit EccBench(const Tb& tb) : ra(tb) {}
  RaExpect ra;
};

// one standard ECC group of `members` on controller 0 with ROW_BITS cut
MarchGroup ecc_group(const std::vector<int>& members, int row_bits, bool correct);

// waits for repair_ready and takes the RA state from the repair pins
void ecc_start(Tb& tb, TestCtx& ctx, EccBench& bench);
// RA_CMD.CLEAR, which also empties every tolerated-cell table
void ecc_clear(Tb& tb, TestCtx& ctx, EccBench& bench);

// Programs, invokes and finishes the group and evaluates it with the lane
// model, which ecc_replay must agree with. Then checks the pins, the done cycle, dyn_fail, INST_FAIL, SPARE_FAIL, STATUS,
// GROUP_FAIL, the log, the ECC block of every instance and the RA result.
bool ecc_run(Tb& tb, TestCtx& ctx, EccBench& bench, MarchRun& run, const char* when);

// checks of ecc_run, callable on their own
void ecc_check_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, const char* when);
void ecc_check_flags(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when);
void ecc_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when);

// model summaries for the conditions a case relies on
size_t ecc_failing_reads(const MarchRun& run, int inst);
bool   ecc_inst_fail(const MarchRun& run, int inst);
bool   ecc_spare_fail(const MarchRun& run, int inst);

#endif
