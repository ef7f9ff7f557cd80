// ============================================================================
// tests_ecc_model.cpp : ECC model checks against hand-worked cases
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <random>
#include <vector>

#include "../model/ecc_model.h"
#include "../model/march_model.h"
#include "../model/repair_model.h"
#include "march_util.h"
#include "mem_model.h"
#include "runner.h"

namespace {

Topo plain_topo(Shape shape, int row_bits) {
  return {row_bits, shape_full_col_bits(shape), false, false, false, false};
}

LaneCfg ecc_lane(Shape shape, const Topo& topo, bool correct) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = topo;
  cfg.program = march_cp_program();
  cfg.ecc = true;
  cfg.ecc_correct = correct;
  return cfg;
}

Bits bit_of(int bit) {
  Bits bits;
  bits.set(bit, true);
  return bits;
}

Bits bits_of(std::initializer_list<int> list) {
  Bits bits;
  for (int bit : list) bits.set(bit, true);
  return bits;
}

int count_if_fail(const LaneResult& result, bool (*pred)(const ModelFail&)) {
  return static_cast<int>(std::count_if(result.fails.begin(), result.fails.end(), pred));
}

}  // namespace

// ============================================================================
// Code
// ============================================================================
SMB_TEST(ecc_model_code_table, CFG_BOTH) {
  // columns distinct, odd weight, and none a check column
  bool distinct = true;
  bool odd = true;
  for (int i = 0; i < kEccWordBits; ++i) {
    odd &= (__builtin_popcount(ecc_column(i)) & 1) == 1;
    for (int j = i + 1; j < kEccWordBits; ++j) distinct &= ecc_column(i) != ecc_column(j);
  }
  ctx.check(distinct, "columns of H are not distinct");
  ctx.check(odd, "a column of H has even weight");
  for (int i = 0; i < kEccCheckBits; ++i)
    ctx.check(ecc_column(kEccDataBits + i) == (1u << i), "check column %d is 0x%02x", i,
              ecc_column(kEccDataBits + i));

  // 26 data columns in every row
  for (int row = 0; row < kEccCheckBits; ++row) {
    int count = 0;
    for (int j = 0; j < kEccDataBits; ++j) count += (kEccDataColumns[j] >> row) & 1;
    ctx.check(count == 26, "row %d of H holds %d data columns", row, count);
  }

  // hand-worked encodings
  ctx.check(ecc_encode(0) == 0x00, "encode(0) = 0x%02x", ecc_encode(0));
  ctx.check(ecc_encode(1) == 0x07, "encode(bit 0) = 0x%02x", ecc_encode(1));
  ctx.check(ecc_encode(0x3) == 0x0c, "encode(bits 1:0) = 0x%02x", ecc_encode(0x3));
  ctx.check(ecc_encode(0xF) == 0x0f, "encode(bits 3:0) = 0x%02x", ecc_encode(0xF));
  ctx.check(ecc_encode(1ull << 35) == 0x83, "encode(bit 35) = 0x%02x", ecc_encode(1ull << 35));
  ctx.check(ecc_encode(1ull << 63) == 0x8f, "encode(bit 63) = 0x%02x", ecc_encode(1ull << 63));
  ctx.check(ecc_encode(0xFF00000000000000ull) == (0x1f ^ 0x3e ^ 0x7c ^ 0xf8 ^ 0xf1 ^ 0xe3 ^ 0xc7 ^ 0x8f),
            "encode(bits 63:56) = 0x%02x", ecc_encode(0xFF00000000000000ull));
  ctx.check(ecc_encode(~0ull) == 0, "all-ones data encodes to 0x%02x", ecc_encode(~0ull));
  ctx.check(ecc_encode(0x5555555555555555ull) == 0 && ecc_encode(0xAAAAAAAAAAAAAAAAull) == 0,
            "E = 0x%02x, O = 0x%02x", ecc_encode(0x5555555555555555ull),
            ecc_encode(0xAAAAAAAAAAAAAAAAull));

  // hand-worked syndromes and classes
  ctx.check(ecc_syndrome(1, 0x07) == 0, "code word of bit 0 has a syndrome");
  ctx.check(ecc_syndrome(1, 0) == 0x07 && ecc_error_bit(0x07) == 0, "bit 0 error");
  ctx.check(ecc_syndrome(0, 0x01) == 0x01 && ecc_error_bit(0x01) == 64, "check bit 0 error");
  ctx.check(ecc_error_bit(0x80) == 71, "check bit 7 error names bit %d", ecc_error_bit(0x80));
  ctx.check(ecc_error_bit(0x8f) == 63, "0x8f names bit %d", ecc_error_bit(0x8f));
  ctx.check(ecc_class(0x00) == EccClass::Clean, "syndrome 0 not clean");
  ctx.check(ecc_class(0x07) == EccClass::Correctable, "syndrome 0x07 not correctable");
  ctx.check(ecc_class(0x03) == EccClass::Uncorrectable, "syndrome 0x03 not uncorrectable");
  ctx.check(ecc_class(0xff) == EccClass::Uncorrectable, "syndrome 0xff not uncorrectable");
  // odd weight, but no column
  ctx.check(ecc_class(0x2f) == EccClass::Uncorrectable, "syndrome 0x2f not uncorrectable");
  ctx.check(static_cast<int>(EccClass::Clean) == 0 && static_cast<int>(EccClass::Correctable) == 1 &&
                static_cast<int>(EccClass::Uncorrectable) == 2,
            "class encodings");
  ctx.check(ecc_class_of_count(0) == EccClass::Clean &&
                ecc_class_of_count(1) == EccClass::Correctable &&
                ecc_class_of_count(2) == EccClass::Uncorrectable &&
                ecc_class_of_count(3) == EccClass::Uncorrectable,
            "classes by failing-bit count");

  ctx.check(ecc_code_words(72) == 1 && ecc_code_words(144) == 2 && ecc_code_words(32) == 0 &&
                ecc_code_words(64) == 0 && ecc_code_words(128) == 0,
            "code words per data width");
  ctx.check(ecc_code_words(Shape::A) == 1 && ecc_code_words(Shape::B) == 2 &&
                ecc_code_words(Shape::C) == 0 && ecc_code_words(Shape::D) == 0,
            "code words per shape");
}

SMB_TEST(ecc_model_single_errors, CFG_BOTH) {
  std::mt19937_64 rng(ctx.seed);
  int wrong = 0;
  for (int trial = 0; trial < 16; ++trial) {
    Bits word;
    for (int k = 0; k < Bits::kWords; ++k) word.w[k] = rng();
    word = ecc_encoded(word.masked(146), 2);
    if (!ctx.check(ecc_is_code_word(word, 2), "encoded word is not a code word")) return;
    for (int w = 0; w < 2; ++w) {
      for (int bit = 0; bit < kEccWordBits; ++bit) {
        Bits bad = word;
        const int pos = kEccWordBits * w + bit;
        bad.set(pos, !bad.get(pos));
        const uint8_t syndrome = ecc_word_syndrome(bad, w);
        const bool right = syndrome == ecc_column(bit) &&
                           ecc_class(syndrome) == EccClass::Correctable &&
                           ecc_error_bit(syndrome) == bit && ecc_word_syndrome(bad, 1 - w) == 0;
        if (!right && wrong++ < 4)
          ctx.fail("code word %d bit %d: syndrome 0x%02x class %s names bit %d", w, bit, syndrome,
                   ecc_class_name(ecc_class(syndrome)), ecc_error_bit(syndrome));
      }
    }
  }
  ctx.check(wrong == 0, "%d single-bit errors misclassified", wrong);
}

SMB_TEST(ecc_model_double_errors, CFG_BOTH) {
  int wrong = 0;
  int pairs = 0;
  const uint64_t data = 0x0123456789ABCDEFull;
  const uint8_t check = ecc_encode(data);
  for (int i = 0; i < kEccWordBits; ++i) {
    for (int j = i + 1; j < kEccWordBits; ++j) {
      Bits word(data);
      word.set_field(kEccDataBits, kEccCheckBits, check);
      word.set(i, !word.get(i));
      word.set(j, !word.get(j));
      const uint8_t syndrome = ecc_word_syndrome(word, 0);
      ++pairs;
      if (syndrome == 0 || ecc_class(syndrome) != EccClass::Uncorrectable) {
        if (wrong++ < 4)
          ctx.fail("bits %d and %d: syndrome 0x%02x class %s", i, j, syndrome,
                   ecc_class_name(ecc_class(syndrome)));
      }
    }
  }
  ctx.check(pairs == 72 * 71 / 2, "%d pairs checked", pairs);
  ctx.check(wrong == 0, "%d double errors not uncorrectable", wrong);
}

SMB_TEST(ecc_model_lfsr_table, CFG_BOTH) {
  // G_w(L) for each single LFSR bit against the listed bytes
  for (int w = 0; w < kEccMaxWords; ++w)
    for (int k = 0; k < 32; ++k)
      ctx.check(ecc_lfsr_check(w, 1u << k) == kEccLfsrBytes[w][k],
                "G_%d of L bit %d is 0x%02x, listed 0x%02x", w, k, ecc_lfsr_check(w, 1u << k),
                kEccLfsrBytes[w][k]);

  // code word 1 sees L rotated by eight bits
  for (int k = 0; k < 32; ++k)
    ctx.check(kEccLfsrBytes[1][k] == kEccLfsrBytes[0][(k + 24) % 32], "rotation at L bit %d", k);

  // linearity over a few words
  const uint32_t words[] = {0x00000001u, 0x80000000u, 0xDEADBEEFu, 0xFFFFFFFFu, 0x00400007u};
  for (uint32_t lfsr : words)
    for (int w = 0; w < kEccMaxWords; ++w) {
      uint8_t expected = 0;
      for (int k = 0; k < 32; ++k)
        if ((lfsr >> k) & 1u) expected ^= kEccLfsrBytes[w][k];
      ctx.check(ecc_lfsr_check(w, lfsr) == expected, "G_%d(0x%08x) = 0x%02x, table 0x%02x", w,
                lfsr, ecc_lfsr_check(w, lfsr), expected);
      ctx.check(ecc_code_check(true, true, true, lfsr, w) == expected,
                "lane check bits of an LFSR code with both x set");
    }
  ctx.check(ecc_code_check(false, true, false, 0, 0) == 0 &&
                ecc_code_check(false, false, true, 0, 1) == 0,
            "E or O is not zero");
}

// ============================================================================
// Written and expected words
// ============================================================================
SMB_TEST(ecc_model_background_check_bits, CFG_BOTH) {
  for (Shape shape : {Shape::A, Shape::B}) {
    const int code_words = ecc_code_words(shape);
    const Topo topo = default_topo(shape);
    Topo small = topo;
    small.row_bits = 2;
    for (int kind = 0; kind <= 4; ++kind) {
      LaneCfg cfg = ecc_lane(shape, small, false);
      cfg.bg_count = 2;
      cfg.bg_kind[0] = kind;
      cfg.bg_kind[1] = kind;
      cfg.seed = 0x1234567u;
      LaneCfg plain = cfg;
      plain.ecc = false;
      const LaneResult coded = run_lane(cfg, nullptr);
      const LaneResult base = run_lane(plain, nullptr);
      if (!ctx.check(coded.ops.size() == base.ops.size() && coded.cost == base.cost &&
                         coded.ops.back().offset == base.ops.back().offset,
                     "shape %s kind %d: ECC changes the ops or the cost", shape_name(shape), kind))
        continue;

      int wrong = 0;
      const std::vector<PassGeom> passes = lane_passes(shape, small);
      for (size_t k = 0; k < coded.ops.size(); ++k) {
        const ModelOp& op = coded.ops[k];
        const ModelOp& ref = base.ops[k];
        uint32_t lfsr = lfsr_seed_value(cfg.seed);
        for (int step = 0; step < op.bg; ++step) lfsr = lfsr_step(lfsr);
        const PassGeom& pass = passes[op.spare ? 0 : passes.size() - 1];
        const bool invert = decode_instr(cfg.program[static_cast<size_t>(op.instr)]).invert[op.op];
        const LaneCode code = lane_code(small, pass, op.addr, kind, lfsr, invert);
        bool same = ecc_is_code_word(op.data, code_words);
        // data and spare I/O bits are those of the group without ECC
        for (int w = 0; w < code_words; ++w) {
          same &= ecc_data_of(op.data, w) == ecc_data_of(ref.data, w);
          const uint8_t want = kind == 4 ? ecc_lfsr_check(w, lfsr) : 0;
          same &= ecc_check_of(op.data, w) == want;
          same &= ecc_code_check(code.lfsr_sel, code.x_even, code.x_odd, lfsr, w) == want;
        }
        const int spare_lo = shape_data_width(shape);
        same &= op.data.field(spare_lo, 2) == ref.data.field(spare_lo, 2);
        if (!same && wrong++ < 3)
          ctx.fail("shape %s kind %d op %zu (pass %d bg %d instr %d op %d @%u): data %s, without "
                   "ECC %s", shape_name(shape), kind, k, op.pass, op.bg, op.instr, op.op, op.addr,
                   op.data.to_hex(shape_macro_width(shape)).c_str(),
                   ref.data.to_hex(shape_macro_width(shape)).c_str());
      }
      ctx.check(wrong == 0, "shape %s kind %d: %d ops with wrong check bits", shape_name(shape),
                kind, wrong);
    }

    // transparent patterns are code words too
    for (int kind = 0; kind <= 4; ++kind) {
      LaneCfg cfg = ecc_lane(shape, small, true);
      cfg.program = transparent_march_cp_program();
      cfg.transparent = true;
      cfg.bg_kind[0] = kind;
      cfg.seed = 0xACE1u;
      const LaneResult result = run_lane(cfg, nullptr);
      int wrong = 0;
      for (const ModelOp& op : result.ops) {
        if (op.we) continue;
        bool right = ecc_is_code_word(op.data, code_words);
        for (int w = 0; w < code_words; ++w) {
          const bool inverted_read = ecc_data_of(op.data, w) != 0;
          const uint8_t want = kind == 4 && inverted_read ? ecc_lfsr_check(w, cfg.seed) : 0;
          right &= ecc_check_of(op.data, w) == want;
        }
        if (!right) ++wrong;
      }
      ctx.check(wrong == 0, "shape %s kind %d: %d transparent reads with a wrong pattern",
                shape_name(shape), kind, wrong);
    }
  }
}

SMB_TEST(ecc_model_fill, CFG_BOTH) {
  for (Shape shape : {Shape::A, Shape::B}) {
    Topo topo = default_topo(shape);
    topo.row_bits = 3;
    MacroModel mem(shape, topo, 7);
    ctx.check(!ecc_all_code_words(mem), "shape %s: random contents are all code words",
              shape_name(shape));
    ecc_fill_random(mem, ctx.seed);
    ctx.check(ecc_all_code_words(mem), "shape %s: the fill left a word that is no code word",
              shape_name(shape));
    const int code_words = ecc_code_words(shape);
    const uint32_t mux = static_cast<uint32_t>(mem.mux());
    bool spare_ok = true;
    int spare_io_ones = 0;
    for (uint32_t addr = 0; addr < static_cast<uint32_t>(mem.spare_rows()) * mux; ++addr)
      spare_ok &= ecc_is_code_word(mem.peek(addr, true), code_words);
    for (uint32_t addr = 0; addr < static_cast<uint32_t>(mem.rows()) * mux; ++addr)
      spare_io_ones += static_cast<int>(mem.peek(addr, false).field(mem.data_w(), 2) != 0);
    ctx.check(spare_ok, "shape %s: a spare row word is no code word", shape_name(shape));
    ctx.check(spare_io_ones > 0, "shape %s: spare I/O bits never set by the fill",
              shape_name(shape));
  }
}

SMB_TEST(ecc_model_fault_free, CFG_BOTH) {
  for (Shape shape : {Shape::A, Shape::B}) {
    for (bool correct : {false, true}) {
      LaneCfg cfg = ecc_lane(shape, plain_topo(shape, 3), correct);
      cfg.bg_count = 3;
      cfg.bg_kind[1] = 1;
      cfg.bg_kind[2] = 4;
      MacroModel mem(shape, cfg.topo, 11);
      const LaneResult result = run_lane(cfg, &mem);
      ctx.check(result.ecc.active && result.fails.empty() && result.ecc.reads.empty() &&
                    result.ecc.count_word() == 0 && result.ecc.capture_word() == 0 &&
                    result.ecc.table.count() == 0,
                "shape %s correct %d: fault-free run has %zu fails, %zu ECC reads", shape_name(shape),
                correct, result.fails.size(), result.ecc.reads.size());
    }
  }

  // shapes without code words ignore the fields
  LaneCfg cfg = ecc_lane(Shape::C, plain_topo(Shape::C, 2), true);
  MacroModel mem(Shape::C, cfg.topo, 3);
  const LaneResult result = run_lane(cfg, &mem);
  ctx.check(!result.ecc.active && result.fails.empty(), "shape C runs an ECC lane");
}

// ============================================================================
// Standard groups
// ============================================================================
SMB_TEST(ecc_model_standard_classes, CFG_BOTH) {
  // two stuck-at-1 data cells of one code word: r0 reads fail in both
  const Topo topo = plain_topo(Shape::A, 2);
  const uint32_t addr = 9;
  MacroModel mem(Shape::A, topo, 5);
  mem.add_fault(stuck_pin_fault(mem, addr, 3, 1));
  mem.add_fault(stuck_pin_fault(mem, addr, 5, 1));
  const LaneResult result = run_lane(ecc_lane(Shape::A, topo, false), &mem);

  // March C+ has five r0 reads per word and background
  ctx.check(result.fails.size() == 5, "%zu fails, expected 5", result.fails.size());
  for (const ModelFail& fail : result.fails)
    ctx.check(fail.failing_bits == bits_of({3, 5}) && !fail.spare_fail && fail.addr == addr &&
                  fail.pass == 1 && !fail.syndromes,
              "fail @%u pass %d bits %s", fail.addr, fail.pass, fail.failing_bits.to_hex(74).c_str());
  ctx.check(result.ecc.correctable == 0 && result.ecc.uncorrectable == 5,
            "counts %u correctable %u uncorrectable", result.ecc.correctable,
            result.ecc.uncorrectable);
  // columns 3 and 5 are 0x0e and 0x15
  ctx.check(result.ecc.capture_word() == (addr | (1u << 13) | (2u << 16) | (1u << 31)),
            "ECC_CAPTURE 0x%08x", result.ecc.capture_word());
  ctx.check(result.ecc.syndrome_word() == 0x1b, "ECC_SYNDROME 0x%04x", result.ecc.syndrome_word());
  ctx.check(result.ecc.table.count() == 0, "ECC_CORRECT clear took a table entry");

  // a stuck check cell is seen only where it should hold the other value
  MacroModel check_mem(Shape::A, topo, 5);
  check_mem.add_fault(stuck_pin_fault(check_mem, addr, 64 + 2, 0));
  const LaneResult solid = run_lane(ecc_lane(Shape::A, topo, false), &check_mem);
  ctx.check(solid.fails.empty(), "check bit stuck at 0 fails under solid (%zu fails)",
            solid.fails.size());
  MacroModel check_one(Shape::A, topo, 5);
  check_one.add_fault(stuck_pin_fault(check_one, addr, 64 + 2, 1));
  const LaneResult stuck_one = run_lane(ecc_lane(Shape::A, topo, false), &check_one);
  // every read of the word expects check bit 2 at 0: five r0 and four r1
  ctx.check(stuck_one.fails.size() == 9 && stuck_one.ecc.correctable == 9,
            "check bit stuck at 1: %zu fails, %u correctable reads", stuck_one.fails.size(),
            stuck_one.ecc.correctable);
  if (!stuck_one.fails.empty())
    ctx.check(stuck_one.ecc.syndrome_word() == 0x04, "check bit 2 syndrome 0x%02x",
              stuck_one.ecc.syndrome_word());

  // LFSR seed 1 writes data bits 0 and 32, so the check bits are
  // 0x07 ^ 0x64 = 0x63 in the true and the inverted operations
  for (int check_bit : {0, 2}) {
    MacroModel lfsr_mem(Shape::A, topo, 5);
    lfsr_mem.add_fault(stuck_pin_fault(lfsr_mem, addr, 64 + check_bit, 0));
    LaneCfg cfg = ecc_lane(Shape::A, topo, false);
    cfg.bg_kind[0] = 4;
    cfg.seed = 1;
    const LaneResult result = run_lane(cfg, &lfsr_mem);
    const size_t expected = (0x63 >> check_bit) & 1 ? 9 : 0;
    ctx.check(result.fails.size() == expected, "LFSR, check bit %d stuck at 0: %zu fails, expected %zu",
              check_bit, result.fails.size(), expected);
    for (const ModelFail& fail : result.fails)
      ctx.check(fail.failing_bits == bit_of(64 + check_bit), "LFSR fail bits %s",
                fail.failing_bits.to_hex(74).c_str());
  }
}

SMB_TEST(ecc_model_tolerate_one_per_word, CFG_BOTH) {
  // bits 3 stuck at 0 and 35 stuck at 1 never fail together: bit 35 fails
  // first in r0 and takes the entry, so bit 3 fails in every r1
  const Topo topo = plain_topo(Shape::A, 2);
  const uint32_t addr = 6;
  MacroModel mem(Shape::A, topo, 5);
  mem.add_fault(stuck_pin_fault(mem, addr, 3, 0));
  mem.add_fault(stuck_pin_fault(mem, addr, 35, 1));
  const LaneResult result = run_lane(ecc_lane(Shape::A, topo, true), &mem);

  ctx.check(result.ecc.table.count() == 1 && result.ecc.table.entries[0] == EccTolerated{addr, 0, 35},
            "table %s", ecc_table_text(result.ecc.table).c_str());
  ctx.check(result.fails.size() == 4, "%zu fails, expected the four r1 reads", result.fails.size());
  for (const ModelFail& fail : result.fails)
    ctx.check(fail.failing_bits == bit_of(3) && !fail.spare_fail && fail.pass == 1,
              "fail bits %s", fail.failing_bits.to_hex(74).c_str());
  ctx.check(result.inst_fail() && !result.spare_fail(), "INST_FAIL %d SPARE_FAIL %d",
            result.inst_fail(), result.spare_fail());
  // every read of the word is correctable by class, tolerated or not
  ctx.check(result.ecc.correctable == 9 && result.ecc.uncorrectable == 0,
            "counts %u correctable %u uncorrectable", result.ecc.correctable,
            result.ecc.uncorrectable);
  ctx.check(result.ecc.capture_word() == (addr | (1u << 13) | (1u << 16) | (1u << 31)) &&
                result.ecc.syndrome_word() == 0x83 && result.ecc.tolerated_word() == 1,
            "ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x ECC_TOLERATED %u", result.ecc.capture_word(),
            result.ecc.syndrome_word(), result.ecc.tolerated_word());

  // the same memory with ECC_CORRECT clear fails all nine reads
  MacroModel again(Shape::A, topo, 5);
  again.add_fault(stuck_pin_fault(again, addr, 3, 0));
  again.add_fault(stuck_pin_fault(again, addr, 35, 1));
  const LaneResult plain = run_lane(ecc_lane(Shape::A, topo, false), &again);
  ctx.check(plain.fails.size() == 9, "ECC_CORRECT clear: %zu fails, expected 9", plain.fails.size());
}

SMB_TEST(ecc_model_tolerate_table_full, CFG_BOTH) {
  // five words with one stuck-at-1 cell each, in ascending order. Check bits
  // 64 and 71 are zero under solid, so those two words fail in all nine reads.
  const Topo topo = plain_topo(Shape::A, 3);
  const uint32_t words[5] = {2, 11, 20, 37, 50};
  const int bits[5] = {0, 17, 64, 40, 71};
  auto faulty = [&](int first, int count) {
    MacroModel mem(Shape::A, topo, 9);
    for (int k = first; k < first + count; ++k)
      mem.add_fault(stuck_pin_fault(mem, words[k], bits[k], 1));
    return mem;
  };

  MacroModel mem = faulty(0, 5);
  const LaneResult result = run_lane(ecc_lane(Shape::A, topo, true), &mem);
  bool table_right = result.ecc.table.count() == 4;
  for (int k = 0; k < 4 && table_right; ++k)
    table_right = result.ecc.table.entries[k] == EccTolerated{words[k], 0, bits[k]};
  ctx.check(table_right, "table %s", ecc_table_text(result.ecc.table).c_str());
  ctx.check(result.fails.size() == 9, "%zu fails, expected the nine reads of word %u",
            result.fails.size(), words[4]);
  for (const ModelFail& fail : result.fails)
    ctx.check(fail.addr == words[4] && fail.failing_bits == bit_of(bits[4]), "fail @%u bits %s",
              fail.addr, fail.failing_bits.to_hex(74).c_str());
  ctx.check(result.ecc.correctable == 5 + 5 + 9 + 5 + 9 && result.ecc.tolerated_word() == 4,
            "%u correctable reads, ECC_TOLERATED %u", result.ecc.correctable,
            result.ecc.tolerated_word());

  // the table carries over: the first word repaired, a new word fails
  MacroModel next = faulty(1, 4);
  LaneCfg carried = ecc_lane(Shape::A, topo, true);
  carried.ecc_table = result.ecc.table;
  const LaneResult second = run_lane(carried, &next);
  ctx.check(second.ecc.table == result.ecc.table, "carried table changed to %s",
            ecc_table_text(second.ecc.table).c_str());
  ctx.check(second.fails.size() == 9 && second.ecc.correctable == 5 + 9 + 5 + 9,
            "carried table: %zu fails, %u correctable reads", second.fails.size(),
            second.ecc.correctable);

  // after RA_CMD.CLEAR the same memory passes
  MacroModel cleared_mem = faulty(1, 4);
  const LaneResult cleared = run_lane(ecc_lane(Shape::A, topo, true), &cleared_mem);
  ctx.check(cleared.fails.empty() && cleared.ecc.table.count() == 4,
            "cleared table: %zu fails, table %s", cleared.fails.size(),
            ecc_table_text(cleared.ecc.table).c_str());
}

SMB_TEST(ecc_model_tolerate_code_word_order, CFG_BOTH) {
  // shape B, three entries held: code word 0 takes the last one, code word 1 fails
  const Topo topo = plain_topo(Shape::B, 3);
  const uint32_t addr = 13;
  MacroModel mem(Shape::B, topo, 4);
  mem.add_fault(stuck_pin_fault(mem, addr, 10, 1));
  mem.add_fault(stuck_pin_fault(mem, addr, 72 + 10, 1));
  LaneCfg cfg = ecc_lane(Shape::B, topo, true);
  cfg.ecc_table.entries = {{1, 0, 5}, {1, 1, 6}, {30, 0, 7}};
  const LaneResult result = run_lane(cfg, &mem);
  ctx.check(result.ecc.table.count() == 4 &&
                result.ecc.table.entries[3] == EccTolerated{addr, 0, 10},
            "table %s", ecc_table_text(result.ecc.table).c_str());
  ctx.check(result.fails.size() == 5, "%zu fails, expected 5", result.fails.size());
  for (const ModelFail& fail : result.fails)
    ctx.check(fail.failing_bits == bit_of(82) && !fail.spare_fail, "fail bits %s",
              fail.failing_bits.to_hex(146).c_str());
  // both code words are correctable by class
  ctx.check(result.ecc.capture_word() ==
                    (addr | (1u << 13) | (1u << 16) | (1u << 18) | (1u << 31)) &&
                result.ecc.syndrome_word() == (0x23u | (0x23u << 8)),
            "ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x", result.ecc.capture_word(),
            result.ecc.syndrome_word());
}

SMB_TEST(ecc_model_tolerate_spares, CFG_BOTH) {
  const Topo topo = plain_topo(Shape::A, 2);

  // a faulty spare row is never tolerated and leaves the table alone
  {
    MacroModel mem(Shape::A, topo, 5);
    Fault fault;
    fault.kind = Fault::StuckAt;
    fault.prow = mem.rows() + 1;
    fault.pcol = mem.pcol_of_io(20, 3);
    fault.value = 1;
    mem.add_fault(fault);
    const LaneResult result = run_lane(ecc_lane(Shape::A, topo, true), &mem);
    ctx.check(result.fails.size() == 5, "spare row: %zu fails, expected 5", result.fails.size());
    for (const ModelFail& fail : result.fails)
      ctx.check(fail.pass == 0 && fail.spare_fail && fail.failing_bits == bit_of(20),
                "spare row fail pass %d bits %s", fail.pass, fail.failing_bits.to_hex(74).c_str());
    ctx.check(result.ecc.table.count() == 0 && !result.inst_fail() && result.spare_fail(),
              "spare row: table %s INST_FAIL %d SPARE_FAIL %d",
              ecc_table_text(result.ecc.table).c_str(), result.inst_fail(), result.spare_fail());
    // spare row 1 at column 3 is spare-pass word 8 + 3
    ctx.check(result.ecc.correctable == 5 &&
                  result.ecc.capture_word() == (11u | (1u << 16) | (1u << 31)),
              "spare row: %u correctable reads, ECC_CAPTURE 0x%08x", result.ecc.correctable,
              result.ecc.capture_word());
  }

  // a faulty unused spare column beside a tolerated cell gives only a spare fail
  {
    const uint32_t addr = 21;
    MacroModel mem(Shape::A, topo, 5);
    mem.add_fault(stuck_pin_fault(mem, addr, 3, 1));
    mem.add_fault(stuck_pin_fault(mem, addr, 72, 1));
    const LaneResult result = run_lane(ecc_lane(Shape::A, topo, true), &mem);
    ctx.check(result.ecc.table.count() == 1 && result.ecc.table.entries[0] == EccTolerated{addr, 0, 3},
              "spare column: table %s", ecc_table_text(result.ecc.table).c_str());
    ctx.check(!result.fails.empty() && !result.inst_fail() && result.spare_fail(),
              "spare column: %zu fails, INST_FAIL %d SPARE_FAIL %d", result.fails.size(),
              result.inst_fail(), result.spare_fail());
    for (const ModelFail& fail : result.fails)
      ctx.check(fail.failing_bits == bit_of(72) && fail.pass == 1, "spare column fail bits %s",
                fail.failing_bits.to_hex(74).c_str());
    ctx.check(!ra_final_work(Shape::A, result), "a spare-only fail gives the RA slice a fail cell");
  }
}

SMB_TEST(ecc_model_tolerate_repair, CFG_BOTH) {
  // four rows, each with one word failing in two I/Os, eight distinct I/Os
  const Topo topo = plain_topo(Shape::A, 3);
  const int rows[4] = {1, 3, 4, 6};
  const int low[4] = {2, 11, 30, 45};
  const int high[4] = {7, 19, 52, 66};
  auto build = [&]() {
    MacroModel mem(Shape::A, topo, 21);
    for (int k = 0; k < 4; ++k) {
      const uint32_t addr = (static_cast<uint32_t>(rows[k]) << topo.col_bits) | 5u;
      mem.add_fault(stuck_pin_fault(mem, addr, low[k], 1));
      mem.add_fault(stuck_pin_fault(mem, addr, high[k], 1));
    }
    return mem;
  };

  for (bool correct : {false, true}) {
    MacroModel mem = build();
    const LaneResult result = run_lane(ecc_lane(Shape::A, topo, correct), &mem);
    ra::RaInputs in;
    in.shape = ra::RaShape::a();
    ra::RaModel model(in);
    model.clear(ra::RepairRegister());
    for (const ModelFail& fail : result.fails) model.feed(fail.pass == 1, fail.addr, fail.failing_bits);
    const ra::RaResult repair = model.finish();

    const size_t cells = model.fails().cell_count();
    const bool repairable = ra::exhaustive_repairable(in, model.fails());
    if (correct) {
      bool lowest = result.ecc.table.count() == 4;
      for (int k = 0; k < 4 && lowest; ++k) lowest = result.ecc.table.entries[k].bit == low[k];
      ctx.check(lowest, "table %s does not hold the lowest bit of each word",
                ecc_table_text(result.ecc.table).c_str());
      ctx.check(cells == 4 && repairable, "ECC_CORRECT: %zu fail cells, repairable %d", cells,
                repairable);
      ctx.check(repair.state == ra::RaState::Repaired &&
                    ra::check_repair(in, model.fails(), repair).empty(),
                "ECC_CORRECT: RA result %s %s", ra::state_name(repair.state),
                ra::check_repair(in, model.fails(), repair).c_str());
      ctx.check(__builtin_popcount(repair.row_en) == 2 && __builtin_popcount(repair.col_en) == 2,
                "ECC_CORRECT: repair uses %d rows and %d columns", __builtin_popcount(repair.row_en),
                __builtin_popcount(repair.col_en));
    } else {
      ctx.check(cells == 8 && !repairable, "ECC_CORRECT clear: %zu fail cells, repairable %d",
                cells, repairable);
      ctx.check(repair.state == ra::RaState::Unrepairable, "ECC_CORRECT clear: RA result %s",
                ra::state_name(repair.state));
    }
  }
}

// ============================================================================
// Counts and capture
// ============================================================================
SMB_TEST(ecc_model_capture_rules, CFG_BOTH) {
  auto read_of = [](uint32_t addr, int pass, EccClass w0, EccClass w1, uint8_t s0, uint8_t s1) {
    EccRead read;
    read.addr = addr;
    read.pass = pass;
    read.word_class[0] = w0;
    read.word_class[1] = w1;
    read.syndrome[0] = s0;
    read.syndrome[1] = s1;
    read.cls = std::max(w0, w1);
    return read;
  };
  const EccClass clean = EccClass::Clean;
  const EccClass corr = EccClass::Correctable;
  const EccClass uncorr = EccClass::Uncorrectable;

  EccResult result;
  ecc_account(result, read_of(1, 0, clean, clean, 0, 0), 2);
  ctx.check(!result.capture.valid && result.count_word() == 0, "a clean read was captured");
  ecc_account(result, read_of(2, 0, clean, corr, 0, 0x07), 2);
  ecc_account(result, read_of(3, 1, corr, clean, 0x0b, 0), 2);
  ctx.check(result.capture_word() == (2u | (1u << 18) | (1u << 31)) &&
                result.syndrome_word() == 0x0700,
            "first correctable read: ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x",
            result.capture_word(), result.syndrome_word());
  ecc_account(result, read_of(4, 1, uncorr, corr, 0x03, 0x0d), 2);
  ctx.check(result.capture_word() == (4u | (1u << 13) | (2u << 16) | (1u << 18) | (1u << 31)) &&
                result.syndrome_word() == 0x0d03,
            "replacing read: ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x", result.capture_word(),
            result.syndrome_word());
  ecc_account(result, read_of(5, 1, clean, uncorr, 0, 0xff), 2);
  ctx.check(result.capture.addr == 4, "capture replaced twice, address %u", result.capture.addr);
  ctx.check(result.count_word() == (2u | (2u << 16)), "ECC_COUNT 0x%08x", result.count_word());

  // an uncorrectable first read stays
  EccResult first;
  ecc_account(first, read_of(7, 1, uncorr, clean, 0x03, 0), 1);
  ecc_account(first, read_of(8, 1, uncorr, clean, 0x05, 0), 1);
  ctx.check(first.capture.addr == 7 && first.syndrome_word() == 0x03, "uncorrectable capture moved");

  // counts saturate at 0xFFFF
  EccResult many;
  const EccRead corr_read = read_of(9, 1, corr, clean, 0x07, 0);
  const EccRead uncorr_read = read_of(9, 1, uncorr, clean, 0x03, 0);
  for (int k = 0; k < 0x10005; ++k) ecc_account(many, corr_read, 1);
  for (int k = 0; k < 3; ++k) ecc_account(many, uncorr_read, 1);
  ctx.check(many.count_word() == (0xFFFFu | (3u << 16)), "saturated ECC_COUNT 0x%08x",
            many.count_word());
}

// ============================================================================
// Transparent groups
// ============================================================================
SMB_TEST(ecc_model_transparent_correctable, CFG_BOTH) {
  Topo topo = default_topo(Shape::A);
  topo.row_bits = 2;
  const uint32_t addr = 17;
  const int bit = 40;

  auto prepared = [&]() {
    MacroModel mem(Shape::A, topo, 3);
    ecc_fill_random(mem, 77);
    const int live = mem.peek(addr, false).get(bit) ? 1 : 0;
    mem.add_fault(stuck_pin_fault(mem, addr, bit, 1 - live));
    return mem;
  };

  for (bool correct : {true, false}) {
    MacroModel mem = prepared();
    const MacroModel before = mem;
    LaneCfg cfg = ecc_lane(Shape::A, topo, correct);
    cfg.program = transparent_march_cp_program();
    cfg.transparent = true;
    const LaneResult result = run_lane(cfg, &mem);

    // nine prediction reads and the five r0 reads of the test pass see the cell
    ctx.check(result.ecc.correctable == 14 && result.ecc.uncorrectable == 0,
              "correct %d: %u correctable, %u uncorrectable reads", correct,
              result.ecc.correctable, result.ecc.uncorrectable);
    ctx.check(result.ecc.capture_word() == (addr | (1u << 13) | (1u << 16) | (1u << 31)) &&
                  result.ecc.syndrome_word() == 0x8c,
              "correct %d: ECC_CAPTURE 0x%08x ECC_SYNDROME 0x%04x", correct,
              result.ecc.capture_word(), result.ecc.syndrome_word());
    ctx.check(result.ecc.table.count() == 0, "transparent group took a table entry");

    bool restored = true;
    for (uint32_t word = 0; word < static_cast<uint32_t>(mem.rows() * mem.mux()); ++word)
      restored &= mem.peek(word, false) == before.peek(word, false);
    ctx.check(restored, "correct %d: contents not restored", correct);

    if (correct) {
      ctx.check(result.fails.empty() && result.signature == result.predicted,
                "ECC_CORRECT: %zu fails, signature 0x%016llx predicted 0x%016llx",
                result.fails.size(), static_cast<unsigned long long>(result.signature),
                static_cast<unsigned long long>(result.predicted));
      continue;
    }
    const int read_fails = count_if_fail(result, [](const ModelFail& fail) { return fail.syndromes; });
    ctx.check(read_fails == 14 && result.inst_fail(), "ECC_CORRECT clear: %d read fails, INST_FAIL %d",
              read_fails, result.inst_fail());
    for (const ModelFail& fail : result.fails) {
      if (!fail.syndromes) continue;
      ctx.check(fail.failing_bits == Bits(0x8c) && fail.addr == addr && fail.pass == 1 &&
                    !fail.spare_fail,
                "read fail @%u bits %s", fail.addr, fail.failing_bits.to_hex(74).c_str());
    }
    // raw words compacted: the r1 reads of the test pass differ from the prediction
    ctx.check(result.signature != result.predicted, "ECC_CORRECT clear: signatures equal");
  }
}

SMB_TEST(ecc_model_transparent_uncorrectable, CFG_BOTH) {
  // two cells of one code word, both exposed by the live data
  Topo topo = default_topo(Shape::B);
  topo.row_bits = 2;
  const uint32_t addr = 6;
  MacroModel mem(Shape::B, topo, 3);
  ecc_fill_random(mem, 91);
  const Bits live = mem.peek(addr, false);
  mem.add_fault(stuck_pin_fault(mem, addr, 72 + 1, live.get(73) ? 0 : 1));
  mem.add_fault(stuck_pin_fault(mem, addr, 72 + 64, live.get(136) ? 0 : 1));

  LaneCfg cfg = ecc_lane(Shape::B, topo, true);
  cfg.program = transparent_march_cp_program();
  cfg.transparent = true;
  const LaneResult result = run_lane(cfg, &mem);

  // Both cells fail in the nine prediction reads and the five r0 reads of the
  // test pass (syndrome 0x0b ^ 0x01). The check cell is never complemented, so
  // the four r1 reads see it alone, which ECC_CORRECT lets pass.
  const int read_fails = count_if_fail(result, [](const ModelFail& fail) { return fail.syndromes; });
  ctx.check(read_fails == 9 + 5, "%d read fails, expected 14", read_fails);
  for (const ModelFail& fail : result.fails) {
    if (!fail.syndromes) continue;
    ctx.check(fail.failing_bits == Bits(0x0a00), "read fail bits %s",
              fail.failing_bits.to_hex(146).c_str());
  }
  ctx.check(result.ecc.uncorrectable == 14 && result.ecc.correctable == 4 &&
                result.ecc.capture_word() == (addr | (1u << 13) | (2u << 18) | (1u << 31)),
            "%u uncorrectable reads, ECC_CAPTURE 0x%08x", result.ecc.uncorrectable,
            result.ecc.capture_word());
}

// ============================================================================
// Register names and group fields
// ============================================================================
SMB_TEST(ecc_model_register_names, CFG_BOTH) {
  ctx.check(reg::ecc_count(0) == 0x500 && reg::ecc_capture(0) == 0x504 &&
                reg::ecc_syndrome(0) == 0x508 && reg::ecc_tolerated(0) == 0x50C,
            "ECC block of instance 0");
  ctx.check(reg::ecc_count(5) == 0x550 && reg::ecc_tolerated(39) == 0x500 + 16 * 39 + 12,
            "ECC block stride");
  ctx.check(reg::GCFG_TRANSPARENT == 0x100 && reg::GCFG_ECC == 0x200 &&
                reg::GCFG_ECC_CORRECT == 0x400,
            "GROUP_CFG bits");

  MarchGroup plan = march_group(2, 7, {0, 4}, 2);
  plan.prog = reg::PROG_USER;
  plan.ecc = true;
  ctx.check(march_group_cfg(plan) == (2u | (2u << 4) | 0x200u), "GROUP_CFG 0x%08x with ECC",
            march_group_cfg(plan));
  plan.ecc_correct = true;
  plan.transparent = true;
  ctx.check(march_group_cfg(plan) == (2u | (2u << 4) | 0x700u),
            "GROUP_CFG 0x%08x with ECC, ECC_CORRECT and TRANSPARENT", march_group_cfg(plan));
  const LaneCfg lane = march_lane_cfg(plan, Shape::B);
  ctx.check(lane.ecc && lane.ecc_correct && lane.transparent, "lane configuration drops ECC");

  EccResult result;
  result.correctable = 0x1234;
  result.uncorrectable = 0xFFFF;
  result.capture.valid = true;
  result.capture.addr = 0x1ABC;
  result.capture.pass = 1;
  result.capture.cls[0] = EccClass::Uncorrectable;
  result.capture.cls[1] = EccClass::Correctable;
  result.capture.syndrome[0] = 0x5A;
  result.capture.syndrome[1] = 0xC3;
  result.table.entries = {{1, 0, 2}, {3, 1, 4}, {5, 0, 70}};
  ctx.check(result.count_word() == 0xFFFF1234u, "ECC_COUNT 0x%08x", result.count_word());
  ctx.check(result.capture_word() == 0x80063ABCu, "ECC_CAPTURE 0x%08x", result.capture_word());
  ctx.check(result.syndrome_word() == 0xC35Au, "ECC_SYNDROME 0x%08x", result.syndrome_word());
  ctx.check(result.tolerated_word() == 3, "ECC_TOLERATED %u", result.tolerated_word());
  ctx.check(reg::ecc_uncorrectable(result.count_word()) == 0xFFFF &&
                reg::ecc_correctable(result.count_word()) == 0x1234 &&
                reg::ecc_capture_addr(result.capture_word()) == 0x1ABC &&
                reg::ecc_capture_pass(result.capture_word()) == 1 &&
                reg::ecc_capture_class(result.capture_word(), 0) == 2 &&
                reg::ecc_capture_class(result.capture_word(), 1) == 1 &&
                reg::ecc_capture_valid(result.capture_word()) &&
                reg::ecc_syndrome_of(result.syndrome_word(), 1) == 0xC3 &&
                reg::ecc_tolerated_count(result.tolerated_word()) == 3,
            "register field helpers");
}
