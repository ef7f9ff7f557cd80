// ============================================================================
// march_util.h : group runs checked against the March model
// ============================================================================
#ifndef MARCH_UTIL_H
#define MARCH_UTIL_H

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../model/log_model.h"
#include "../model/march_model.h"
#include "apb_checked.h"
#include "runner.h"
#include "tb.h"

// ----------------------------------------------------------------------------
// Run description
// ----------------------------------------------------------------------------
struct MarchGroup {
  int      ctrl  = 0;
  int      group = 0;
  int      prog  = reg::PROG_MARCH_CP;
  std::vector<int> members;
  Topo     topo[4] = {};            // TOPO as programmed, per shape
  int      bg_count = 1;
  int      bg_kind[kMaxBg] = {};
  uint32_t seed = 1;
  std::vector<uint32_t> ucode;      // user program for PROG_USER
  bool     transparent = false;     // GROUP_CFG.TRANSPARENT
  bool     ecc = false;             // GROUP_CFG.ECC
  bool     ecc_correct = false;     // GROUP_CFG.ECC_CORRECT, needs ecc
};

// GROUP_CFG as march_program writes it
uint32_t march_group_cfg(const MarchGroup& plan);

// TOPO reset values with ROW_BITS cut to `row_bits` (0 keeps the full depth)
MarchGroup march_group(int ctrl, int group, const std::vector<int>& members, int row_bits);

std::vector<int> march_members_of(const Tb& tb, Shape shape);
std::vector<uint32_t> march_program_words(const MarchGroup& plan);
LaneCfg march_lane_cfg(const MarchGroup& plan, Shape shape);

// ----------------------------------------------------------------------------
// Run state
// ----------------------------------------------------------------------------
struct MarchRun {
  MarchGroup plan;
  std::map<int, MacroModel> before;   // member macros as they were at the invoke
  uint64_t invoke_cycle = 0;
  uint64_t s = 0;
  bool     started = false;
  std::vector<uint64_t> frozen;        // frozen pin cycles, relative to s
  std::map<int, LaneResult> result;    // per member instance
  std::map<int, MacroModel> after;     // per member, the model's macro after the run
  std::map<int, LaneResult> lane;      // per active shape, ops only
  uint64_t cmax = 0;
  std::map<int, uint64_t> exp_sig;     // per ROM member, as programmed
  std::map<int, uint64_t> signature;   // per ROM member, from the reads of its macro
  uint64_t end_cycle = 0;              // e, main-pass END of the slowest lane
  std::map<int, EccTable> ecc_before;  // per member, the tolerated-cell table at the invoke
};

// writes every register of the run and replaces nothing else, EXP_SIG of
// every ROM member included
void march_program(Tb& tb, TestCtx& ctx, const MarchGroup& plan);

// snapshots the member macros, clears the monitors and writes CMD.INVOKE
void march_invoke(Tb& tb, TestCtx& ctx, MarchRun& run);

// ticks until the first test op of a member reaches the pins and derives s
bool march_wait_start(Tb& tb, TestCtx& ctx, MarchRun& run, uint64_t max_cycles);

// ticks until mbist_done, then evaluates the model with run.frozen
bool march_finish(Tb& tb, TestCtx& ctx, MarchRun& run, uint64_t max_cycles);

// runs the model of every member from run.s with run.frozen: results, the
// memories after the run, ROM signatures and the end cycle
void march_evaluate(Tb& tb, MarchRun& run);

// program, invoke and finish in one call
bool march_run(Tb& tb, TestCtx& ctx, MarchRun& run);

uint64_t march_watchdog(const MarchRun& run);

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
struct MarchChecks {
  bool pins   = true;     // every test op against the model
  bool gaps   = true;     // element gap rules of the built-in program
  bool march  = true;     // 14 ops per word and read-write-read (built-in March C+), or
                          // 18 ops per word and the concurrent pairs (built-in two-port)
  bool fails  = true;     // dyn_fail cycles, fail registers and ROM signatures
  bool done   = true;     // mbist_done at s + Cmax - 1 + 8 + frozen cycles
  // transparent runs: the member macros against the model's, and the log
  // against the fail tree (count mode only)
  bool contents = true;
  bool log      = true;
};

void march_check(Tb& tb, TestCtx& ctx, const MarchRun& run, const MarchChecks& checks = {});

void march_check_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);
void march_check_gaps(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, uint64_t max_idle);
void march_check_march_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);
// built-in two-port program: 18 plain ops on every word, and on shape C a
// concurrent read with every write but the last of each concurrent element,
// never of the word written
void march_check_two_port_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);
void march_check_fails(Tb& tb, TestCtx& ctx, const MarchRun& run);
void march_check_done(Tb& tb, TestCtx& ctx, const MarchRun& run);

// ----------------------------------------------------------------------------
// Transparent runs
// ----------------------------------------------------------------------------
// the lane that broke a rule first, or null when none did
const LaneResult* march_rule_error(const MarchRun& run);

// built-in transparent March C+: 22 ops per word per background, no write in
// the prediction pass, and r, bubble, w, r on one word four times per background
void march_check_transparent_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);
// GROUP_ERROR, STATUS.ERROR and the group's end after a rule error: the pins
// stop within 3 cycles of the first break and done follows within 16
void march_check_rule_error(Tb& tb, TestCtx& ctx, const MarchRun& run);
// the log and OVERFLOW against the fail tree over the run's fails, count mode
// model fails of a run as log records, signature compares included
void march_model_records(const MarchRun& run, std::vector<LogRecord>& out);
void march_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run);
// every cell of each member's macro, spare rows and spare I/O included,
// against the model's macro after the run
bool march_check_model_contents(Tb& tb, TestCtx& ctx, const MarchRun& run);
// every cell of each member's macro against its content at the invoke, as a
// fault-free transparent run must leave it; ROM members are left out
bool march_check_contents(Tb& tb, TestCtx& ctx, const MarchRun& run);

// test ops of an instance at the pins, functional ones left out
std::vector<PinOp> march_test_ops(const Tb& tb, int inst);


std::string march_cycles_text(const std::vector<uint64_t>& cycles, size_t limit = 12);

// ----------------------------------------------------------------------------
// ECC-aware test
// ----------------------------------------------------------------------------
// ECC_COUNT, ECC_CAPTURE, ECC_SYNDROME and ECC_TOLERATED of every instance
// against the model: members of shapes A and B from their lane results,
// every other offset zero, and each entry's table against tb.ecc_table()
void march_check_ecc(Tb& tb, TestCtx& ctx, const MarchRun& run);

// the four ECC block registers of one instance as read over APB
struct EccRegs {
  uint32_t count = 0;
  uint32_t capture = 0;
  uint32_t syndrome = 0;
  uint32_t tolerated = 0;
};
EccRegs march_read_ecc(Tb& tb, TestCtx& ctx, int inst);
EccRegs march_model_ecc(const EccResult& result);

// ----------------------------------------------------------------------------
// ROM signature
// ----------------------------------------------------------------------------
// MISR over the lane's reads of the golden image, the value software programs
uint64_t march_golden_signature(const LaneCfg& cfg, uint64_t init_seed);

// MISR over the lane's reads of `mem`, faults included; `lane` holds the ops
// of a run at base_cycle, frozen cycles included
uint64_t march_rom_signature(const LaneResult& lane, const MacroModel& mem, uint64_t base_cycle);

void     march_write_exp_sig(Tb& tb, TestCtx& ctx, int inst, uint64_t value);
uint64_t march_read_sig(Tb& tb, TestCtx& ctx, int inst);

#endif
