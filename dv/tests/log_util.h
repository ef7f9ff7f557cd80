// ============================================================================
// log_util.h : log, stream and ROM signature runs against the log model
// ============================================================================
#ifndef LOG_UTIL_H
#define LOG_UTIL_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "../model/log_model.h"
#include "march_util.h"

// ----------------------------------------------------------------------------
// Run description
// ----------------------------------------------------------------------------
// Groups share one TOPO set, taken from the first group.
struct LogPlan {
  std::vector<MarchGroup> groups;
  LogMode  mode       = LogMode::Count;
  int      diag_inst  = 0;
  int      stop_count = 0;
  std::map<int, uint64_t> exp_sig;       // per ROM instance
};

struct LogRun {
  LogPlan  plan;
  std::map<int, MacroModel> before;      // members as they were at the invoke
  uint64_t invoke_edge = 0;
  bool     partial = false;              // aborted, the pins show a prefix of the program
};

// every read of the element fails on bit `io` of the instance, in the first
// `words` words of each pass
void log_stick_io(Tb& tb, int inst, const MarchGroup& group, int io, uint32_t words = ~0u);

// program of one element of `reads` reads of the background, then END
std::vector<uint32_t> log_read_program(int reads);

// the same after an element that writes the background, so only faults fail
std::vector<uint32_t> log_write_read_program(int reads);

void log_program(Tb& tb, TestCtx& ctx, const LogPlan& plan);
// The sink is cleared too unless clear_sink is false.
void log_invoke(Tb& tb, TestCtx& ctx, LogRun& run, bool clear_sink = true);

// ----------------------------------------------------------------------------
// Expected results
// ----------------------------------------------------------------------------
struct LogGroupResult {
  uint64_t s = 0;                        // first visible op less its offset
  uint64_t end_cycle = 0;                // main-pass END of the slowest lane
  bool     started = false;
};

struct LogExpect {
  std::map<int, LaneResult> lanes;       // per member, over a copy of its macro
  std::map<int, std::vector<uint64_t>> op_cycles;
  std::map<int, uint64_t> signature;     // per ROM member
  std::map<int, LogGroupResult> groups;  // per group number
  std::vector<LogRecord> fails;
  LogOutcome outcome;
  bool ok = true;
};

// Runs the model over the pins recorded since the invoke. The op sequence at
// the pins of every member must equal the program, which is checked here.
// The end cycle of a group assumes it was never frozen.
LogExpect log_expect(Tb& tb, TestCtx& ctx, const LogRun& run);

// dyn_fail cycles of every instance against the model
void log_check_dyn_fail(Tb& tb, TestCtx& ctx, const LogExpect& expect);

// ----------------------------------------------------------------------------
// Register access
// ----------------------------------------------------------------------------
uint64_t    log_write_edge(Tb& tb, uint16_t addr, uint32_t value, bool* err);
RecordBeats log_read_entry(Tb& tb, TestCtx& ctx);
bool        log_pop(Tb& tb, TestCtx& ctx);
uint32_t    log_status(Tb& tb, TestCtx& ctx);

// reads and pops records until LOG_STATUS shows the log empty
void log_drain(Tb& tb, TestCtx& ctx, std::vector<RecordBeats>& out);

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// records in order, returns how many matched before the first difference
size_t log_check_records(TestCtx& ctx, const char* what, const std::vector<RecordBeats>& seen,
                         const std::vector<LogRecord>& expected);

std::vector<RecordBeats> sink_records(const Tb& tb);

// OVERFLOW and every record drained from the log against the fail tree over
// `fails` in count mode
void log_check_count_mode(Tb& tb, TestCtx& ctx, const std::vector<LogRecord>& fails,
                          const char* what);

// ----------------------------------------------------------------------------
// Fail on every cycle
// ----------------------------------------------------------------------------
// Instances 1, 2 (shape A) and the first of shape B fail on every read of an
// eight-read element, with instance 1 as the diagnosis instance. In stop mode
// the log is drained by POP at every stop; in stream mode the sink drains it.
void log_every_cycle(Tb& tb, TestCtx& ctx, LogMode mode, int stop_count, bool backpressure);

inline unsigned long long as_ull(uint64_t v) { return static_cast<unsigned long long>(v); }

#endif
