// ============================================================================
// tests_ecc_regs.cpp : ECC fields of GROUP_CFG and the ECC block
// ============================================================================
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "ecc_tp_util.h"
#include "transparent_util.h"

namespace {

constexpr int kRows = 2;
constexpr uint16_t kOffsets[4] = {0x0, 0x4, 0x8, 0xC};
const char* const kNames[4] = {"ECC_COUNT", "ECC_CAPTURE", "ECC_SYNDROME", "ECC_TOLERATED"};

void wait_repair_ready(Tb& tb, TestCtx& ctx) {
  for (int k = 0; k < 1000 && !tb.repair_ready(); ++k) tb.tick();
  ctx.check(tb.repair_ready(), "repair_ready did not rise within 1000 cycles of reset");
}

// a write that must be refused and leave every field as it was
void refused(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t data, uint8_t strb, const char* why) {
  const uint32_t before = apb_read_ok(tb, ctx, addr);
  bool err = false;
  tb.apb_write(addr, data, &err, strb);
  ctx.check(err, "write 0x%08x (strobes 0x%x) to 0x%03x not refused: %s", data, strb, addr, why);
  ctx.check(tb.apb_last_rdata() == 0, "refused write returned PRDATA 0x%08x", tb.apb_last_rdata());
  const uint32_t after = apb_read_ok(tb, ctx, addr);
  ctx.check(after == before, "refused write (%s) changed 0x%03x from 0x%08x to 0x%08x", why, addr,
            before, after);
}

// a write that must be taken, read back as `expect`
void accepted(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t data, uint8_t strb, uint32_t expect,
              const char* why) {
  bool err = false;
  tb.apb_write(addr, data, &err, strb);
  ctx.check(!err, "write 0x%08x (strobes 0x%x) to 0x%03x refused: %s", data, strb, addr, why);
  const uint32_t value = apb_read_ok(tb, ctx, addr);
  ctx.check(value == expect, "0x%03x reads 0x%08x after %s, expected 0x%08x", addr, value, why,
            expect);
}

void check_block_zero(Tb& tb, TestCtx& ctx, int inst, const char* when) {
  for (int k = 0; k < 4; ++k) {
    bool err = false;
    const uint32_t value = tb.apb_read(static_cast<uint16_t>(reg::ecc_count(inst) + kOffsets[k]), &err);
    ctx.check(!err && value == 0, "inst %d (shape %s) %s %s: reads 0x%08x, PSLVERR %d", inst,
              shape_name(tb.shape_of(inst)), kNames[k], when, value, err);
  }
}

MarchGroup ecc_plan(int ctrl, int group, const std::vector<int>& members, bool transparent,
                    bool correct) {
  MarchGroup plan = march_group(ctrl, group, members, kRows);
  plan.transparent = transparent;
  plan.ecc = true;
  plan.ecc_correct = correct;
  return plan;
}

uint32_t capture_of(uint32_t addr, int class0, int class1) {
  return addr | (1u << 13) | (static_cast<uint32_t>(class0) << 16) |
         (static_cast<uint32_t>(class1) << 18) | (1u << 31);
}

}  // namespace

// ============================================================================
// GROUP_CFG
// ============================================================================
SMB_TEST(ecc_reg_group_cfg_fields, CFG_REDUCED) {
  wait_repair_ready(tb, ctx);
  const uint32_t ecc = reg::GCFG_ECC;
  const uint32_t correct = reg::GCFG_ECC_CORRECT;
  const uint32_t transparent = reg::GCFG_TRANSPARENT;

  // ECC combines with every program and with TRANSPARENT
  for (int g = 0; g < 16; ++g) {
    const uint16_t addr = reg::group_cfg(g);
    const int prog = g % 4;
    const uint32_t base = reg::group_cfg_value(g % NUM_CTRL, prog);
    const uint32_t tp = prog == reg::PROG_TWO_PORT ? 0u : ((g / 4) & 1u ? transparent : 0u);
    accepted(tb, ctx, addr, base | tp | ecc, 0xF, base | tp | ecc, "ECC alone");
    accepted(tb, ctx, addr, base | tp | ecc | correct, 0xF, base | tp | ecc | correct,
             "ECC and ECC_CORRECT");
    refused(tb, ctx, addr, reg::group_cfg_value((g + 1) % NUM_CTRL, prog ^ 1) | correct, 0xF,
            "ECC_CORRECT without ECC over ECC and ECC_CORRECT");
    accepted(tb, ctx, addr, base, 0xF, base, "ECC fields cleared");
    refused(tb, ctx, addr, base | tp | correct, 0xF, "ECC_CORRECT without ECC over a clear group");
  }

  // Reserved bits read as zero. MARGIN stays clear, because MARGIN with
  // TRANSPARENT is refused.
  const uint16_t addr = reg::group_cfg(5);
  accepted(tb, ctx, addr, 0xFFFF0FCFu, 0xF, 0x703u, "reserved bits set");

  // Both fields lie in byte lane 1, so a strobe either writes both or keeps both.
  accepted(tb, ctx, addr, reg::group_cfg_value(1, 2) | ecc | correct, 0xF,
           reg::group_cfg_value(1, 2) | ecc | correct, "full write");
  refused(tb, ctx, addr, reg::group_cfg_value(3, 0) | correct, 0x2,
          "lane 1 alone clears ECC and keeps ECC_CORRECT");
  accepted(tb, ctx, addr, reg::group_cfg_value(3, 1) | correct, 0x1,
           reg::group_cfg_value(3, 1) | ecc | correct, "lane 0 alone, lane 1 kept");
  accepted(tb, ctx, addr, 0, 0x2, reg::group_cfg_value(3, 1), "lane 1 alone clears both");
  accepted(tb, ctx, addr, reg::group_cfg_value(2, 0) | correct, 0x1, reg::group_cfg_value(2, 0),
           "ECC_CORRECT in a lane that is not written");
  refused(tb, ctx, addr, reg::group_cfg_value(0, 3) | correct, 0x3,
          "lanes 0 and 1 with ECC_CORRECT alone");
  accepted(tb, ctx, addr, ecc, 0x2, reg::group_cfg_value(2, 0) | ecc, "lane 1 sets ECC");
  refused(tb, ctx, addr, correct, 0x2, "lane 1 swaps ECC for ECC_CORRECT");
  accepted(tb, ctx, addr, correct | ecc | 0xFF0000u, 0x6, reg::group_cfg_value(2, 0) | ecc | correct,
           "lanes 1 and 2 with both fields");

  // the two-port program still refuses TRANSPARENT, with or without ECC
  refused(tb, ctx, addr, reg::group_cfg_value(0, reg::PROG_TWO_PORT) | transparent | ecc, 0xF,
          "PROG 3 with TRANSPARENT and ECC");
  accepted(tb, ctx, addr, reg::group_cfg_value(0, reg::PROG_TWO_PORT) | ecc | correct, 0xF,
           reg::group_cfg_value(0, reg::PROG_TWO_PORT) | ecc | correct, "PROG 3 with ECC");
}

// ============================================================================
// ECC block
// ============================================================================
SMB_TEST(ecc_reg_block_access, CFG_REDUCED) {
  wait_repair_ready(tb, ctx);
  for (int inst = 0; inst < tb.num_inst(); ++inst) check_block_zero(tb, ctx, inst, "after reset");

  // section 6.1 refuses offsets of missing instances while section 23.7 reads
  // them as zero, so only the value is checked there
  for (int inst : {tb.num_inst(), 47}) {
    bool err = false;
    const uint32_t value = tb.apb_read(reg::ecc_count(inst), &err);
    ctx.check(value == 0, "ECC_COUNT of missing instance %d reads 0x%08x", inst, value);
  }

  // counts and captures on shapes A and B, none on C and D
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);
  const std::vector<int> members = {a, b, c, d};
  for (int inst : members) ecc_fresh_code_words(tb, inst, ctx.seed * 101 + static_cast<uint64_t>(inst));
  ecc_flip_bits(tb, a, 2, {9});
  ecc_flip_bits(tb, b, 5, {100, 101});
  MarchRun run;
  run.plan = ecc_plan(0, 4, members, true, true);
  if (!ecc_run_checked(tb, ctx, run)) return;

  const EccRegs seen_a = march_read_ecc(tb, ctx, a);
  const EccRegs seen_b = march_read_ecc(tb, ctx, b);
  ctx.check(reg::ecc_correctable(seen_a.count) == 18 && reg::ecc_uncorrectable(seen_a.count) == 0,
            "inst %d: ECC_COUNT 0x%08x, 18 correctable reads of word 2", a, seen_a.count);
  ctx.check(reg::ecc_correctable(seen_b.count) == 0 && reg::ecc_uncorrectable(seen_b.count) == 18,
            "inst %d: ECC_COUNT 0x%08x, 18 uncorrectable reads of word 5", b, seen_b.count);
  for (int inst : {c, d, c + 1, d + 1}) check_block_zero(tb, ctx, inst, "after an ECC run");

  // every write is refused, with every strobe pattern, and changes nothing
  for (int inst = 0; inst < tb.num_inst(); ++inst)
    for (int k = 0; k < 4; ++k) {
      const uint16_t addr = static_cast<uint16_t>(reg::ecc_count(inst) + kOffsets[k]);
      const uint8_t strb = static_cast<uint8_t>(1u << (inst % 4)) | (k == 0 ? 0xF : 0);
      const uint32_t before = apb_read_ok(tb, ctx, addr, kNames[k]);
      bool err = false;
      tb.apb_write(addr, 0xFFFFFFFFu, &err, strb);
      ctx.check(err && tb.apb_last_rdata() == 0,
                "write of inst %d %s not refused (PSLVERR %d, PRDATA 0x%08x)", inst, kNames[k], err,
                tb.apb_last_rdata());
      const uint32_t after = apb_read_ok(tb, ctx, addr, kNames[k]);
      ctx.check(after == before, "refused write changed inst %d %s from 0x%08x to 0x%08x", inst,
                kNames[k], before, after);
    }
  march_check_ecc(tb, ctx, run);
}

// ============================================================================
// Invoke clears counts and capture, and keeps the table
// ============================================================================
SMB_TEST(ecc_reg_invoke_clears, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int c = tb.first_of(Shape::C);

  // tolerated cell and counts on instance a + 1
  ecc_fresh_code_words(tb, a + 1, ctx.seed * 7 + 1);
  tb.mem(a + 1).add_fault(stuck_at_fault(tb.mem(a + 1), 13, false, 40, 1));
  MarchRun first;
  first.plan = ecc_plan(1, 2, {a + 1}, false, true);
  if (!ecc_run_checked(tb, ctx, first)) return;
  const EccRegs held = march_read_ecc(tb, ctx, a + 1);
  ctx.check(held.count != 0 && reg::ecc_capture_valid(held.capture) && held.tolerated == 1,
            "inst %d: %s after a run with a stuck cell and ECC_CORRECT", a + 1,
            ecc_regs_text(held).c_str());

  // counts on instance a from a transparent group that leaves a + 1 out
  ecc_fresh_code_words(tb, a, ctx.seed * 7 + 2);
  ecc_flip_bits(tb, a, 7, {12});
  MarchRun second;
  second.plan = ecc_plan(2, 9, {a}, true, true);
  if (!ecc_run_checked(tb, ctx, second)) return;
  const EccRegs kept = march_read_ecc(tb, ctx, a + 1);
  ctx.check(kept.count == 0 && kept.capture == 0 && kept.syndrome == 0 && kept.tolerated == 1,
            "inst %d outside the second run: %s, only ECC_TOLERATED 1 expected", a + 1,
            ecc_regs_text(kept).c_str());
  const EccRegs counted = march_read_ecc(tb, ctx, a);
  ctx.check(counted.count == 18 && counted.capture == capture_of(7, 1, 0) &&
                counted.syndrome == ecc_ref_column(12),
            "inst %d: %s after 18 reads of a correctable word 7", a, ecc_regs_text(counted).c_str());

  // an invoke of a group without ECC and without either instance
  MarchRun third;
  third.plan = march_group(0, 0, {c}, kRows);
  if (!ecc_run_checked(tb, ctx, third)) return;
  for (int inst : {a, a + 1}) {
    const EccRegs after = march_read_ecc(tb, ctx, inst);
    ctx.check(after.count == 0 && after.capture == 0 && after.syndrome == 0 &&
                  after.tolerated == (inst == a + 1 ? 1u : 0u),
              "inst %d after an invoke without ECC: %s", inst, ecc_regs_text(after).c_str());
  }

  // a transparent group with ECC_CORRECT neither reads nor changes the table
  MarchRun fourth;
  fourth.plan = ecc_plan(3, 15, {a + 1}, true, true);
  if (!ecc_run_checked(tb, ctx, fourth)) return;
  const EccRegs last = march_read_ecc(tb, ctx, a + 1);
  ctx.check(last.tolerated == 1 && !transparent_inst_fail(tb, ctx, a + 1),
            "inst %d after a transparent group: %s, the table entry kept and a pass expected",
            a + 1, ecc_regs_text(last).c_str());
}

// ============================================================================
// Tolerated-cell table
// ============================================================================
// Two stuck cells are tolerated and the group passes, again at the next
// invoke. RA_CMD.CLEAR empties the table. Five stuck cells then fill the
// table and the fifth word fails alone.
SMB_TEST(ecc_reg_tolerated_clear, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A) + 2;
  ecc_fresh_code_words(tb, a, ctx.seed * 11 + 5);
  MacroModel& mem = tb.mem(a);
  mem.add_fault(stuck_at_fault(mem, 4, false, 10, 1));
  mem.add_fault(stuck_at_fault(mem, 9, false, 70, 0));

  uint32_t count = 0;
  for (int trial = 0; trial < 2; ++trial) {
    MarchRun run;
    run.plan = ecc_plan(3, 6, {a}, false, true);
    if (!ecc_run_checked(tb, ctx, run)) return;
    const EccRegs regs = march_read_ecc(tb, ctx, a);
    ctx.check(regs.tolerated == 2 && !transparent_inst_fail(tb, ctx, a) && !tb.fail() &&
                  tb.dyn_fail_cycles(a).empty(),
              "invoke %d: %s, INST_FAIL %d, two tolerated cells and a pass expected", trial,
              ecc_regs_text(regs).c_str(), transparent_inst_fail(tb, ctx, a));
    ctx.check(reg::ecc_correctable(regs.count) > 0 && reg::ecc_uncorrectable(regs.count) == 0,
              "invoke %d: ECC_COUNT 0x%08x", trial, regs.count);
    if (trial == 1)
      ctx.check(regs.count == count, "ECC_COUNT 0x%08x at the second invoke, 0x%08x at the first",
                regs.count, count);
    count = regs.count;
  }

  bool err = false;
  tb.apb_write(SMB_RA_CMD, SMB_RA_CMD_CLEAR, &err);
  ctx.check(!err, "RA_CMD.CLEAR refused");
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    const uint32_t tolerated = apb_read_ok(tb, ctx, reg::ecc_tolerated(inst), "ECC_TOLERATED");
    ctx.check(tolerated == 0, "inst %d: ECC_TOLERATED %u after RA_CMD.CLEAR", inst, tolerated);
  }

  mem.add_fault(stuck_at_fault(mem, 14, false, 0, 1));
  mem.add_fault(stuck_at_fault(mem, 20, false, 64, 1));
  mem.add_fault(stuck_at_fault(mem, 27, false, 31, 0));
  MarchRun full;
  full.plan = ecc_plan(3, 6, {a}, false, true);
  if (!ecc_run_checked(tb, ctx, full)) return;
  const EccRegs regs = march_read_ecc(tb, ctx, a);
  ctx.check(regs.tolerated == 4 && transparent_inst_fail(tb, ctx, a) &&
                !tb.dyn_fail_cycles(a).empty(),
            "five stuck words: %s, INST_FAIL %d, a full table and a fail expected",
            ecc_regs_text(regs).c_str(), transparent_inst_fail(tb, ctx, a));

  // the fails are reads of one word only
  std::map<uint64_t, uint32_t> reads;
  for (const PinOp& op : march_test_ops(tb, a))
    if (!op.we) reads[op.cycle] = op.addr;
  std::map<uint32_t, int> failing;
  for (uint64_t cycle : tb.dyn_fail_cycles(a)) {
    const auto found = reads.find(cycle - kFailDelay);
    if (found != reads.end()) ++failing[found->second];
  }
  ctx.check(failing.size() == 1, "fails on %zu words with a full table, one expected",
            failing.size());
}

// ============================================================================
// Capture
// ============================================================================
// The first read that is not clean is captured. An uncorrectable read
// replaces a correctable capture once, and the capture then stays.
SMB_TEST(ecc_reg_capture_replaced_once, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B) + 1;
  struct Flip {
    int inst;
    uint32_t addr;
    std::vector<int> bits;
  };
  struct Case {
    std::vector<Flip> flips;
    uint32_t addr_a;
    int class_a;
    uint32_t addr_b;
    int class_b0;
    int class_b1;
  };
  const Case cases[] = {
      // correctable, then two uncorrectable words
      {{{a, 1, {5}}, {a, 3, {7, 8}}, {a, 5, {60, 65}}, {b, 2, {33}}, {b, 6, {72 + 3, 72 + 4}},
        {b, 9, {1, 2}}},
       3, 2, 6, 0, 2},
      // uncorrectable first, correctable later
      {{{a, 1, {20, 21}}, {a, 3, {22}}, {b, 2, {72 + 3, 72 + 4}}, {b, 6, {0}}}, 1, 2, 2, 0, 2},
      // only correctable words
      {{{a, 1, {64}}, {a, 3, {2}}, {b, 2, {71}}, {b, 6, {72 + 71}}}, 1, 1, 2, 1, 0},
  };

  int index = 0;
  for (const Case& c : cases) {
    for (int inst : {a, b}) ecc_fresh_code_words(tb, inst, ctx.seed * 3 + static_cast<uint64_t>(index));
    SoftErrors errors[2];
    for (const Flip& flip : c.flips) {
      ecc_flip_bits(tb, flip.inst, flip.addr, flip.bits);
      errors[flip.inst == a ? 0 : 1].words[flip.addr] = tb.mem(flip.inst).peek(flip.addr, false);
    }
    MarchRun run;
    run.plan = ecc_plan(index % NUM_CTRL, 10 + index, {a, b}, true, true);
    if (!ecc_run_checked(tb, ctx, run)) return;
    ecc_check_soft_errors(tb, ctx, run, a, errors[0]);
    ecc_check_soft_errors(tb, ctx, run, b, errors[1]);

    const EccRegs seen_a = march_read_ecc(tb, ctx, a);
    const EccRegs seen_b = march_read_ecc(tb, ctx, b);
    const Bits word_a = run.before.at(a).peek(c.addr_a, false);
    const Bits word_b = run.before.at(b).peek(c.addr_b, false);
    const uint32_t syndrome_b = ecc_ref_syndrome(word_b, 0) |
                                (static_cast<uint32_t>(ecc_ref_syndrome(word_b, 1)) << 8);
    ctx.check(seen_a.capture == capture_of(c.addr_a, c.class_a, 0) &&
                  seen_a.syndrome == ecc_ref_syndrome(word_a, 0),
              "case %d inst %d: %s, word %u with class %d expected", index, a,
              ecc_regs_text(seen_a).c_str(), c.addr_a, c.class_a);
    ctx.check(seen_b.capture == capture_of(c.addr_b, c.class_b0, c.class_b1) &&
                  seen_b.syndrome == syndrome_b,
              "case %d inst %d: %s, word %u with classes %d and %d expected", index, b,
              ecc_regs_text(seen_b).c_str(), c.addr_b, c.class_b0, c.class_b1);
    if (ctx.failures()) return;
    ++index;
  }
}

// ============================================================================
// Full tile
// ============================================================================
// Instances above 31 sit at 0x700 and up. The first and last instances of
// shape B count and fail, and every offset of shapes C and D reads zero.
SMB_TEST(ecc_reg_block_full_tile, CFG_FULL) {
  wait_repair_ready(tb, ctx);
  for (int inst = 0; inst < tb.num_inst(); ++inst) check_block_zero(tb, ctx, inst, "after reset");

  const int last_a = tb.first_of(Shape::B) - 1;
  const int first_b = tb.first_of(Shape::B);
  const int last_b = tb.first_of(Shape::C) - 1;
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D) + tb.num_of(Shape::D) - 1;
  const std::vector<int> members = {last_a, first_b, last_b, c, d};
  for (int inst : members) ecc_fresh_code_words(tb, inst, ctx.seed * 37 + static_cast<uint64_t>(inst));
  ecc_flip_bits(tb, last_a, 6, {70});
  ecc_flip_bits(tb, first_b, 9, {3, 4});
  ecc_flip_bits(tb, last_b, 13, {72 + 63});
  ecc_flip_bits(tb, last_b, 2, {72 + 1, 72 + 2});

  MarchRun run;
  run.plan = ecc_plan(1, 7, members, true, true);
  if (!ecc_run_checked(tb, ctx, run)) return;

  const struct {
    int inst;
    uint32_t count;
    uint32_t addr;
    int class0;
    int class1;
  } expected[] = {{last_a, 18, 6, 1, 0}, {first_b, 18u << 16, 9, 2, 0}, {last_b, 18 | (18u << 16), 2, 0, 2}};
  for (const auto& want : expected) {
    const EccRegs seen = march_read_ecc(tb, ctx, want.inst);
    ctx.check(seen.count == want.count && seen.capture == capture_of(want.addr, want.class0, want.class1),
              "inst %d: %s, count 0x%08x and word %u expected", want.inst,
              ecc_regs_text(seen).c_str(), want.count, want.addr);
  }
  for (int inst = c; inst < tb.num_inst(); ++inst) check_block_zero(tb, ctx, inst, "after an ECC run");
  const uint32_t fail_lo = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO");
  const uint32_t fail_hi = apb_read_ok(tb, ctx, reg::INST_FAIL_HI, "INST_FAIL_HI");
  ctx.check(fail_lo == (1u << first_b) && fail_hi == (1u << (last_b - 32)),
            "INST_FAIL 0x%04x%08x, instances %d and %d hold uncorrectable words", fail_hi, fail_lo,
            first_b, last_b);

  for (int inst : {last_b, d}) {
    const uint16_t addr = reg::ecc_count(inst);
    const uint32_t before = apb_read_ok(tb, ctx, addr, "ECC_COUNT");
    bool err = false;
    tb.apb_write(addr, 0, &err);
    ctx.check(err && apb_read_ok(tb, ctx, addr, "ECC_COUNT") == before,
              "write of inst %d ECC_COUNT not refused or took effect", inst);
  }
}

// ============================================================================
// Saturation
// ============================================================================
// Every word of the first 512 holds an error and eight backgrounds read
// each word 144 times, so 73,728 reads of one class stop the count at 0xFFFF.
SMB_TEST(ecc_reg_count_saturation, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A) + 1;
  const std::vector<int> kinds = {kBgSolid, kBgChecker, kBgLfsr, kBgRowStripe,
                                  kBgColStripe, kBgLfsr, kBgSolid, kBgChecker};
  for (int trial = 0; trial < 2; ++trial) {
    const bool uncorrectable = trial == 1;
    MarchRun run;
    run.plan = ecc_plan(2, 3, {a}, true, true);
    run.plan.topo[static_cast<int>(Shape::A)].row_bits = 6;
    transparent_set_backgrounds(run.plan, kinds, 0x2468ACE1u);
    ecc_fresh_code_words(tb, a, ctx.seed * 53 + static_cast<uint64_t>(trial));
    const uint32_t words = 1u << (6 + shape_full_col_bits(Shape::A));
    for (uint32_t addr = 0; addr < words; ++addr) {
      const int bit = static_cast<int>(addr % 71);
      if (uncorrectable)
        ecc_flip_bits(tb, a, addr, {bit, bit + 1});
      else
        ecc_flip_bits(tb, a, addr, {bit});
    }
    MarchChecks checks;
    checks.log = false;
    if (!ecc_run_checked(tb, ctx, run, checks)) return;

    const EccRegs regs = march_read_ecc(tb, ctx, a);
    const uint32_t want = uncorrectable ? 0xFFFF0000u : 0x0000FFFFu;
    ctx.check(regs.count == want, "inst %d: ECC_COUNT 0x%08x after 73728 %s reads, 0x%08x expected",
              a, regs.count, uncorrectable ? "uncorrectable" : "correctable", want);
    ctx.check(regs.capture == capture_of(0, uncorrectable ? 2 : 1, 0),
              "inst %d: ECC_CAPTURE 0x%08x, word 0 expected", a, regs.capture);
    ctx.check(tb.fail() == uncorrectable, "mbist_fail %d", tb.fail());
    if (ctx.failures()) return;
  }
}
