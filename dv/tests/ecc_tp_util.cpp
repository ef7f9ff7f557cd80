// ============================================================================
// ecc_tp_util.cpp : ECC-aware transparent runs and the ECC block
// ============================================================================
#include "ecc_tp_util.h"

#include <algorithm>
#include <random>

#include "log_util.h"
#include "transparent_util.h"

namespace {

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

// data columns of H, section 23.1
const uint8_t kRefColumns[64] = {
    0x07, 0x0b, 0x0d, 0x0e, 0x13, 0x15, 0x16, 0x19,
    0x1a, 0x1c, 0x23, 0x25, 0x26, 0x29, 0x2a, 0x2c,
    0x31, 0x32, 0x34, 0x38, 0x43, 0x45, 0x46, 0x49,
    0x4a, 0x4c, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62,
    0x64, 0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8a,
    0x8c, 0x91, 0x92, 0x94, 0x98, 0xa1, 0xa2, 0xa4,
    0xa8, 0xb0, 0xc1, 0xc2, 0xc4, 0xc8, 0xd0, 0xe0,
    0x1f, 0x3e, 0x7c, 0xf8, 0xf1, 0xe3, 0xc7, 0x8f};

uint8_t ref_encode(const Bits& word, int code_word) {
  uint8_t check = 0;
  for (int j = 0; j < 64; ++j)
    if (word.get(72 * code_word + j)) check ^= kRefColumns[j];
  return check;
}

Bits random_word(std::mt19937_64& random, int width) {
  Bits word;
  for (int k = 0; k < Bits::kWords; ++k) word.w[k] = random();
  return word.masked(width);
}

Bits ref_code_word(std::mt19937_64& random, Shape shape) {
  Bits word = random_word(random, shape_geom(shape).macro_w);
  for (int w = 0; w < ecc_ref_code_words(shape); ++w) word.set_field(72 * w + 64, 8, ref_encode(word, w));
  return word;
}

uint32_t capture_word(bool valid, uint32_t addr, int pass, const int cls[2]) {
  if (!valid) return 0;
  return (addr & 0x1FFFu) | (static_cast<uint32_t>(pass & 1) << 13) |
         (static_cast<uint32_t>(cls[0] & 3) << 16) | (static_cast<uint32_t>(cls[1] & 3) << 18) |
         (1u << 31);
}

}  // namespace

// ============================================================================
// Registers
// ============================================================================
std::string ecc_regs_text(const EccRegs& regs) {
  char text[96];
  snprintf(text, sizeof text, "COUNT 0x%08x CAPTURE 0x%08x SYNDROME 0x%04x TOLERATED %u",
           regs.count, regs.capture, regs.syndrome, regs.tolerated);
  return text;
}

bool ecc_same_regs(const EccRegs& a, const EccRegs& b) {
  return a.count == b.count && a.capture == b.capture && a.syndrome == b.syndrome &&
         a.tolerated == b.tolerated;
}

// ============================================================================
// Code reference
// ============================================================================
uint8_t ecc_ref_column(int bit) {
  return bit < 64 ? kRefColumns[bit] : static_cast<uint8_t>(1u << (bit - 64));
}

uint8_t ecc_ref_syndrome(const Bits& word, int code_word) {
  uint8_t syndrome = 0;
  for (int bit = 0; bit < 72; ++bit)
    if (word.get(72 * code_word + bit)) syndrome ^= ecc_ref_column(bit);
  return syndrome;
}

int ecc_ref_class(uint8_t syndrome) {
  if (syndrome == 0) return 0;
  for (int bit = 0; bit < 72; ++bit)
    if (ecc_ref_column(bit) == syndrome) return 1;
  return 2;
}

int ecc_ref_code_words(Shape shape) {
  if (shape != Shape::A && shape != Shape::B) return 0;
  const int width = shape_geom(shape).data_w;
  return width == 72 ? 1 : width == 144 ? 2 : 0;
}

// ============================================================================
// Contents
// ============================================================================
void ecc_fresh_code_words(Tb& tb, int inst, uint64_t seed) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) {
    tb.mem(inst).clear_faults();
    return;
  }
  MacroModel& mem = tb.mem(inst);
  mem = MacroModel(shape, mem.topo(), seed);
  if (ecc_ref_code_words(shape) == 0) return;

  std::mt19937_64 random(seed ^ 0x5DEECE66Dull);
  const uint32_t words = 1u << shape_geom(shape).addr_w;
  for (uint32_t addr = 0; addr < words; ++addr) mem.poke(addr, false, ref_code_word(random, shape));
  const uint32_t spare_words = static_cast<uint32_t>(mem.spare_rows()) << mem.topo().col_bits;
  for (uint32_t addr = 0; addr < spare_words; ++addr)
    mem.poke(addr, true, ref_code_word(random, shape));
}

void ecc_flip_bits(Tb& tb, int inst, uint32_t addr, const std::vector<int>& bits) {
  MacroModel& mem = tb.mem(inst);
  Bits word = mem.peek(addr, false);
  for (int bit : bits) word.set(bit, !word.get(bit));
  mem.poke(addr, false, word);
}

Fault ecc_stuck_in_place(const MacroModel& mem, uint32_t addr, int bit) {
  Fault fault = stuck_at_fault(mem, addr, false, bit, 0);
  fault.value = mem.cell(fault.prow, fault.pcol) ? 1 : 0;
  return fault;
}

std::vector<uint32_t> ecc_bad_words(const MacroModel& mem, uint32_t words) {
  std::vector<uint32_t> bad;
  const int code_words = ecc_ref_code_words(mem.shape());
  for (uint32_t addr = 0; addr < words; ++addr) {
    const Bits word = mem.peek(addr, false);
    for (int w = 0; w < code_words; ++w)
      if (ecc_ref_syndrome(word, w) != 0) {
        bad.push_back(addr);
        break;
      }
  }
  return bad;
}

// ============================================================================
// Runs
// ============================================================================
bool ecc_run_checked(Tb& tb, TestCtx& ctx, MarchRun& run, const MarchChecks& checks) {
  if (!transparent_run(tb, ctx, run)) return false;
  ecc_check(tb, ctx, run, checks);
  return true;
}

// ============================================================================
// Checks
// ============================================================================
void ecc_check(Tb& tb, TestCtx& ctx, const MarchRun& run, const MarchChecks& checks) {
  MarchChecks own = checks;
  own.log = false;
  march_check(tb, ctx, run, own);
  ecc_check_written_code_words(tb, ctx, run);
  march_check_ecc(tb, ctx, run);
  if (checks.log) ecc_check_log(tb, ctx, {&run});
}

void ecc_check_log(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs) {
  std::vector<LogRecord> fails;
  for (const MarchRun* run : runs) march_model_records(*run, fails);
  log_check_count_mode(tb, ctx, fails, "log");
}

void ecc_check_written_code_words(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  if (!run.plan.ecc) return;
  for (int inst : run.plan.members) {
    const int code_words = ecc_ref_code_words(tb.shape_of(inst));
    if (code_words == 0) continue;
    // A transparent write keeps the syndrome of the word it restores, which
    // is known only for a macro without faults.
    const MacroModel& before = run.before.at(inst);
    if (run.plan.transparent && !before.faults().empty()) continue;
    uint64_t writes = 0;
    for (const PinOp& op : march_test_ops(tb, inst)) {
      if (!op.we) continue;
      ++writes;
      for (int w = 0; w < code_words; ++w) {
        const uint8_t want = run.plan.transparent ? ecc_ref_syndrome(before.peek(op.addr, false), w) : 0;
        const uint8_t syndrome = ecc_ref_syndrome(op.wdata, w);
        if (!ctx.check(syndrome == want,
                       "inst %d: write @%u in cycle %llu, code word %d has syndrome 0x%02x, "
                       "expected 0x%02x", inst, op.addr, ull(op.cycle), w, syndrome, want))
          return;
      }
    }
    uint64_t model_writes = 0;
    for (const ModelOp& op : run.result.at(inst).ops) model_writes += op.we ? 1 : 0;
    ctx.check(writes == model_writes, "inst %d: %llu test writes at the pins, model %llu", inst,
              ull(writes), ull(model_writes));
  }
}

EccRegs ecc_check_soft_errors(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst,
                              const SoftErrors& errors) {
  const int code_words = ecc_ref_code_words(tb.shape_of(inst));
  const bool correct = run.plan.ecc_correct;
  uint32_t correctable = 0;
  uint32_t uncorrectable = 0;
  std::vector<uint64_t> dyn;
  bool captured = false;
  bool replaced = false;
  uint32_t capture_addr = 0;
  int capture_read_class = 0;
  int capture_class[2] = {0, 0};
  uint8_t capture_syndrome[2] = {0, 0};
  uint64_t reads = 0;

  for (const PinOp& op : march_test_ops(tb, inst)) {
    if (op.we) continue;
    ++reads;
    const auto found = errors.words.find(op.addr);
    if (found == errors.words.end()) continue;
    int cls[2] = {0, 0};
    uint8_t syndrome[2] = {0, 0};
    int read_class = 0;
    for (int w = 0; w < code_words; ++w) {
      syndrome[w] = ecc_ref_syndrome(found->second, w);
      cls[w] = ecc_ref_class(syndrome[w]);
      read_class = std::max(read_class, cls[w]);
    }
    if (read_class == 0) continue;
    if (read_class == 1) ++correctable;
    if (read_class == 2) ++uncorrectable;
    if (read_class == 2 || !correct) dyn.push_back(op.cycle + kFailDelay);
    const bool take = !captured || (!replaced && capture_read_class == 1 && read_class == 2);
    if (take) {
      replaced = captured;
      captured = true;
      capture_addr = op.addr;
      capture_read_class = read_class;
      for (int w = 0; w < 2; ++w) {
        capture_class[w] = cls[w];
        capture_syndrome[w] = syndrome[w];
      }
    }
  }
  ctx.check(reads > 0, "inst %d: no test read at the pins", inst);

  EccRegs want;
  want.count = std::min<uint32_t>(correctable, 0xFFFF) | (std::min<uint32_t>(uncorrectable, 0xFFFF) << 16);
  want.capture = capture_word(captured, capture_addr, 1, capture_class);
  want.syndrome = captured ? capture_syndrome[0] | (static_cast<uint32_t>(capture_syndrome[1]) << 8) : 0;

  // the signature sees the same word in both passes, so only read fails remain
  const auto lane = run.result.find(inst);
  if (ctx.check(lane != run.result.end(), "inst %d: no model lane", inst)) {
    const EccRegs model = march_model_ecc(lane->second.ecc);
    ctx.check(model.count == want.count && model.capture == want.capture &&
                  model.syndrome == want.syndrome,
              "inst %d: model ECC block %s, worked from the specification %s", inst,
              ecc_regs_text(model).c_str(), ecc_regs_text(want).c_str());
    std::vector<uint64_t> model_dyn;
    for (const ModelFail& fail : lane->second.fails) model_dyn.push_back(run.s + fail.dyn_offset());
    ctx.check(model_dyn == dyn, "inst %d: model fails in cycles %s, worked from the specification %s",
              inst, march_cycles_text(model_dyn).c_str(), march_cycles_text(dyn).c_str());

    // the record of a read fail holds the syndromes, zero above them
    for (const ModelFail& fail : lane->second.fails) {
      const auto found = errors.words.find(fail.addr);
      Bits syndromes;
      for (int w = 0; w < code_words && found != errors.words.end(); ++w)
        syndromes.set_field(8 * w, 8, ecc_ref_syndrome(found->second, w));
      if (!ctx.check(found != errors.words.end() && fail.syndromes && fail.pass == 1 &&
                         fail.failing_bits == syndromes,
                     "inst %d: model fail at word %u holds %s, syndromes %s expected", inst,
                     fail.addr, fail.failing_bits.to_hex(16).c_str(), syndromes.to_hex(16).c_str()))
        break;
    }
  }
  ctx.check(tb.dyn_fail_cycles(inst) == dyn, "inst %d: dyn_fail in cycles %s, expected %s", inst,
            march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(), march_cycles_text(dyn).c_str());
  const bool inst_fail = transparent_inst_fail(tb, ctx, inst);
  ctx.check(inst_fail == !dyn.empty(), "inst %d: INST_FAIL %d, expected %d", inst, inst_fail,
            !dyn.empty());
  return want;
}
