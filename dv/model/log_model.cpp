// ============================================================================
// log_model.cpp : fail tree, diagnostic log and ROM MISR reference model
// ============================================================================
#include "log_model.h"

#include <algorithm>
#include <cstdio>
#include <iterator>
#include <map>

// ============================================================================
// Records
// ============================================================================
RecordBeats record_beats(const LogRecord& record) {
  RecordBeats beats = {0, 0, 0};
  beats[0] = static_cast<uint64_t>(record.inst & 0x3F) |
             (static_cast<uint64_t>(record.ctrl & 0x3) << 6) |
             (static_cast<uint64_t>(record.pass & 0x1) << 8) |
             (static_cast<uint64_t>(record.bg & 0x7) << 9) |
             (static_cast<uint64_t>(record.instr & 0x3F) << 12) |
             (static_cast<uint64_t>(record.op & 0x7) << 18) |
             (static_cast<uint64_t>(record.addr & 0x1FFF) << 21) |
             (record.bits.field(0, 30) << 34);
  beats[1] = record.bits.field(30, 64);
  beats[2] = record.bits.field(94, 52) | (static_cast<uint64_t>(record.step & 0x3) << 52);
  return beats;
}

RecordWords beats_to_words(const RecordBeats& beats) {
  RecordWords words;
  for (int k = 0; k < 3; ++k) {
    words[2 * k] = static_cast<uint32_t>(beats[k]);
    words[2 * k + 1] = static_cast<uint32_t>(beats[k] >> 32);
  }
  return words;
}

RecordWords record_words(const LogRecord& record) { return beats_to_words(record_beats(record)); }

LogRecord decode_beats(const RecordBeats& beats) {
  LogRecord record;
  record.inst = static_cast<int>(beats[0] & 0x3F);
  record.ctrl = static_cast<int>((beats[0] >> 6) & 0x3);
  record.pass = static_cast<int>((beats[0] >> 8) & 0x1);
  record.bg = static_cast<int>((beats[0] >> 9) & 0x7);
  record.instr = static_cast<int>((beats[0] >> 12) & 0x3F);
  record.op = static_cast<int>((beats[0] >> 18) & 0x7);
  record.addr = static_cast<uint32_t>((beats[0] >> 21) & 0x1FFF);
  record.bits.set_field(0, 30, beats[0] >> 34);
  record.bits.set_field(30, 64, beats[1]);
  record.bits.set_field(94, 52, beats[2] & ((1ull << 52) - 1));
  record.step = static_cast<int>((beats[2] >> 52) & 0x3);
  return record;
}

std::string record_text(const LogRecord& record) {
  char text[176];
  std::snprintf(text, sizeof text,
                "inst %d ctrl %d step %d pass %d bg %d instr %d op %d addr 0x%x bits ",
                record.inst, record.ctrl, record.step, record.pass, record.bg, record.instr,
                record.op, record.addr);
  return text + record.bits.to_hex(146);
}

std::string beats_text(const RecordBeats& beats) {
  char text[80];
  std::snprintf(text, sizeof text, "%016llx %016llx %016llx",
                static_cast<unsigned long long>(beats[0]),
                static_cast<unsigned long long>(beats[1]),
                static_cast<unsigned long long>(beats[2]));
  return text;
}

// ============================================================================
// Fails on the fail tree
// ============================================================================
bool place_fails(int inst, int ctrl, Shape shape, const LaneResult& lane,
                 const std::vector<uint64_t>& op_cycles, std::vector<LogRecord>& out,
                 std::string* why) {
  // visible ops by unfrozen offset, one op per cycle and lane
  std::map<uint64_t, size_t> index_of;
  size_t visible = 0;
  for (const ModelOp& op : lane.ops) {
    if (!op_visible(shape, op)) continue;
    index_of[op.offset] = visible++;
  }

  for (const ModelFail& fail : lane.fails) {
    // the ROM has no comparator, so its fails are signature compares
    auto found = index_of.find(fail.offset);
    uint64_t distance = 0;
    if (shape == Shape::D) {
      found = index_of.lower_bound(fail.offset);
      if (found == index_of.begin()) {
        found = index_of.end();
      } else {
        found = std::prev(found);
        distance = fail.offset - found->first;
      }
    }
    if (found == index_of.end() || found->second >= op_cycles.size()) {
      if (why)
        *why = "inst " + std::to_string(inst) + ": failing read at model offset " +
               std::to_string(fail.offset) + " never reached the pins";
      return false;
    }
    LogRecord record;
    record.inst = inst;
    record.ctrl = ctrl;
    record.pass = fail.pass;
    record.bg = fail.bg;
    record.instr = fail.instr;
    record.op = fail.op;
    record.addr = fail.addr;
    record.step = fail.step;
    record.bits = fail.failing_bits;
    record.read_cycle = op_cycles[found->second] + distance;
    record.cycle = record.read_cycle + kFailDelay;
    out.push_back(record);
  }
  return true;
}

LogRecord signature_record(int inst, int ctrl, uint64_t sig, uint64_t exp_sig, uint64_t end_cycle,
                           int step) {
  LogRecord record;
  record.inst = inst;
  record.ctrl = ctrl;
  record.step = step;
  record.pass = 1;
  record.bg = 0;
  record.instr = kSigInstr;
  record.op = kSigOp;
  record.addr = kSigAddr;
  record.bits = Bits(sig ^ exp_sig);
  record.cycle = end_cycle + kSigDynDelay;
  record.read_cycle = record.cycle - kFailDelay;
  return record;
}

// ============================================================================
// Fail tree and log
// ============================================================================
LogOutcome fail_tree(std::vector<LogRecord> fails, const LogConfig& cfg) {
  std::stable_sort(fails.begin(), fails.end(), [](const LogRecord& a, const LogRecord& b) {
    return a.cycle != b.cycle ? a.cycle < b.cycle : a.inst < b.inst;
  });

  LogOutcome outcome;
  size_t k = 0;
  while (k < fails.size()) {
    size_t end = k;
    while (end < fails.size() && fails[end].cycle == fails[k].cycle) ++end;

    // one record per cycle at most
    int winner = -1;
    for (size_t j = k; j < end; ++j) {
      const bool eligible = cfg.mode == LogMode::Count || fails[j].inst == cfg.diag_inst;
      if (!eligible) continue;
      if (cfg.mode == LogMode::Count &&
          outcome.logged.size() >= static_cast<size_t>(cfg.capacity))
        continue;
      winner = static_cast<int>(j);
      break;
    }
    for (size_t j = k; j < end; ++j) {
      if (static_cast<int>(j) == winner)
        outcome.logged.push_back(fails[j]);
      else
        outcome.counted.push_back(fails[j]);
    }
    k = end;
  }

  const uint64_t total = outcome.counted.size();
  outcome.overflow = std::min<uint64_t>(total, kOverflowMax);
  outcome.saturated = total >= kOverflowMax;
  return outcome;
}

// ============================================================================
// Stops and stream buffer
// ============================================================================
std::vector<size_t> stop_records(const std::vector<LogRecord>& logged, int stop_count,
                                 const std::vector<uint64_t>& resume_cycles) {
  std::vector<size_t> stops;
  if (stop_count <= 0) return stops;
  size_t next_resume = 0;
  int count = 0;
  for (size_t k = 0; k < logged.size(); ++k) {
    const uint64_t in_log = logged[k].cycle + kLogLatencyMax;
    while (next_resume < resume_cycles.size() && resume_cycles[next_resume] < in_log) {
      count = 0;
      ++next_resume;
    }
    if (++count == stop_count) stops.push_back(k);
  }
  return stops;
}

std::vector<LogRecord> stream_sent(const std::vector<LogRecord>& logged, size_t moved) {
  return std::vector<LogRecord>(logged.begin(),
                                logged.begin() + static_cast<std::ptrdiff_t>(std::min(moved, logged.size())));
}

// ============================================================================
// ROM MISR
// ============================================================================
uint64_t misr_step(uint64_t misr, uint64_t data) {
  const uint64_t feedback = (misr >> 63) ? kMisrPoly : 0;
  return (misr << 1) ^ feedback ^ data;
}

uint64_t misr_signature(const std::vector<uint64_t>& reads) {
  uint64_t misr = 0;
  for (uint64_t data : reads) misr = misr_step(misr, data);
  return misr;
}

std::vector<uint64_t> rom_reads(const LaneResult& lane, MacroModel& mem,
                                const std::vector<uint64_t>& op_cycles, uint64_t base_cycle) {
  std::vector<uint64_t> reads;
  size_t visible = 0;
  for (const ModelOp& op : lane.ops) {
    if (!op_visible(Shape::D, op)) continue;
    const uint64_t cycle = visible < op_cycles.size() ? op_cycles[visible] : base_cycle + op.offset;
    ++visible;
    reads.push_back(mem.read(cycle, op.addr, false).w[0]);
  }
  return reads;
}

uint64_t rom_expected_signature(const LaneResult& lane, uint64_t init_seed) {
  uint64_t misr = 0;
  for (const ModelOp& op : lane.ops)
    if (op_visible(Shape::D, op)) misr = misr_step(misr, MacroModel::rom_word(init_seed, op.addr));
  return misr;
}
