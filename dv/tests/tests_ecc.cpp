// ============================================================================
// tests_ecc.cpp : standard ECC groups against the model
// ============================================================================
#include <string>
#include <vector>

#include "ecc_util.h"

namespace {

constexpr int kRowBits = 3;

constexpr int kSolid   = 0;
constexpr int kChecker = 1;
constexpr int kRowStr  = 2;
constexpr int kColStr  = 3;
constexpr int kLfsr    = 4;

int inst_a(int k) { return k; }
int inst_b(const Tb& tb, int k) { return tb.first_of(Shape::B) + k; }

std::vector<int> coded_members(const Tb& tb) {
  std::vector<int> members = march_members_of(tb, Shape::A);
  for (int inst : march_members_of(tb, Shape::B)) members.push_back(inst);
  return members;
}

void fill_code_words(Tb& tb, uint64_t seed) {
  for (int inst : coded_members(tb)) ecc_fill_random(tb.mem(inst), seed + uint64_t(inst));
}

const char* mode_name(bool correct) { return correct ? "ECC_CORRECT" : "ECC"; }

std::string label(const char* what, bool correct) {
  return std::string(what) + ", " + mode_name(correct);
}

uint32_t word_at(Shape shape, int row, int column) {
  return uint32_t(row) << shape_full_col_bits(shape) | uint32_t(column);
}

bool model_says(TestCtx& ctx, bool cond, const char* what) {
  return ctx.check(cond, "model: %s, the case relies on it", what);
}

ra::RaState ra_state(const EccBench& bench, int inst) { return bench.ra.result(inst).state; }

}  // namespace

// ============================================================================
// Register rules
// ============================================================================
SMB_TEST(ecc_registers, CFG_BOTH) {
  // the block ends where the log block starts, after 48 instance numbers
  const int numbers = (reg::LOG_BASE - reg::ECC_BASE) / 16;
  for (int inst = 0; inst < numbers; ++inst) {
    for (int offset = 0; offset < 16; offset += 4) {
      const uint16_t addr = uint16_t(reg::ECC_BASE + 16 * inst + offset);
      bool err = false;
      const uint32_t value = tb.apb_read(addr, &err);
      ctx.check(!err && value == 0, "read of 0x%04x after reset: 0x%08x, refused %d", addr, value,
                err);
    }
  }

  // ECC_CORRECT needs ECC
  bool err = false;
  tb.apb_write(reg::group_cfg(3), reg::GCFG_ECC_CORRECT, &err);
  ctx.check(err && tb.apb_read(reg::group_cfg(3)) == 0, "GROUP_CFG with ECC_CORRECT alone accepted");
  const uint32_t both = reg::GCFG_ECC | reg::GCFG_ECC_CORRECT | reg::group_cfg_value(1, 0);
  apb_write_ok(tb, ctx, reg::group_cfg(3), both, "GROUP_CFG");
  ctx.check(tb.apb_read(reg::group_cfg(3)) == both, "GROUP_CFG reads 0x%08x, written 0x%08x",
            tb.apb_read(reg::group_cfg(3)), both);
  err = false;
  tb.apb_write(reg::group_cfg(3), reg::GCFG_ECC_CORRECT, &err);
  ctx.check(err && tb.apb_read(reg::group_cfg(3)) == both,
            "clearing ECC under ECC_CORRECT accepted");

  // every write is refused, coded or not, built or not
  std::vector<int> targets = {inst_a(0), inst_b(tb, 1), tb.first_of(Shape::C),
                              tb.first_of(Shape::D)};
  if (NUM_INST < numbers) targets.push_back(NUM_INST);
  for (int inst : targets) {
    for (int offset = 0; offset < 16; offset += 4) {
      const uint16_t addr = uint16_t(reg::ECC_BASE + 16 * inst + offset);
      bool refused = false;
      tb.apb_write(addr, 0xFFFFFFFFu, &refused);
      ctx.check(refused, "write of 0x%04x accepted", addr);
      bool read_refused = false;
      const uint32_t after = tb.apb_read(addr, &read_refused);
      ctx.check(!read_refused && after == 0, "0x%04x reads 0x%08x after a refused write, refused %d",
                addr, after, read_refused);
    }
  }
}

// ============================================================================
// Fault-free groups
// ============================================================================
SMB_TEST(ecc_fault_free_backgrounds, CFG_REDUCED) {
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  struct Case {
    const char* name;
    int count;
    int kinds[kMaxBg];
    uint32_t seed;
  };
  const Case cases[] = {
      {"solid", 1, {kSolid}, 1},
      {"checkerboard", 1, {kChecker}, 1},
      {"row stripe", 1, {kRowStr}, 1},
      {"column stripe", 1, {kColStr}, 1},
      {"LFSR", 1, {kLfsr}, 0x8E31C4A5u},
      {"LFSR over 8 loops", 8, {kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr, kLfsr}, 0x0000F00Du},
      {"mixed list", 8, {kLfsr, kSolid, kChecker, kLfsr, kRowStr, kColStr, kLfsr, kChecker}, 0},
  };
  for (bool correct : {false, true}) {
    for (const Case& item : cases) {
      MarchRun run;
      run.plan = ecc_group(coded_members(tb), kRowBits, correct);
      run.plan.bg_count = item.count;
      for (int k = 0; k < item.count; ++k) run.plan.bg_kind[k] = item.kinds[k];
      run.plan.seed = item.seed;
      const std::string when = label(item.name, correct);
      if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
      for (int inst : run.plan.members)
        model_says(ctx, ecc_failing_reads(run, inst) == 0, "a fault-free member never fails");
    }
  }

  // one deeper LFSR run of both shapes
  MarchRun deep;
  deep.plan = ecc_group(coded_members(tb), 6, true);
  deep.plan.bg_count = 2;
  deep.plan.bg_kind[0] = kLfsr;
  deep.plan.bg_kind[1] = kLfsr;
  deep.plan.seed = 0x12345679u;
  ecc_run(tb, ctx, bench, deep, "LFSR, 64 rows, ECC_CORRECT");
}

// ============================================================================
// Single cells
// ============================================================================
SMB_TEST(ecc_stuck_data_bit, CFG_BOTH) {
  const int a = inst_a(0);
  const int b = inst_b(tb, 0);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), word_at(Shape::A, 1, 5), 21, 1));
  tb.mem(b).add_fault(ecc_stuck_pin(tb.mem(b), word_at(Shape::B, 6, 2), kEccWordBits + 40, 0));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    run.plan.bg_count = 2;
    run.plan.bg_kind[1] = kChecker;
    const std::string when = label("stuck data bit", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;

    model_says(ctx, ecc_inst_fail(run, a) != correct && ecc_inst_fail(run, b) != correct,
               "a single data cell fails only without ECC_CORRECT");
    model_says(ctx, ra_state(bench, a) == (correct ? ra::RaState::Clean : ra::RaState::Repaired),
               "instance A0 is repaired only without ECC_CORRECT");
    model_says(ctx, run.result.at(b).ecc.correctable > 0 && run.result.at(b).ecc.uncorrectable == 0,
               "B0 counts correctable reads only");
  }
}

SMB_TEST(ecc_stuck_check_bit, CFG_REDUCED) {
  const int found = inst_a(1);
  const int hidden = inst_a(2);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // Check cells hold zero under the solid background, so a cell stuck at a
  // pin value of 1 is found and one stuck at 0 is not.
  tb.mem(found).add_fault(ecc_stuck_pin(tb.mem(found), word_at(Shape::A, 2, 4), 66, 1));
  tb.mem(hidden).add_fault(ecc_stuck_pin(tb.mem(hidden), word_at(Shape::A, 3, 1), 69, 0));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("stuck check bit, solid", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_inst_fail(run, found) != correct, "check bit 66 stuck at 1 is found");
    model_says(ctx, ecc_failing_reads(run, hidden) == 0 && run.result.at(hidden).ecc.reads.empty(),
               "check bit 69 stuck at 0 is never seen under the solid background");
  }

  // An LFSR word whose G_0 has bit 5 set makes the hidden cell hold 1.
  uint32_t seed = 1;
  while (!((ecc_lfsr_check(0, lfsr_seed_value(seed)) >> 5) & 1u)) ++seed;
  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    run.plan.bg_kind[0] = kLfsr;
    run.plan.seed = seed;
    const std::string when = label("stuck check bit, LFSR", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_inst_fail(run, hidden) != correct,
               "check bit 69 stuck at 0 is found where G_0 sets it");
  }

  // standard groups remain the test of the check cells
  ecc_clear(tb, ctx, bench);
  MarchRun plain;
  plain.plan = march_group(0, 0, coded_members(tb), kRowBits);
  if (!ecc_run(tb, ctx, bench, plain, "stuck check bit, group without ECC")) return;
  model_says(ctx, ecc_inst_fail(plain, hidden) && ecc_inst_fail(plain, found),
             "a March C+ without ECC finds both check cells");
}

// ============================================================================
// Two cells of one code word
// ============================================================================
SMB_TEST(ecc_two_cells_never_together, CFG_REDUCED) {
  const int a = inst_a(0);
  const uint32_t addr = word_at(Shape::A, 0, 2);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 3, 0));
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 35, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("bits 3 and 35 of one code word", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;

    bool together = false;
    for (const EccRead& read : run.result.at(a).ecc.reads)
      together |= read.cls == EccClass::Uncorrectable;
    model_says(ctx, !together, "the two cells never fail in one read");
    model_says(ctx, ecc_inst_fail(run, a) && ra_state(bench, a) == ra::RaState::Repaired,
               "A0 fails and is repaired in both modes");
    if (correct) {
      const EccTable& table = run.result.at(a).ecc.table;
      model_says(ctx, table.count() == 1 && table.entries[0].bit == 35,
                 "bit 35 fails first and is tolerated");
      for (const ModelFail& fail : run.result.at(a).fails)
        model_says(ctx, fail.failing_bits == Bits(1ull << 3), "only bit 3 is reported");
    }
  }
}

SMB_TEST(ecc_cell_per_code_word, CFG_REDUCED) {
  const int b = inst_b(tb, 0);
  const uint32_t addr = word_at(Shape::B, 5, 3);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  tb.mem(b).add_fault(ecc_stuck_pin(tb.mem(b), addr, 10, 1));
  tb.mem(b).add_fault(ecc_stuck_pin(tb.mem(b), addr, kEccWordBits + 50, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    run.plan.bg_count = 2;
    run.plan.bg_kind[1] = kColStr;
    const std::string when = label("one cell in each code word of B0", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_inst_fail(run, b) != correct,
               "B0 fails only without ECC_CORRECT");
    model_says(ctx, run.result.at(b).ecc.uncorrectable == 0, "no code word has two failing bits");
    if (correct)
      model_says(ctx, run.result.at(b).ecc.table.count() == 2, "one entry per code word");
  }
}

// ============================================================================
// Table limits
// ============================================================================
SMB_TEST(ecc_five_words_table_of_four, CFG_REDUCED) {
  const int a = inst_a(3);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  // check bit 70 must be stuck at 1 to be seen under the solid background
  const int bits[5] = {4, 19, 38, 57, 70};
  const int values[5] = {0, 1, 0, 1, 1};
  for (int k = 0; k < 5; ++k)
    tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), word_at(Shape::A, k + 1, 7 - k), bits[k], values[k]));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("five single-cell words", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_inst_fail(run, a), "A3 fails in both modes");
    if (!correct) continue;
    model_says(ctx, run.result.at(a).ecc.table.count() == kEccTableSize, "the table is full");
    uint32_t failing = ~0u;
    bool one_word = true;
    for (const ModelFail& fail : run.result.at(a).fails) {
      if (failing == ~0u) failing = fail.addr;
      one_word &= fail.addr == failing;
    }
    model_says(ctx, one_word, "only the fifth word fails");
    model_says(ctx, ra_state(bench, a) == ra::RaState::Repaired, "the fifth word is repaired");
  }
}

SMB_TEST(ecc_stuck_word, CFG_REDUCED) {
  const int b = inst_b(tb, 1);
  const int a = inst_a(2);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  Fault word_b;
  word_b.kind = Fault::StuckWord;
  word_b.addr = word_at(Shape::B, 4, 1);
  for (int bit = 0; bit < shape_macro_width(Shape::B); ++bit)
    word_b.word.set(bit, ((bit * 7) >> 2) & 1);
  tb.mem(b).add_fault(word_b);
  Fault word_a = word_b;
  word_a.addr = word_at(Shape::A, 6, 6);
  word_a.word = Bits();
  tb.mem(a).add_fault(word_a);

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    run.plan.bg_count = 2;
    run.plan.bg_kind[1] = kLfsr;
    run.plan.seed = 0xACE1u;
    const std::string when = label("stuck-at word", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_inst_fail(run, a) && ecc_inst_fail(run, b), "both stuck words fail");
    model_says(ctx, run.result.at(b).ecc.uncorrectable > 0, "B1 counts uncorrectable reads");
  }
}

SMB_TEST(ecc_triple_error, CFG_REDUCED) {
  const int a = inst_a(2);
  const uint32_t addr = word_at(Shape::A, 2, 6);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // Check bit 70 holds 0 and fails on every read. The data cells fail only
  // on the inverted reads, so a correctable read is captured first and the
  // first triple error replaces it.
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 5, 0));
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 40, 0));
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 70, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("triple error", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    const EccResult& ecc = run.result.at(a).ecc;
    model_says(ctx, ecc.capture.replaced && ecc.capture.cls[0] == EccClass::Uncorrectable,
               "an uncorrectable read replaces the captured correctable one");
    model_says(ctx, ecc_inst_fail(run, a), "A2 fails in both modes");
  }
}

SMB_TEST(ecc_table_read_order, CFG_REDUCED) {
  const int a = inst_a(0);
  const int b = inst_b(tb, 0);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // A0 has one cell, read twice in consecutive cycles by each element. B0
  // fills three entries with single cells in rows 1 to 3, then both code
  // words of a row 4 word fail in one read with one entry left. Every cell
  // holds a physical 1, so all of them fail on the true reads, in address
  // order.
  tb.mem(a).add_fault(stuck_main(tb.mem(a), word_at(Shape::A, 3, 5), 44, 1));
  for (int row = 1; row < 4; ++row)
    tb.mem(b).add_fault(stuck_main(tb.mem(b), word_at(Shape::B, row, row), 8 * row, 1));
  const uint32_t last = word_at(Shape::B, 4, 2);
  tb.mem(b).add_fault(stuck_main(tb.mem(b), last, 10, 1));
  tb.mem(b).add_fault(stuck_main(tb.mem(b), last, 100, 1));

  MarchRun run;
  run.plan = ecc_group(coded_members(tb), kRowBits, true);
  run.plan.prog = reg::PROG_USER;
  run.plan.ucode = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                    encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,r0")),
                    encode_element(AddrOrder::ColumnFast, false, parse_ops("w1")),
                    encode_element(AddrOrder::ColumnFast, false, parse_ops("r1,r1")),
                    encode_end()};
  if (!ecc_run(tb, ctx, bench, run, "reads back to back, ECC_CORRECT")) return;

  model_says(ctx, ecc_failing_reads(run, a) == 0 && run.result.at(a).ecc.table.count() == 1,
             "the second read sees the entry of the first");
  const EccTable& table = run.result.at(b).ecc.table;
  model_says(ctx, table.full() && table.entries.back().addr == last &&
                      table.entries.back().code_word == 0,
             "code word 0 takes the last entry");
  Bits bit_100;
  bit_100.set(100, true);
  bool word_one = ecc_inst_fail(run, b);
  for (const ModelFail& fail : run.result.at(b).fails)
    word_one &= fail.addr == last && fail.failing_bits == bit_100;
  model_says(ctx, word_one, "only bit 100 of the row 4 word fails");
}

// ============================================================================
// Spares
// ============================================================================
SMB_TEST(ecc_faulty_spare_row, CFG_REDUCED) {
  const int open = inst_a(1);
  const int taken = inst_a(3);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // Spare row 0 of A1 and A3 holds one stuck cell, and row 2 three words
  // with two cells each, so row 2 needs a spare row in both modes.
  const int pairs[3][2] = {{12, 50}, {20, 61}, {33, 66}};
  for (int inst : {open, taken}) {
    MacroModel& mem = tb.mem(inst);
    mem.add_fault(ecc_stuck_spare_pin(mem, 0, 2, 7, 1));
    for (int k = 0; k < 3; ++k)
      for (int bit : pairs[k]) mem.add_fault(ecc_stuck_pin(mem, word_at(Shape::A, 2, k), bit, 1));
  }

  // I/Os 40 and 41 of A3 fail in rows 4 to 7 and take both spare columns,
  // which leaves none to cover I/O 7 of spare row 0.
  for (int row = 4; row < 8; ++row) {
    tb.mem(taken).add_fault(ecc_stuck_pin(tb.mem(taken), word_at(Shape::A, row, 0), 40, 1));
    tb.mem(taken).add_fault(ecc_stuck_pin(tb.mem(taken), word_at(Shape::A, row, 1), 41, 1));
  }

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("faulty spare row 0", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;

    for (int inst : {open, taken}) {
      bool spare_reads = false;
      for (const ModelFail& fail : run.result.at(inst).fails) spare_reads |= fail.pass == 0;
      model_says(ctx, spare_reads && ecc_spare_fail(run, inst), "the spare row fails its own test");
      bool spare_entry = false;
      for (const EccTolerated& entry : run.result.at(inst).ecc.table.entries)
        spare_entry |= entry.addr >> shape_full_col_bits(Shape::A) != 2 &&
                       entry.addr >> shape_full_col_bits(Shape::A) < 4;
      model_says(ctx, !spare_entry, "no entry comes from the spare pass");
      model_says(ctx, ra_state(bench, inst) == ra::RaState::Repaired, "row 2 is repaired");
      ctx.note("%s: inst %d %s", when.c_str(), inst,
               bench.ra.result(inst).text(ra::RaShape::a()).c_str());
    }
    const ra::RaResult& with_column = bench.ra.result(open);
    model_says(ctx, (with_column.row_en & 1u) && with_column.col_en != 0,
               "A1 takes spare row 0 with a column for its stuck I/O");
    const ra::RaResult& without = bench.ra.result(taken);
    model_says(ctx, !(without.row_en & 1u) && (without.row_en & 2u),
               "A3 skips spare row 0 and takes spare row 1");
  }
}

SMB_TEST(ecc_spare_column_beside_tolerated, CFG_REDUCED) {
  const int a = inst_a(2);
  const uint32_t addr = word_at(Shape::A, 5, 4);
  const int spare_io = shape_data_width(Shape::A);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 9, 1));
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, spare_io, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("spare column 0 beside a data cell", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ecc_spare_fail(run, a) == correct,
               "spare column 0 sets SPARE_FAIL only when the data cell is tolerated");
    model_says(ctx, ecc_inst_fail(run, a) != correct, "the data cell fails only without ECC_CORRECT");
    model_says(ctx, (bench.ra.result(a).col_bad & 1u) != 0, "spare column 0 is bad");
    model_says(ctx, ra_state(bench, a) == (correct ? ra::RaState::Clean : ra::RaState::Repaired),
               "the data cell is repaired only without ECC_CORRECT");
  }
}

// ============================================================================
// Repair under ECC_CORRECT
// ============================================================================
SMB_TEST(ecc_four_rows_two_by_two, CFG_REDUCED) {
  const int a = inst_a(0);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // Both cells of a word fail in the same reads, so the lower one is tolerated.
  const int rows[4] = {1, 3, 5, 7};
  const int pairs[4][2] = {{2, 30}, {4, 33}, {6, 45}, {8, 60}};
  for (int k = 0; k < 4; ++k)
    for (int bit : pairs[k])
      tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), word_at(Shape::A, rows[k], 2 * k), bit, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group(coded_members(tb), kRowBits, correct);
    const std::string when = label("four rows with a two-bit word", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    model_says(ctx, ra_state(bench, a) == (correct ? ra::RaState::Repaired : ra::RaState::Unrepairable),
               "two rows and two columns cover the map only with ECC_CORRECT");
  }

  // soft repair, then the table and the repair together pass the word
  const std::vector<RepairFields> want = bench.ra.fields();
  apb_write_ok(tb, ctx, reg::RA_CMD, reg::RA_CMD_APPLY, "RA_CMD");
  tb.tick(4);
  check_pins(tb, ctx, want, "after APPLY");
  const uint32_t held = apb_read_ok(tb, ctx, reg::ecc_tolerated(a), "ECC_TOLERATED");
  ctx.check(held == uint32_t(tb.ecc_table(a).count()), "ECC_TOLERATED %u after APPLY, model %d",
            held, tb.ecc_table(a).count());
  const bool applied = pin_fields(tb, a).canonical() == want[size_t(a)].canonical();
  bench.ra.clear_all(tb);
  MarchRun again;
  again.plan = ecc_group(coded_members(tb), kRowBits, true);
  if (!ecc_run(tb, ctx, bench, again, "repeat after APPLY, ECC_CORRECT")) return;
  if (applied) model_says(ctx, !ecc_inst_fail(again, a), "the repaired instance passes");
  model_says(ctx, again.result.at(a).ecc.table.count() == kEccTableSize,
             "APPLY leaves the table as it is");
}

// ============================================================================
// Table across invocations
// ============================================================================
SMB_TEST(ecc_table_across_invokes, CFG_REDUCED) {
  const int a = inst_a(1);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  for (int k = 0; k < 4; ++k)
    tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), word_at(Shape::A, 2 * k + 1, k), 11 * k + 3, 1));

  MarchRun first;
  first.plan = ecc_group(coded_members(tb), kRowBits, true);
  if (!ecc_run(tb, ctx, bench, first, "first invoke, four cells")) return;
  model_says(ctx, !ecc_inst_fail(first, a) && first.result.at(a).ecc.table.count() == 4,
             "four cells tolerated on the first invoke");

  // The new cell sits in word 0, read before the others, so it would take an
  // entry if the table had been emptied.
  tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), word_at(Shape::A, 0, 0), 27, 1));
  MarchRun second;
  second.plan = first.plan;
  if (!ecc_run(tb, ctx, bench, second, "second invoke, a fifth cell")) return;
  bool fifth_only = ecc_inst_fail(second, a);
  for (const ModelFail& fail : second.result.at(a).fails) fifth_only &= fail.addr == 0;
  model_says(ctx, fifth_only, "only the new cell fails on the second invoke");

  // RA_CMD.CLEAR empties every table
  ecc_clear(tb, ctx, bench);
  for (int inst : coded_members(tb)) {
    const uint32_t held = apb_read_ok(tb, ctx, reg::ecc_tolerated(inst), "ECC_TOLERATED");
    ctx.check(held == 0, "inst %d: ECC_TOLERATED %u after RA_CMD.CLEAR", inst, held);
  }

  MarchRun third;
  third.plan = ecc_group(coded_members(tb), kRowBits, false);
  if (!ecc_run(tb, ctx, bench, third, "third invoke, ECC_CORRECT clear")) return;
  model_says(ctx, ecc_inst_fail(third, a) && third.result.at(a).ecc.table.count() == 0,
             "every cell fails again and the table stays empty");

  MarchRun fourth;
  fourth.plan = first.plan;
  if (!ecc_run(tb, ctx, bench, fourth, "fourth invoke, ECC_CORRECT again")) return;
  model_says(ctx, fourth.result.at(a).ecc.table.count() == 4 && ecc_inst_fail(fourth, a),
             "the table refills and one of the five cells fails");
}

// ============================================================================
// Counts and capture
// ============================================================================
SMB_TEST(ecc_counts_and_capture, CFG_REDUCED) {
  const int a = inst_a(3);
  const int b = inst_b(tb, 0);
  constexpr int kDeepRows = 5;
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // One I/O of A3 stuck in every tested word. B0 has triple errors in code
  // word 1 of four words, on even bits so that they fail together, and one
  // single cell.
  const uint32_t words_a = 1u << (kDeepRows + shape_full_col_bits(Shape::A));
  for (uint32_t addr = 0; addr < words_a; ++addr)
    tb.mem(a).add_fault(ecc_stuck_pin(tb.mem(a), addr, 15, 1));
  for (int k = 0; k < 4; ++k) {
    const uint32_t addr = word_at(Shape::B, 8 * k + 3, k);
    for (int bit : {kEccWordBits + 2 * k, 100 + 2 * k, 130})
      tb.mem(b).add_fault(ecc_stuck_pin(tb.mem(b), addr, bit, 0));
  }
  tb.mem(b).add_fault(ecc_stuck_pin(tb.mem(b), word_at(Shape::B, 30, 2), 5, 1));

  MarchRun run;
  run.plan = ecc_group(coded_members(tb), kDeepRows, true);
  run.plan.bg_count = 2;
  run.plan.bg_kind[1] = kChecker;
  if (!ecc_run(tb, ctx, bench, run, "many failing reads, ECC_CORRECT")) return;
  model_says(ctx, run.result.at(a).ecc.correctable > 1000, "A3 counts over 1000 correctable reads");
  model_says(ctx, run.result.at(b).ecc.uncorrectable > 0 && run.result.at(b).ecc.correctable > 0,
             "B0 counts both classes");

  // the next invoke clears counts and capture, a group without ECC counts nothing
  MarchRun plain;
  plain.plan = march_group(0, 0, coded_members(tb), kDeepRows);
  if (!ecc_run(tb, ctx, bench, plain, "same faults, group without ECC")) return;
  model_says(ctx, ecc_inst_fail(plain, a) && ecc_inst_fail(plain, b), "both instances fail");

  ecc_clear(tb, ctx, bench);
  tb.mem(a).clear_faults();
  tb.mem(b).clear_faults();
  MarchRun clean;
  clean.plan = ecc_group(coded_members(tb), kRowBits, false);
  if (!ecc_run(tb, ctx, bench, clean, "fault-free, ECC")) return;
  model_says(ctx, run.result.at(a).ecc.count_word() != 0 && clean.result.at(a).ecc.count_word() == 0,
             "the counts of the first run are gone");
}

SMB_TEST(ecc_count_saturation, CFG_REDUCED) {
  const int b = inst_b(tb, 1);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // Two cells of every word stuck at opposite physical values, so every
  // main-pass read under the solid background has exactly one failing bit.
  MacroModel& mem = tb.mem(b);
  const uint32_t words = uint32_t(mem.rows()) << shape_full_col_bits(Shape::B);
  for (uint32_t addr = 0; addr < words; ++addr) {
    Fault low = stuck_main(mem, addr, 20, 0);
    Fault high = stuck_main(mem, addr, 90, 1);
    mem.add_fault(low);
    mem.add_fault(high);
  }

  MarchRun run;
  run.plan = ecc_group({b}, 0, false);
  run.plan.bg_count = 4;
  if (!ecc_run(tb, ctx, bench, run, "every read correctable, full depth")) return;
  const EccResult& ecc = run.result.at(b).ecc;
  model_says(ctx, ecc.correctable == kEccCountMax && ecc.uncorrectable == 0,
             "the correctable count saturates");
}

SMB_TEST(ecc_abort_keeps_counts, CFG_REDUCED) {
  const int a = inst_a(2);
  const int b = inst_b(tb, 1);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);

  // single cells in the first half of the array, a triple error in the second
  for (int row = 0; row < 8; ++row) {
    tb.mem(a).add_fault(stuck_main(tb.mem(a), word_at(Shape::A, row, 7 - row), 5 * row + 1, 1));
    tb.mem(b).add_fault(stuck_main(tb.mem(b), word_at(Shape::B, row, row & 3), 9 * row + 2, 1));
  }
  for (int bit : {3, 4, 20})
    tb.mem(b).add_fault(stuck_main(tb.mem(b), word_at(Shape::B, 6, 1), bit, 1));

  MarchRun run;
  run.plan = ecc_group(coded_members(tb), kRowBits, true);
  march_program(tb, ctx, run.plan);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 4000)) return;
  while (tb.cycle() < run.s + run.cmax / 2) tb.tick();
  apb_write_ok(tb, ctx, reg::CMD, reg::CMD_ABORT, "CMD");
  if (!ctx.check(tb.run_until_done(200), "mbist_done did not follow the abort")) return;
  tb.tick(4);

  // the model runs the ops that reached the pins, every member of a shape alike
  for (auto& entry : run.lane) {
    size_t seen = ~size_t(0);
    for (int inst : run.plan.members) {
      if (static_cast<int>(tb.shape_of(inst)) != entry.first) continue;
      const size_t count = march_test_ops(tb, inst).size();
      if (seen != ~size_t(0))
        ctx.check(count == seen, "inst %d: %zu ops at the pins, %zu at another member", inst, count,
                  seen);
      seen = count;
    }
    if (seen < entry.second.ops.size()) entry.second.ops.resize(seen);
  }
  ecc_replay(tb, run);
  for (int inst : run.plan.members) {
    tb.ecc_table(inst) = run.result.at(inst).ecc.table;
    ecc_check_pins(tb, ctx, run, inst, "aborted run");
  }
  check_run_fails(tb, ctx, run, false, "aborted run");
  march_check_ecc(tb, ctx, run);

  const uint32_t status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS");
  ctx.check((status & (reg::ST_DONE | reg::ST_ABORTED | reg::ST_BUSY)) ==
                (reg::ST_DONE | reg::ST_ABORTED),
            "STATUS 0x%08x after the abort", status);
  model_says(ctx, run.result.at(a).ecc.correctable > 0 && run.result.at(b).ecc.table.count() > 0,
             "the aborted run counted and tolerated cells");
}

SMB_TEST(ecc_other_shapes_unchanged, CFG_REDUCED) {
  const int a = inst_a(0);
  const int b = inst_b(tb, 0);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);
  fill_code_words(tb, ctx.seed);
  tb.mem(a).add_fault(stuck_main(tb.mem(a), word_at(Shape::A, 4, 3), 30, 1));
  tb.mem(c).add_fault(stuck_main(tb.mem(c), word_at(Shape::C, 2, 1), 64, 1));

  for (bool correct : {false, true}) {
    ecc_clear(tb, ctx, bench);
    MarchRun run;
    run.plan = ecc_group({a, b, c, d}, kRowBits, correct);
    const std::string when = label("shapes C and D beside A and B", correct);
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;

    // C fails as in a group without ECC, and D's signature matches
    MarchRun plain = run;
    plain.plan.ecc = false;
    plain.plan.ecc_correct = false;
    march_evaluate(tb, plain);
    ctx.check(run.result.at(c).fails.size() == plain.result.at(c).fails.size() &&
                  ecc_inst_fail(run, c),
              "%s: C0 has %zu fails, %zu without ECC", when.c_str(), run.result.at(c).fails.size(),
              plain.result.at(c).fails.size());
    const uint64_t sig = march_read_sig(tb, ctx, d);
    ctx.check(sig == run.exp_sig.at(d), "%s: D0 SIG 0x%016llx, EXP_SIG 0x%016llx", when.c_str(),
              static_cast<unsigned long long>(sig),
              static_cast<unsigned long long>(run.exp_sig.at(d)));
    model_says(ctx, ecc_inst_fail(run, a) != correct, "A0 fails only without ECC_CORRECT");
  }
}
