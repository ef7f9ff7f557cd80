// ============================================================================
// log_model.h : fail tree, diagnostic log and ROM MISR reference model
// ============================================================================
#ifndef LOG_MODEL_H
#define LOG_MODEL_H

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "bits.h"
#include "march_model.h"
#include "mem_model.h"

// ----------------------------------------------------------------------------
// Constants
// ----------------------------------------------------------------------------
constexpr int      kLogDepth        = 32;
constexpr int      kLogLatencyMax   = 3;    // dyn_fail pulse to record in the log
constexpr int      kResumeMax       = 4;    // RESUME edge to the next operation at the pins
constexpr int      kHoldToPins      = 2;    // hold sampled in cycle h, pins idle from h+2
constexpr uint64_t kOverflowMax     = 0xFFFFFFFFull;
constexpr uint64_t kMisrPoly        = 0x1Bull;
constexpr int      kSigInstr        = 63;
constexpr int      kSigOp           = 7;
constexpr uint32_t kSigAddr         = 0xFFF;
constexpr int      kSigDynDelay     = 4;    // end cycle e to the signature dyn_fail pulse

enum class LogMode { Count = 0, Stop = 1, Stream = 2 };

// ----------------------------------------------------------------------------
// Records
// ----------------------------------------------------------------------------
struct LogRecord {
  int      inst  = 0;
  int      ctrl  = 0;
  int      pass  = 1;
  int      bg    = 0;
  int      instr = 0;
  int      op    = 0;
  uint32_t addr  = 0;
  int      step  = 0;               // margin step, beat 2 bits 53:52
  Bits     bits;                    // compare difference, or SIG ^ EXP_SIG
  uint64_t read_cycle = 0;          // read at the pins, or end cycle e + 1 for a signature
  uint64_t cycle = 0;               // dyn_fail pulse, the cycle it meets the fail tree
};

using RecordBeats = std::array<uint64_t, 3>;
using RecordWords = std::array<uint32_t, 6>;

RecordBeats record_beats(const LogRecord& record);
RecordWords record_words(const LogRecord& record);
RecordWords beats_to_words(const RecordBeats& beats);
LogRecord   decode_beats(const RecordBeats& beats);
std::string record_text(const LogRecord& record);
std::string beats_text(const RecordBeats& beats);

// ----------------------------------------------------------------------------
// Fails on the fail tree
// ----------------------------------------------------------------------------
// The k-th visible operation of the lane is the k-th test operation at the
// pins, so op_cycles[k] is its pin cycle. Returns false, with the reason in
// why, when a failing read has no pin cycle. A signature fail of a ROM sweep
// keeps its model distance to the last read before it.
bool place_fails(int inst, int ctrl, Shape shape, const LaneResult& lane,
                 const std::vector<uint64_t>& op_cycles, std::vector<LogRecord>& out,
                 std::string* why);

// `end_cycle` is the group's end cycle, or in a sweep the END of the step
LogRecord signature_record(int inst, int ctrl, uint64_t sig, uint64_t exp_sig, uint64_t end_cycle,
                           int step = 0);

struct LogConfig {
  LogMode mode = LogMode::Count;
  int     diag_inst = 0;
  int     capacity  = kLogDepth;    // free entries at the invoke, count mode
};

struct LogOutcome {
  std::vector<LogRecord> logged;    // in order of arrival
  std::vector<LogRecord> counted;
  uint64_t overflow = 0;            // OVERFLOW as read, saturated
  bool     saturated = false;
};

// Fails of every instance of the run, in any order. No POP during the run is
// assumed in count mode; in stop and stream mode every diagnosis fail is logged.
LogOutcome fail_tree(std::vector<LogRecord> fails, const LogConfig& cfg);

// Index into the logged diagnosis records of the fail that stops the owning
// controller, when `first` records were logged before the invoke or resume.
inline size_t stop_index(size_t first, int stop_count) {
  return first + static_cast<size_t>(stop_count) - 1;
}

// Indices of the logged diagnosis records that stop the owning controller,
// given the cycles in which RESUME was accepted. A record written at the
// edge that ends such a cycle, or later, counts towards the next stop.
std::vector<size_t> stop_records(const std::vector<LogRecord>& logged, int stop_count,
                                 const std::vector<uint64_t>& resume_cycles);

// ----------------------------------------------------------------------------
// Stream buffer
// ----------------------------------------------------------------------------
// Records the stream sends of a log emptied by CLEAR or an invoke, or left
// behind by a LOG_MODE write, after `moved` records have entered the buffer.
// The record in the buffer goes out whole and the rest never leave the log.
std::vector<LogRecord> stream_sent(const std::vector<LogRecord>& logged, size_t moved);

// ----------------------------------------------------------------------------
// ROM MISR
// ----------------------------------------------------------------------------
uint64_t misr_step(uint64_t misr, uint64_t data);
uint64_t misr_signature(const std::vector<uint64_t>& reads);

// Read data of every visible ROM read in order, taken from a copy of the
// macro. op_cycles as for place_fails; when empty, base_cycle + offset is used.
std::vector<uint64_t> rom_reads(const LaneResult& lane, MacroModel& mem,
                                const std::vector<uint64_t>& op_cycles, uint64_t base_cycle);

// signature of a fault-free ROM under the lane's reads
uint64_t rom_expected_signature(const LaneResult& lane, uint64_t init_seed);

#endif
