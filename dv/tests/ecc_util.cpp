// ============================================================================
// ecc_util.cpp : standard ECC group runs against the model
// ============================================================================
#include "ecc_util.h"

#include <algorithm>
#include <sstream>

#include "log_util.h"

namespace {

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

// spare I/O bits of enabled spare columns are neither driven nor compared
Bits compared_mask(Tb& tb, int inst) {
  const MacroModel& mem = tb.mem(inst);
  Bits mask = Bits::ones(mem.macro_w());
  if (inst < num_repairable(tb)) {
    const RepairFields rep = pin_fields(tb, inst);
    for (int k = 0; k < mem.spare_io(); ++k)
      if (rep.col_en[k]) mask.set(mem.data_w() + k, false);
  }
  return mask;
}

bool ecc_lane(const Tb& tb, const MarchRun& run, int inst) {
  return run.plan.ecc && !run.plan.transparent && ecc_code_words(tb.shape_of(inst)) > 0;
}

// classifies one read, then takes tolerated cells out of a main-pass read
EccRead classify(const Bits& diff, const ModelOp& op, int words, bool correct, EccTable& table) {
  EccRead read;
  read.offset = op.offset;
  read.pass = op.pass;
  read.addr = op.addr;
  read.raw = diff;
  for (int w = 0; w < words; ++w) {
    const Bits field = diff & ecc_code_word_mask(w);
    read.word_class[w] = ecc_class_of_count(field.popcount());
    read.syndrome[w] = ecc_word_syndrome(diff, w);
    read.cls = std::max(read.cls, read.word_class[w]);
  }
  if (!correct || op.spare) return read;

  // code word 0 first, one cell per code word
  for (int w = 0; w < words; ++w) {
    const Bits field = diff & ecc_code_word_mask(w);
    const EccTolerated* held = table.find(op.addr, w);
    if (held) {
      const int bit = kEccWordBits * w + held->bit;
      if (field.get(bit)) read.tolerated.set(bit, true);
    } else if (field.any() && !table.full()) {
      const int bit = field.first_set();
      EccTolerated entry;
      entry.addr = op.addr;
      entry.code_word = w;
      entry.bit = bit - kEccWordBits * w;
      table.entries.push_back(entry);
      read.tolerated.set(bit, true);
    }
  }
  return read;
}

std::string fails_text(const std::vector<ModelFail>& fails, size_t k) {
  if (k >= fails.size()) return "none";
  const ModelFail& f = fails[k];
  std::ostringstream text;
  text << "offset " << f.offset << " pass " << f.pass << " bg " << f.bg << " instr " << f.instr
       << " op " << f.op << " @" << f.addr << " bits " << f.failing_bits.to_hex(148)
       << (f.spare_fail ? " spare" : "");
  return text.str();
}

}  // namespace

// ============================================================================
// Faults
// ============================================================================
Fault ecc_stuck_pin(const MacroModel& mem, uint32_t addr, int bit, int pin_value) {
  Fault fault = stuck_main(mem, addr, bit, 0);
  fault.value = (pin_value & 1) ^ int(mem.inverted(fault.prow, fault.pcol));
  return fault;
}

Fault ecc_stuck_spare_pin(const MacroModel& mem, int k, int column, int bit, int pin_value) {
  Fault fault = stuck_spare_row(mem, k, column, bit, 0);
  fault.value = (pin_value & 1) ^ int(mem.inverted(fault.prow, fault.pcol));
  return fault;
}

// ============================================================================
// Standard ECC replay
// ============================================================================
void ecc_replay(Tb& tb, MarchRun& run) {
  run.result.clear();
  run.after.clear();
  uint64_t end = 0;

  for (int inst : run.plan.members) {
    const Shape shape = tb.shape_of(inst);
    const bool coded = ecc_lane(tb, run, inst);
    const int words = coded ? ecc_code_words(shape) : 0;
    const Bits mask = compared_mask(tb, inst);
    const Bits data_mask = Bits::ones(shape_data_width(shape));
    const LaneResult& lane = run.lane.at(static_cast<int>(shape));
    MacroModel mem = run.before.at(inst);

    LaneResult result;
    result.cost = lane.cost;
    result.end_offset = lane.end_offset;
    result.steps = lane.steps;
    result.ecc.active = coded;
    const auto before = run.ecc_before.find(inst);
    if (coded && before != run.ecc_before.end()) result.ecc.table = before->second;

    for (ModelOp op : lane.ops) {
      if (coded) op.data = ecc_encoded(op.data, words);
      result.ops.push_back(op);
      const uint64_t cycle = run.s + op.offset;
      if (op.we) {
        mem.write(cycle, op.addr, op.spare, op.data, mask);
        continue;
      }
      const Bits read_data = mem.read(cycle, op.addr, op.spare);
      if (shape == Shape::D) continue;

      const Bits diff = (read_data ^ op.data) & mask;
      Bits left = diff;
      if (coded) {
        const EccRead read = classify(diff, op, words, run.plan.ecc_correct, result.ecc.table);
        left = diff & ~read.tolerated;
        if (read.cls != EccClass::Clean) {
          EccRead kept = read;
          kept.failed = left.any();
          ecc_account(result.ecc, kept, words);
          result.ecc.reads.push_back(kept);
        }
      }
      if (!left.any()) continue;

      ModelFail fail;
      fail.offset = op.offset;
      fail.failing_bits = left;
      fail.spare_fail = op.spare || !(left & data_mask).any();
      fail.pass = op.pass;
      fail.bg = op.bg;
      fail.instr = op.instr;
      fail.op = op.op;
      fail.addr = op.addr;
      result.fails.push_back(fail);
    }

    end = std::max(end, result.end_offset);
    run.result[inst] = std::move(result);
    run.after.emplace(inst, std::move(mem));
  }
  run.end_cycle = run.s + end;
}

std::string ecc_compare_results(Tb& tb, const MarchRun& seen, const MarchRun& want, int inst) {
  const LaneResult& a = seen.result.at(inst);
  const LaneResult& b = want.result.at(inst);
  const RepairFields rep = inst < num_repairable(tb) ? pin_fields(tb, inst) : RepairFields();
  const std::vector<ModelFail> fails_a = compared_fails(a, rep, tb.mem(inst).data_w());
  const std::vector<ModelFail> fails_b = compared_fails(b, rep, tb.mem(inst).data_w());
  std::ostringstream text;
  const size_t count = std::min(fails_a.size(), fails_b.size());
  for (size_t k = 0; k < count; ++k) {
    const ModelFail& x = fails_a[k];
    const ModelFail& y = fails_b[k];
    if (x.offset != y.offset || x.failing_bits != y.failing_bits || x.spare_fail != y.spare_fail ||
        x.addr != y.addr || x.pass != y.pass) {
      text << "fail " << k << ": " << fails_text(fails_a, k) << " against " << fails_text(fails_b, k);
      return text.str();
    }
  }
  if (fails_a.size() != fails_b.size())
    text << fails_a.size() << " fails against " << fails_b.size() << ", first extra "
         << fails_text(fails_a.size() > fails_b.size() ? fails_a : fails_b, count);
  else if (a.ecc.active != b.ecc.active)
    text << "ECC active " << a.ecc.active << " against " << b.ecc.active;
  else if (a.ecc.count_word() != b.ecc.count_word() ||
           a.ecc.capture_word() != b.ecc.capture_word() ||
           a.ecc.syndrome_word() != b.ecc.syndrome_word() || !(a.ecc.table == b.ecc.table))
    text << "ECC block " << std::hex << a.ecc.count_word() << " " << a.ecc.capture_word() << " "
         << a.ecc.syndrome_word() << " " << ecc_table_text(a.ecc.table) << " against "
         << b.ecc.count_word() << " " << b.ecc.capture_word() << " " << b.ecc.syndrome_word() << " "
         << ecc_table_text(b.ecc.table);
  return text.str();
}

// ============================================================================
// Runs
// ============================================================================
MarchGroup ecc_group(const std::vector<int>& members, int row_bits, bool correct) {
  MarchGroup plan = march_group(0, 0, members, row_bits);
  plan.ecc = true;
  plan.ecc_correct = correct;
  return plan;
}

void ecc_start(Tb& tb, TestCtx& ctx, EccBench& bench) {
  ctx.check(wait_repair_ready(tb, 20000), "repair_ready low after the initial reset");
  bench.ra.clear_all(tb);
}

void ecc_clear(Tb& tb, TestCtx& ctx, EccBench& bench) {
  apb_write_ok(tb, ctx, reg::RA_CMD, reg::RA_CMD_CLEAR, "RA_CMD");
  tb.tick(2);
  bench.ra.clear_all(tb);
}

bool ecc_run(Tb& tb, TestCtx& ctx, EccBench& bench, MarchRun& run, const char* when) {
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 4000)) return false;
  const uint64_t limit = march_watchdog(run) + ra::kFinalMax;
  if (!ctx.check(tb.run_until_done(limit), "%s: mbist_done did not rise within %llu cycles", when,
                 ull(limit)))
    return false;
  tb.tick(4);

  // the lane model, with the replay as a second opinion
  march_evaluate(tb, run);
  MarchRun replay = run;
  ecc_replay(tb, replay);
  for (int inst : run.plan.members) {
    if (!ecc_lane(tb, run, inst)) continue;
    if (!ctx.check(run.result.at(inst).ecc.active, "%s: inst %d, the lane model did not classify",
                   when, inst))
      continue;
    const std::string differ = ecc_compare_results(tb, replay, run, inst);
    ctx.check(differ.empty(), "%s: inst %d, the replay and the lane model differ: %s", when, inst,
              differ.c_str());
  }
  bench.ra.feed_run(tb, run);

  for (int inst : run.plan.members) ecc_check_pins(tb, ctx, run, inst, when);
  check_done_cycle(tb, ctx, run, bench.ra.work_at_end(), when);
  check_run_fails(tb, ctx, run, false, when);
  ecc_check_flags(tb, ctx, run, when);
  march_check_ecc(tb, ctx, run);
  ecc_check_log(tb, ctx, run, when);
  check_ra(tb, ctx, bench.ra, when);
  return true;
}

// ============================================================================
// Checks
// ============================================================================
void ecc_check_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, const char* when) {
  const Shape shape = tb.shape_of(inst);
  const Bits mask = compared_mask(tb, inst);
  const int width = shape_macro_width(shape);
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  std::vector<ModelOp> model;
  for (const ModelOp& op : run.result.at(inst).ops)
    if (op_visible(shape, op)) model.push_back(op);

  const int words = ecc_lane(tb, run, inst) ? ecc_code_words(shape) : 0;
  const size_t count = std::min(pins.size(), model.size());
  for (size_t k = 0; k < count; ++k) {
    const ModelOp& want = model[k];
    const PinOp& seen = pins[k];
    const uint64_t cycle = run.s + want.offset;
    if (words && !ecc_is_code_word(seen.wdata, words)) {
      ctx.fail("%s: inst %d op %zu (%s%s @%u cycle %llu) drives %s, not a code word", when, inst, k,
               seen.we ? "w" : "r", seen.spare ? " spare" : "", seen.addr, ull(seen.cycle),
               seen.wdata.to_hex(width).c_str());
      return;
    }
    if (seen.cycle != cycle || seen.we != want.we || seen.spare != want.spare ||
        seen.addr != want.addr) {
      ctx.fail("%s: inst %d op %zu: %s%s @%u cycle %llu, model %s%s @%u cycle %llu", when, inst, k,
               seen.we ? "w" : "r", seen.spare ? " spare" : "", seen.addr, ull(seen.cycle),
               want.we ? "w" : "r", want.spare ? " spare" : "", want.addr, ull(cycle));
      return;
    }
    // only the collars of shapes A and B drive a read's expected word on wdata
    const bool driven = shape == Shape::A || shape == Shape::B || (shape == Shape::C && want.we);
    if (!driven) continue;
    if ((seen.wdata & mask) != (want.data & mask)) {
      ctx.fail("%s: inst %d op %zu (%s%s @%u, pass %d bg %d instr %d op %d) wdata %s, model %s",
               when, inst, k, want.we ? "w" : "r", want.spare ? " spare" : "", want.addr, want.pass,
               want.bg, want.instr, want.op, (seen.wdata & mask).to_hex(width).c_str(),
               (want.data & mask).to_hex(width).c_str());
      return;
    }
    if (want.we && (seen.wmask & Bits::ones(width)) != mask) {
      ctx.fail("%s: inst %d op %zu write @%u wmask %s, expected %s", when, inst, k, want.addr,
               (seen.wmask & Bits::ones(width)).to_hex(width).c_str(), mask.to_hex(width).c_str());
      return;
    }
  }
  ctx.check(pins.size() == model.size(), "%s: inst %d has %zu test ops at the pins, model %zu", when,
            inst, pins.size(), model.size());
}

void ecc_check_flags(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when) {
  uint64_t inst_mask = 0, spare_mask = 0;
  for (const auto& entry : run.result) {
    if (entry.second.inst_fail()) inst_mask |= 1ull << entry.first;
    if (entry.second.spare_fail()) spare_mask |= 1ull << entry.first;
  }
  const uint64_t seen_spare =
      apb_read_ok(tb, ctx, reg::SPARE_FAIL_LO, "SPARE_FAIL_LO") |
      uint64_t(apb_read_ok(tb, ctx, reg::SPARE_FAIL_HI, "SPARE_FAIL_HI")) << 32;
  ctx.check(seen_spare == spare_mask, "%s: SPARE_FAIL 0x%llx, model 0x%llx", when, ull(seen_spare),
            ull(spare_mask));

  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  const uint32_t want = reg::ST_DONE | (inst_mask ? reg::ST_FAIL : 0u) |
                        (spare_mask ? reg::ST_SPARE_FAIL : 0u);
  const uint32_t flags = reg::ST_BUSY | reg::ST_DONE | reg::ST_FAIL | reg::ST_ABORTED |
                         reg::ST_ERROR | reg::ST_SPARE_FAIL;
  ctx.check((status & flags) == want, "%s: STATUS 0x%08x, expected flags 0x%03x", when, status, want);
  ctx.check(tb.fail() == (inst_mask != 0), "%s: mbist_fail %d, model %d", when, tb.fail(),
            inst_mask != 0);
  const uint32_t group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  ctx.check(group_fail == (inst_mask ? 1u << run.plan.group : 0u), "%s: GROUP_FAIL 0x%04x, model 0x%04x",
            when, group_fail, inst_mask ? 1u << run.plan.group : 0u);
}

void ecc_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when) {
  std::vector<LogRecord> fails;
  march_model_records(run, fails);
  const std::string what = std::string(when) + ": log";
  log_check_count_mode(tb, ctx, fails, what.c_str());
}

// ============================================================================
// Model summaries
// ============================================================================
size_t ecc_failing_reads(const MarchRun& run, int inst) { return run.result.at(inst).fails.size(); }

bool ecc_inst_fail(const MarchRun& run, int inst) { return run.result.at(inst).inst_fail(); }

bool ecc_spare_fail(const MarchRun& run, int inst) { return run.result.at(inst).spare_fail(); }
