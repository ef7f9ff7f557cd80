// ============================================================================
// tests_model.cpp : reference model checks against hand-worked cases
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <map>
#include <random>
#include <tuple>
#include <vector>

#include "../model/log_model.h"
#include "../model/march_model.h"
#include "mem_model.h"
#include "runner.h"

namespace {

Topo plain_topo(Shape shape, int row_bits) {
  return {row_bits, shape_full_col_bits(shape), false, false, false, false};
}

LaneCfg march_lane(Shape shape, const Topo& topo, int backgrounds) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = topo;
  cfg.bg_count = backgrounds;
  cfg.program = march_cp_program();
  return cfg;
}

std::vector<uint32_t> addresses(const PassGeom& pass, AddrOrder order, bool down) {
  std::vector<uint32_t> list;
  for (uint32_t k = 0; k < pass.words; ++k)
    list.push_back(order_address(pass, order, down ? pass.words - 1 - k : k));
  return list;
}

std::string list_text(const std::vector<uint32_t>& list) {
  std::string text;
  for (uint32_t value : list) text += (text.empty() ? "" : ",") + std::to_string(value);
  return text;
}

std::string list_text64(const std::vector<uint64_t>& list) {
  std::string text;
  for (uint64_t value : list) text += (text.empty() ? "" : ",") + std::to_string(value);
  return text;
}

}  // namespace

// ============================================================================
// Microcode
// ============================================================================
SMB_TEST(model_march_cp_encoding, CFG_BOTH) {
  const std::vector<uint32_t> expected_words = {0x10000001u, 0x0080002Cu, 0x00800006u,
                                                0x0280002Cu, 0x02800006u, 0x02000000u,
                                                0x20000000u, 0x80000000u};
  const std::vector<std::string> expected_text = {
      "up/col (w0) MARK", "up/col (r0,w1,r1)",   "up/col (r1,w0,r0)", "down/col (r0,w1,r1)",
      "down/col (r1,w0,r0)", "down/col (r0)", "LOOP", "END"};

  const std::vector<uint32_t> program = march_cp_program();
  ctx.check(program == expected_words, "March C+ words differ from the hand-encoded table");
  int ops_per_word = 0;
  for (size_t k = 0; k < program.size() && k < expected_text.size(); ++k) {
    const Instr instr = decode_instr(program[k]);
    ctx.check(instr_text(instr) == expected_text[k], "word %zu decodes as '%s'", k,
              instr_text(instr).c_str());
    if (instr.kind == InstrKind::Element) ops_per_word += instr.nops;
  }
  ctx.check(ops_per_word == 14, "March C+ applies %d ops per word", ops_per_word);

  const std::vector<uint32_t> rom = rom_read_program();
  ctx.check(rom.size() == 2 && rom[0] == 0u && rom[1] == 0x80000000u, "ROM read program words");

  // odd encodings
  for (uint32_t kind = 5; kind < 8; ++kind)
    ctx.check(decode_instr(kind << 29).kind == InstrKind::End, "kind %u is not END", kind);
  ctx.check(decode_instr(3u << 26).order == AddrOrder::ColumnFast, "order 3 is not column-fast");
  ctx.check(decode_instr(2u << 29).cycles == 1, "PAUSE 0 does not last one cycle");
  ctx.check(decode_instr((2u << 29) | 0xFFFFFFu).cycles == 0xFFFFFFu, "PAUSE count field");
  ctx.check(decode_instr(7u << 22).nops == 8, "NOPS 7 is not eight ops");
  ctx.check(decode_instr(1u << 28).mark, "MARK bit");
}

// ============================================================================
// Address orders
// ============================================================================
SMB_TEST(model_address_orders, CFG_BOTH) {
  const PassGeom eight = {false, 2, 1, 8};
  const std::string comp_up = list_text(addresses(eight, AddrOrder::AddrComplement, false));
  const std::string comp_down = list_text(addresses(eight, AddrOrder::AddrComplement, true));
  const std::string row_up = list_text(addresses(eight, AddrOrder::RowFast, false));
  const std::string row_down = list_text(addresses(eight, AddrOrder::RowFast, true));
  ctx.check(comp_up == "0,7,1,6,2,5,3,4", "complement up: %s", comp_up.c_str());
  ctx.check(comp_down == "4,3,5,2,6,1,7,0", "complement down: %s", comp_down.c_str());
  ctx.check(row_up == "0,2,4,6,1,3,5,7", "row-fast up: %s", row_up.c_str());
  ctx.check(row_down == "7,5,3,1,6,4,2,0", "row-fast down: %s", row_down.c_str());
  ctx.check(list_text(addresses(eight, AddrOrder::ColumnFast, true)) == "7,6,5,4,3,2,1,0",
            "column-fast down");

  // spare pass of shape B has no row bits, so row-fast equals column-fast
  const PassGeom spare_b = {true, 0, 2, 4};
  ctx.check(list_text(addresses(spare_b, AddrOrder::RowFast, false)) == "0,1,2,3",
            "row-fast without row bits");

  // pass geometry
  const std::vector<PassGeom> a = lane_passes(Shape::A, default_topo(Shape::A));
  ctx.check(a.size() == 2 && a[0].spare && a[0].words == 16 && a[0].row_bits == 1 &&
                !a[1].spare && a[1].words == 8192,
            "shape A passes");
  const std::vector<PassGeom> b = lane_passes(Shape::B, plain_topo(Shape::B, 3));
  ctx.check(b.size() == 2 && b[0].spare && b[0].words == 4 && b[1].words == 32, "shape B passes");
  ctx.check(lane_passes(Shape::C, plain_topo(Shape::C, 7)).size() == 1 &&
                lane_passes(Shape::D, plain_topo(Shape::D, 9))[0].words == 4096,
            "shapes C and D have one pass");

  // every order visits every word once
  for (const PassGeom& pass : {eight, spare_b, PassGeom{false, 3, 3, 64}, PassGeom{true, 1, 3, 16}})
    for (AddrOrder order : {AddrOrder::ColumnFast, AddrOrder::RowFast, AddrOrder::AddrComplement}) {
      std::vector<uint32_t> list = addresses(pass, order, false);
      std::sort(list.begin(), list.end());
      bool complete = true;
      for (uint32_t k = 0; k < pass.words; ++k) complete &= list[k] == k;
      ctx.check(complete, "order %d over %u words is not a permutation", static_cast<int>(order),
                pass.words);
    }
}

// ============================================================================
// Costs
// ============================================================================
SMB_TEST(model_march_cp_cost, CFG_BOTH) {
  // shape A at full depth, worked by hand from 14N+1 per background
  ctx.check(march_cp_lane_closed_form(Shape::A, default_topo(Shape::A), 1) == 114916,
            "shape A, one background");
  ctx.check(march_cp_lane_closed_form(Shape::A, default_topo(Shape::A), 2) == 229830,
            "shape A, two backgrounds");
  ctx.check(march_cp_lane_closed_form(Shape::C, plain_topo(Shape::C, 1), 1) == 114,
            "shape C with eight words");

  for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
    for (int row_bits : {1, 2, 4}) {
      for (int backgrounds : {1, 3, 8}) {
        LaneCfg cfg = march_lane(shape, plain_topo(shape, row_bits), backgrounds);
        for (int k = 0; k < backgrounds; ++k) cfg.bg_kind[k] = k % 5;
        const LaneResult result = run_lane(cfg, nullptr);
        const uint64_t closed = march_cp_lane_closed_form(shape, cfg.topo, backgrounds);
        ctx.check(result.cost == closed && lane_cost(cfg) == closed,
                  "%s rows %d bg %d: interpreter %llu, walk %llu, closed form %llu",
                  shape_name(shape), row_bits, backgrounds,
                  static_cast<unsigned long long>(result.cost),
                  static_cast<unsigned long long>(lane_cost(cfg)),
                  static_cast<unsigned long long>(closed));
        ctx.check(result.end_offset == closed - 1, "%s: END not in the last cycle",
                  shape_name(shape));

        // 14 ops per word per background
        std::map<std::tuple<int, int, uint32_t>, int> per_word;
        for (const ModelOp& op : result.ops) ++per_word[std::make_tuple(op.pass, op.bg, op.addr)];
        bool fourteen = true;
        for (const auto& entry : per_word) fourteen &= entry.second == 14;
        uint64_t words = 0;
        for (const PassGeom& pass : lane_passes(shape, cfg.topo)) words += pass.words;
        ctx.check(fourteen && per_word.size() == words * backgrounds,
                  "%s: not 14 ops on every word", shape_name(shape));

        // gaps: none inside a pass except one per LOOP, two from spare to main
        for (size_t k = 1; k < result.ops.size(); ++k) {
          const ModelOp& last = result.ops[k - 1];
          const ModelOp& next = result.ops[k];
          uint64_t idle = next.offset - last.offset - 1;
          uint64_t expected = 0;
          if (next.pass != last.pass) expected = 2;
          else if (next.bg != last.bg) expected = 1;
          if (!ctx.check(idle == expected, "%s: %llu idle cycles before op %zu", shape_name(shape),
                         static_cast<unsigned long long>(idle), k))
            break;
        }
      }
    }
  }
}

SMB_TEST(model_user_program_flow, CFG_BOTH) {
  // 0 up(w0); 1 up(r0,w1) MARK; 2 LOOP; 3 PAUSE 5; 4 END, three backgrounds on eight words
  LaneCfg cfg;
  cfg.shape = Shape::C;
  cfg.topo = plain_topo(Shape::C, 1);
  cfg.bg_count = 3;
  cfg.bg_kind[0] = 0;
  cfg.bg_kind[1] = 1;
  cfg.bg_kind[2] = 4;
  cfg.seed = 0;
  cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                 encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1"), true),
                 encode_loop(), encode_pause(5), encode_end()};
  const LaneResult result = run_lane(cfg, nullptr);

  std::vector<uint32_t> executed;
  for (const ModelStep& step : result.steps) executed.push_back(static_cast<uint32_t>(step.instr));
  ctx.check(list_text(executed) == "0,1,2,1,2,1,2,3,4", "executed %s", list_text(executed).c_str());
  ctx.check(result.cost == 8 + 3 * 16 + 3 + 5 + 1, "cost %llu",
            static_cast<unsigned long long>(result.cost));
  ctx.check(lane_cost(cfg) == result.cost, "walk and interpreter disagree");

  // the LFSR steps once per taken LOOP from the seed, zero taken as one
  const ModelOp& lfsr_op = result.ops.back();
  ctx.check(lfsr_op.bg == 2, "last op not in background 2");
  const PassGeom pass = lane_passes(cfg.shape, cfg.topo)[0];
  const Bits expected = pin_word(cfg.shape, cfg.topo, pass, lfsr_op.addr, 4, 4u, true);
  ctx.check(lfsr_op.data == expected, "LFSR background after two steps: %s",
            lfsr_op.data.to_hex(128).c_str());

  // a LOOP with no MARK before it goes back to word 0
  cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")), encode_loop(),
                 encode_end()};
  cfg.bg_count = 2;
  ctx.check(lane_cost(cfg) == 2 * (8 + 1) + 1, "LOOP without MARK");

  // no END: the reset value of unwritten words is up(r0) and the pass ends after word 63
  cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0"))};
  ctx.check(run_lane(cfg, nullptr).cost == 64 * 8 + 1, "run past word 63");

  // fetch window: two short neighbours make a user program inexact
  cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0,r0")),
                 encode_pause(1), encode_element(AddrOrder::ColumnFast, false, parse_ops("r0")),
                 encode_end()};
  ctx.check(fetch_exact(cfg), "pairs of 17, 9 and 9 cycles are exact");
  cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")), encode_loop(),
                 encode_end()};
  ctx.check(!fetch_exact(cfg), "LOOP followed by END is two cycles");
  cfg.program = march_cp_program();
  ctx.check(fetch_exact(cfg), "built-in program is exact");
}

// ============================================================================
// Backgrounds
// ============================================================================
SMB_TEST(model_backgrounds, CFG_BOTH) {
  // shape A reset topology: mirror and row scramble
  const Topo topo_a = default_topo(Shape::A);
  const PassGeom main_a = lane_passes(Shape::A, topo_a)[1];
  const Bits a0 = pin_word(Shape::A, topo_a, main_a, 0, 1, 1, false);
  const Bits a8 = pin_word(Shape::A, topo_a, main_a, 8, 1, 1, false);
  const Bits a1 = pin_word(Shape::A, topo_a, main_a, 1, 1, 1, false);
  ctx.check(!a0.get(0) && a0.get(1) && !a0.get(72) && a0.get(73), "A checker word 0: %s",
            a0.to_hex(74).c_str());
  ctx.check(a8 == a0, "A checker word 8 (odd row, scrambled) differs from word 0");
  ctx.check(a1.get(0) && !a1.get(1) && (a1 ^ a0) == Bits::ones(74), "A checker word 1: %s",
            a1.to_hex(74).c_str());

  // row stripe on shape A: row 1 is physically ones but stored inverted
  const Bits row_stripe = pin_word(Shape::A, topo_a, main_a, 8, 2, 1, false);
  ctx.check(row_stripe == Bits(), "A row stripe word 8: %s", row_stripe.to_hex(74).c_str());
  const Bits col_stripe = pin_word(Shape::A, topo_a, main_a, 0, 3, 1, true);
  ctx.check(col_stripe.get(0) && !col_stripe.get(1), "A inverted column stripe word 0");

  // shape B reset topology: twist, mirror and column scramble
  const Topo topo_b = default_topo(Shape::B);
  const PassGeom main_b = lane_passes(Shape::B, topo_b)[1];
  ctx.check(pin_word(Shape::B, topo_b, main_b, 4, 1, 1, false) == Bits::ones(146),
            "B checker word 4 (row 1) is not all ones");
  ctx.check(pin_word(Shape::B, topo_b, main_b, 8, 1, 1, false) == Bits::ones(146),
            "B checker word 8 (row 2, twisted) is not all ones");
  ctx.check(pin_word(Shape::B, topo_b, main_b, 12, 1, 1, false) == Bits(),
            "B checker word 12 (row 3, twisted) is not all zeros");

  // spare rows: parity from the spare row index
  const PassGeom spare_a = lane_passes(Shape::A, topo_a)[0];
  ctx.check(pin_word(Shape::A, topo_a, spare_a, 8, 2, 1, false) == Bits(),
            "A spare row 1 row stripe (parity 1, scrambled)");
  const Topo plain_a = plain_topo(Shape::A, 3);
  ctx.check(pin_word(Shape::A, plain_a, spare_a, 8, 2, 1, false) == Bits::ones(74),
            "A spare row 1 row stripe without scramble");

  // LFSR
  ctx.check(lfsr_step(1) == 2 && lfsr_step(0x80000000u) == 0x00400007u &&
                lfsr_step(0xC0000001u) == 0x80400005u && lfsr_seed_value(0) == 1,
            "LFSR step");
  const Bits lfsr_word = pin_word(Shape::C, plain_topo(Shape::C, 2), {false, 2, 2, 16}, 3, 4,
                                  0x80000001u, false);
  ctx.check(lfsr_word.get(0) && lfsr_word.get(31) && lfsr_word.get(32) && lfsr_word.get(127) &&
                !lfsr_word.get(1) && lfsr_word.popcount() == 8,
            "LFSR word repeats every 32 bits: %s", lfsr_word.to_hex(128).c_str());

  // the lane code of section 9.4 expands to the word of section 9.3
  std::mt19937_64 random(ctx.seed);
  for (int trial = 0; trial < 2000; ++trial) {
    const Shape shape = static_cast<Shape>(random() % 4);
    Topo topo = plain_topo(shape, 1 + static_cast<int>(random() % shape_full_row_bits(shape)));
    topo.twist = random() & 1;
    topo.mirror = random() & 1;
    topo.scr_row = random() & 1;
    topo.scr_col = random() & 1;
    const std::vector<PassGeom> passes = lane_passes(shape, topo);
    const PassGeom& pass = passes[random() % passes.size()];
    const uint32_t addr = static_cast<uint32_t>(random() % pass.words);
    const int kind = static_cast<int>(random() % 5);
    const uint32_t lfsr = static_cast<uint32_t>(random());
    const bool invert = random() & 1;
    const Bits word = pin_word(shape, topo, pass, addr, kind, lfsr, invert);
    const Bits expanded =
        expand_code(lane_code(topo, pass, addr, kind, lfsr, invert), shape_macro_width(shape));
    if (!ctx.check(word == expanded, "lane code differs: shape %s addr %u kind %d",
                   shape_name(shape), addr, kind))
      break;
  }
}

// ============================================================================
// Faults through the macro model
// ============================================================================
SMB_TEST(model_fault_offsets, CFG_BOTH) {
  // stuck-at-1 on bit 0 of word 0, eight words, one solid background: March C+
  // catches it at r0 of M1, M2, M3, M4 and M5
  const Topo topo = plain_topo(Shape::C, 1);
  MacroModel mem(Shape::C, topo, 11);
  const Fault fault = stuck_at_fault(mem, 0, false, 0, 1);
  mem.add_fault(fault);

  const LaneCfg cfg = march_lane(Shape::C, topo, 1);
  const LaneResult result = run_lane(cfg, &mem);
  std::vector<uint64_t> offsets;
  for (const ModelFail& fail : result.fails) offsets.push_back(fail.offset);
  ctx.check(list_text64(offsets) == "8,34,77,103,111", "fail offsets %s",
            list_text64(offsets).c_str());
  ctx.check(list_text64(result.dyn_offsets()) == "11,37,80,106,114", "dyn_fail offsets %s",
            list_text64(result.dyn_offsets()).c_str());
  bool bit0 = true;
  for (const ModelFail& fail : result.fails) bit0 &= fail.failing_bits == Bits(1);
  ctx.check(bit0 && result.inst_fail() && !result.spare_fail(), "fail bits or class");

  // frozen pin cycles 20..22 delay every later op and fail by three
  MacroModel again(Shape::C, topo, 11);
  again.add_fault(fault);
  const LaneResult frozen = run_lane(cfg, &again, {20, 21, 22});
  offsets.clear();
  for (const ModelFail& fail : frozen.fails) offsets.push_back(fail.offset);
  ctx.check(list_text64(offsets) == "8,37,80,106,114", "frozen fail offsets %s",
            list_text64(offsets).c_str());
  ctx.check(frozen.cost == result.cost && frozen.end_offset == result.end_offset + 3,
            "frozen end %llu", static_cast<unsigned long long>(frozen.end_offset));
  bool shifted = frozen.ops.size() == result.ops.size();
  for (size_t k = 0; shifted && k < result.ops.size(); ++k) {
    const uint64_t base = result.ops[k].offset;
    shifted = frozen.ops[k].offset == (base < 20 ? base : base + 3);
  }
  ctx.check(shifted, "ops not shifted by the freeze");

  // a stuck cell in a spare row of shape A fails only the spare pass
  const Topo topo_a = plain_topo(Shape::A, 2);
  MacroModel spare_mem(Shape::A, topo_a, 12);
  const Fault spare_fault = stuck_at_fault(spare_mem, 8, true, 5, 1);
  spare_mem.add_fault(spare_fault);
  const LaneResult spare = run_lane(march_lane(Shape::A, topo_a, 1), &spare_mem);
  bool spare_pass_only = !spare.fails.empty();
  for (const ModelFail& fail : spare.fails) spare_pass_only &= fail.pass == 0 && fail.addr == 8;
  ctx.check(spare_pass_only && spare.spare_fail() && !spare.inst_fail(), "spare row fault class");
  ctx.check(spare_fault.prow == 4 + 1, "spare row 1 is physical row ROWS+1");

  // a stuck spare I/O cell in the main array gives a spare fail
  MacroModel io_mem(Shape::A, topo_a, 13);
  io_mem.add_fault(stuck_at_fault(io_mem, 5, false, 73, 0));
  const LaneResult io = run_lane(march_lane(Shape::A, topo_a, 1), &io_mem);
  ctx.check(!io.fails.empty() && io.spare_fail() && !io.inst_fail(), "spare I/O fault class");

  // the ROM lane never compares
  MacroModel rom(Shape::D, plain_topo(Shape::D, 1), 14);
  const LaneResult rom_run = run_lane(march_lane(Shape::D, plain_topo(Shape::D, 1), 1), &rom);
  ctx.check(rom_run.fails.empty(), "ROM lane reported a fail");
}

// ============================================================================
// Two-port program and concurrent reads (sections 8.2 and 8.3)
// ============================================================================
namespace {

LaneCfg two_port_lane(Shape shape, const Topo& topo) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = topo;
  cfg.program = two_port_program();
  cfg.solid_only = true;
  return cfg;
}

// Section 9.2 written out again: the counter k runs 0..N-1 up and N-1..0
// down, and ORDER 3 is column-fast. Returns the words in visit order.
std::vector<uint32_t> spec_visit_order(const PassGeom& pass, int order_field, bool down) {
  const uint32_t rows = 1u << pass.row_bits;
  std::vector<uint32_t> list;
  for (uint32_t i = 0; i < pass.words; ++i) {
    const uint32_t k = down ? pass.words - 1 - i : i;
    uint32_t a = k;
    if (order_field == 1) a = ((k % rows) << pass.col_bits) | (k >> pass.row_bits);
    if (order_field == 2) a = (k & 1) ? pass.words - 1 - (k >> 1) : (k >> 1);
    list.push_back(a);
  }
  return list;
}

// plain ops of a lane result per (pass, address), concurrent reads left out
std::map<std::pair<int, uint32_t>, int> plain_ops_per_word(const LaneResult& result) {
  std::map<std::pair<int, uint32_t>, int> per_word;
  for (const ModelOp& op : result.ops)
    if (!op.concurrent) ++per_word[{op.pass, op.addr}];
  return per_word;
}

size_t concurrent_count(const LaneResult& result) {
  size_t count = 0;
  for (const ModelOp& op : result.ops) count += op.concurrent ? 1 : 0;
  return count;
}

}  // namespace

SMB_TEST(model_two_port_encoding, CFG_BOTH) {
  // the encodings of the table in section 8.2
  const std::vector<uint32_t> expected_words = {0x00000001u, 0x0060000Cu, 0x00700006u,
                                                0x0260000Cu, 0x02700006u, 0x0460000Cu,
                                                0x04700006u, 0x0660000Cu, 0x06700006u,
                                                0x02000000u, 0x80000000u};
  const std::vector<std::string> expected_text = {
      "up/col (w0)",           "up/col (r0,w1||rn0)",   "up/col (r1,w0||rn1)",
      "down/col (r0,w1||rn0)", "down/col (r1,w0||rn1)", "up/row (r0,w1||rn0)",
      "up/row (r1,w0||rn1)",   "down/row (r0,w1||rn0)", "down/row (r1,w0||rn1)",
      "down/col (r0)",         "END"};
  const std::vector<uint32_t> program = two_port_program();
  ctx.check(program == expected_words, "two-port words differ from the table of section 8.2");
  int ops_per_word = 0;
  int concurrent_elements = 0;
  for (size_t k = 0; k < program.size() && k < expected_text.size(); ++k) {
    const Instr instr = decode_instr(program[k]);
    ctx.check(instr_text(instr) == expected_text[k], "word %zu decodes as '%s'", k,
              instr_text(instr).c_str());
    if (instr.kind != InstrKind::Element) continue;
    ops_per_word += instr.nops;
    if (instr.conc) ++concurrent_elements;
    ctx.check(instr.conc == (k >= 1 && k <= 8), "word %zu CONC %d", k, instr.conc);
    ctx.check(instr.cpol == (k >= 1 && k <= 8 && k % 2 == 0), "word %zu CPOL %d", k, instr.cpol);
    ctx.check(!instr.mark, "word %zu carries MARK", k);
  }
  ctx.check(ops_per_word == 18, "two-port program applies %d ops per word", ops_per_word);
  ctx.check(concurrent_elements == 8, "%d concurrent elements", concurrent_elements);

  // CONC is bit 21 and CPOL bit 20, only in an element
  const std::vector<OpSpec> ops = parse_ops("r0,w1");
  const uint32_t plain = encode_element(AddrOrder::RowFast, true, ops);
  ctx.check(encode_element(AddrOrder::RowFast, true, ops, false, true, false) ==
                (plain | (1u << 21)),
            "CONC encoding");
  ctx.check(encode_element(AddrOrder::RowFast, true, ops, false, false, true) ==
                (plain | (1u << 20)),
            "CPOL encoding");
  ctx.check(encode_element(AddrOrder::RowFast, true, ops, true, true, true) ==
                (plain | (1u << 28) | (3u << 20)),
            "MARK, CONC and CPOL together");
  const Instr conc = decode_instr(plain | (1u << 21));
  const Instr cpol = decode_instr(plain | (1u << 20));
  ctx.check(conc.conc && !conc.cpol && !cpol.conc && cpol.cpol, "CONC and CPOL decode");
  ctx.check(!decode_instr(plain).conc && !decode_instr(plain).cpol, "plain element decodes CONC");
  ctx.check(instr_text(decode_instr(plain)) == "down/row (r0,w1)", "plain text '%s'",
            instr_text(decode_instr(plain)).c_str());
  const Instr pause = decode_instr((2u << 29) | (3u << 20));
  ctx.check(!pause.conc && !pause.cpol && pause.cycles == (3u << 20),
            "bits 21:20 of a PAUSE are its cycle count, not CONC and CPOL");
}

SMB_TEST(model_two_port_cost, CFG_BOTH) {
  // full depth figures of section 10.3
  const uint64_t full[4] = {147746, 36938, 9217, 73729};
  for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
    const LaneCfg cfg = two_port_lane(shape, default_topo(shape));
    const LaneResult result = run_lane(cfg, nullptr);
    uint64_t closed = 0;
    for (const PassGeom& pass : lane_passes(shape, cfg.topo))
      closed += two_port_closed_form(pass.words);
    ctx.check(closed == full[static_cast<int>(shape)] && result.cost == closed &&
                  lane_cost(cfg) == closed,
              "%s full depth: closed form %llu, interpreter %llu, walk %llu, section 10.3 %llu",
              shape_name(shape), static_cast<unsigned long long>(closed),
              static_cast<unsigned long long>(result.cost),
              static_cast<unsigned long long>(lane_cost(cfg)),
              static_cast<unsigned long long>(full[static_cast<int>(shape)]));
  }
  ctx.check(two_port_closed_form(8) == 145 && two_port_closed_form(512) == 9217,
            "18N + 1 per pass");

  std::mt19937_64 random(ctx.seed);
  for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
    for (int row_bits : {1, 2, 4}) {
      for (int backgrounds : {1, 3, 8}) {
        LaneCfg cfg = two_port_lane(shape, plain_topo(shape, row_bits));
        cfg.topo.mirror = random() & 1;
        cfg.topo.scr_col = random() & 1;
        cfg.bg_count = backgrounds;
        for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = static_cast<int>(random() % 5);
        cfg.seed = static_cast<uint32_t>(random());
        const LaneResult result = run_lane(cfg, nullptr);

        uint64_t closed = 0;
        uint64_t words = 0;
        size_t pairs = 0;
        for (const PassGeom& pass : lane_passes(shape, cfg.topo)) {
          closed += two_port_closed_form(pass.words);
          words += pass.words;
          if (shape == Shape::C) pairs += 8 * (pass.words - 1);
        }
        ctx.check(result.cost == closed && lane_cost(cfg) == closed,
                  "%s rows %d bg %d: interpreter %llu, walk %llu, closed form %llu",
                  shape_name(shape), row_bits, backgrounds,
                  static_cast<unsigned long long>(result.cost),
                  static_cast<unsigned long long>(lane_cost(cfg)),
                  static_cast<unsigned long long>(closed));
        ctx.check(result.end_offset == closed - 1, "%s: END not in the last cycle",
                  shape_name(shape));

        // 18 ops on every word, one solid pass with background index 0
        const auto per_word = plain_ops_per_word(result);
        bool eighteen = per_word.size() == words;
        for (const auto& entry : per_word) eighteen &= entry.second == 18;
        ctx.check(eighteen, "%s rows %d: not 18 ops on each of %llu words", shape_name(shape),
                  row_bits, static_cast<unsigned long long>(words));
        ctx.check(concurrent_count(result) == pairs,
                  "%s rows %d: %zu concurrent reads, expected %zu", shape_name(shape), row_bits,
                  concurrent_count(result), pairs);
        bool solid = true;
        for (const ModelOp& op : result.ops) solid &= op.bg == 0;
        ctx.check(solid, "%s: an op outside background index 0", shape_name(shape));

        // the same ops as an explicit solid background, whatever the list holds
        LaneCfg explicit_solid = cfg;
        explicit_solid.solid_only = false;
        explicit_solid.bg_count = 1;
        for (int k = 0; k < kMaxBg; ++k) explicit_solid.bg_kind[k] = 0;
        const LaneResult reference = run_lane(explicit_solid, nullptr);
        bool same = reference.ops.size() == result.ops.size();
        for (size_t k = 0; same && k < result.ops.size(); ++k)
          same = reference.ops[k].offset == result.ops[k].offset &&
                 reference.ops[k].addr == result.ops[k].addr &&
                 reference.ops[k].we == result.ops[k].we &&
                 reference.ops[k].data == result.ops[k].data &&
                 reference.ops[k].concurrent == result.ops[k].concurrent;
        ctx.check(same, "%s bg %d: solid_only differs from one solid background", shape_name(shape),
                  backgrounds);

        // gaps: none inside a pass, END alone from spare to main; a pair is one slot
        for (size_t k = 1; k < result.ops.size(); ++k) {
          const ModelOp& last = result.ops[k - 1];
          const ModelOp& next = result.ops[k];
          if (last.concurrent) {
            if (!ctx.check(next.offset == last.offset && next.we, "%s: op %zu is not its write",
                           shape_name(shape), k - 1))
              break;
            continue;
          }
          const uint64_t idle = next.offset - last.offset - 1;
          const uint64_t expected = next.pass != last.pass ? 1 : 0;
          if (!ctx.check(next.offset > last.offset && idle == expected,
                         "%s: %llu idle cycles before op %zu", shape_name(shape),
                         static_cast<unsigned long long>(idle), k))
            break;
        }
      }
    }
  }

  LaneCfg exact = two_port_lane(Shape::B, plain_topo(Shape::B, 1));
  ctx.check(fetch_exact(exact), "built-in two-port program is exact");
}

SMB_TEST(model_concurrent_pairs, CFG_BOTH) {
  // concurrent user elements in every order, direction and polarity, with
  // several writes per element and every background kind
  std::mt19937_64 random(ctx.seed);
  const char* const kOps[] = {"w0", "r0,w1", "w1,r1,w0", "r1,w0,w1,r0"};
  for (int trial = 0; trial < 60; ++trial) {
    Topo topo = plain_topo(Shape::C, 1 + static_cast<int>(random() % 7));
    topo.mirror = random() & 1;
    topo.scr_row = random() & 1;
    topo.scr_col = random() & 1;
    const int order_field = static_cast<int>(random() % 4);
    const bool down = random() & 1;
    const bool cpol = random() & 1;
    const std::vector<OpSpec> ops = parse_ops(kOps[random() % 4]);
    const uint32_t element =
        (encode_element(AddrOrder::ColumnFast, down, ops, false, true, cpol) & ~(3u << 26)) |
        (static_cast<uint32_t>(order_field) << 26);

    LaneCfg cfg;
    cfg.shape = Shape::C;
    cfg.topo = topo;
    cfg.bg_count = 2;
    cfg.bg_kind[0] = static_cast<int>(random() % 5);
    cfg.bg_kind[1] = 4;
    cfg.seed = static_cast<uint32_t>(random());
    cfg.program = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0"), true), element,
                   encode_loop(), encode_end()};
    const LaneResult result = run_lane(cfg, nullptr);
    const PassGeom pass = lane_passes(Shape::C, topo)[0];
    const std::vector<uint32_t> visit = spec_visit_order(pass, order_field, down);
    int writes = 0;
    for (const OpSpec& op : ops) writes += op.write ? 1 : 0;

    // the element's ops in order, per background
    bool ok = true;
    std::string why;
    for (int bg = 0; bg < 2 && ok; ++bg) {
      std::vector<ModelOp> element_ops;
      for (const ModelOp& op : result.ops)
        if (op.instr == 1 && op.bg == bg) element_ops.push_back(op);
      uint32_t lfsr = lfsr_seed_value(cfg.seed);
      for (int k = 0; k < bg; ++k) lfsr = lfsr_step(lfsr);
      const size_t expected_size =
          pass.words * ops.size() + static_cast<size_t>(writes) * (pass.words - 1);
      if (element_ops.size() != expected_size) {
        ok = false;
        why = "element has " + std::to_string(element_ops.size()) + " ops, expected " +
              std::to_string(expected_size);
        break;
      }
      size_t at = 0;
      for (uint32_t step = 0; step < pass.words && ok; ++step) {
        for (size_t j = 0; j < ops.size() && ok; ++j) {
          if (ops[j].write && step + 1 < pass.words) {
            const ModelOp& read = element_ops[at++];
            const ModelOp& write = element_ops[at];
            const Bits expected = pin_word(Shape::C, topo, pass, visit[step + 1],
                                           cfg.bg_kind[bg], lfsr, cpol);
            ok = read.concurrent && !read.we && write.we && !write.concurrent &&
                 read.offset == write.offset && read.op == write.op &&
                 read.op == static_cast<int>(j) && read.instr == write.instr &&
                 read.addr == visit[step + 1] && write.addr == visit[step] &&
                 read.addr != write.addr && read.data == expected;
            if (!ok)
              why = "step " + std::to_string(step) + " op " + std::to_string(j) + ": read of " +
                    std::to_string(read.addr) + " with the write of " +
                    std::to_string(write.addr) + ", next word " +
                    std::to_string(visit[step + 1]);
          }
          const ModelOp& op = element_ops[at++];
          if (ok && (op.concurrent || op.we != ops[j].write || op.addr != visit[step])) {
            ok = false;
            why = "step " + std::to_string(step) + " op " + std::to_string(j) + " out of order";
          }
        }
      }
    }
    if (!ctx.check(ok, "trial %d: order %d %s CPOL %d rows %d: %s", trial, order_field,
                   down ? "down" : "up", cpol, topo.row_bits, why.c_str()))
      break;

    // the cost does not change with CONC
    LaneCfg plain = cfg;
    plain.program[1] &= ~(3u << 20);
    const LaneResult plain_result = run_lane(plain, nullptr);
    bool same = plain_result.cost == result.cost;
    std::vector<ModelOp> rest;
    for (const ModelOp& op : result.ops)
      if (!op.concurrent) rest.push_back(op);
    same &= rest.size() == plain_result.ops.size();
    for (size_t k = 0; same && k < rest.size(); ++k)
      same = rest[k].offset == plain_result.ops[k].offset &&
             rest[k].addr == plain_result.ops[k].addr && rest[k].we == plain_result.ops[k].we &&
             rest[k].data == plain_result.ops[k].data;
    ctx.check(same, "trial %d: CONC changes the element's own ops or its cost", trial);

    // shapes A, B and D ignore CONC and CPOL
    for (Shape shape : {Shape::A, Shape::B, Shape::D}) {
      LaneCfg other = cfg;
      other.shape = shape;
      other.topo = plain_topo(shape, 2);
      LaneCfg other_plain = other;
      other_plain.program[1] &= ~(3u << 20);
      const LaneResult with = run_lane(other, nullptr);
      const LaneResult without = run_lane(other_plain, nullptr);
      bool equal = with.cost == without.cost && with.ops.size() == without.ops.size() &&
                   concurrent_count(with) == 0;
      for (size_t k = 0; equal && k < with.ops.size(); ++k)
        equal = with.ops[k].offset == without.ops[k].offset &&
                with.ops[k].addr == without.ops[k].addr && with.ops[k].we == without.ops[k].we &&
                with.ops[k].data == without.ops[k].data;
      ctx.check(equal, "trial %d: shape %s does not ignore CONC", trial, shape_name(shape));
    }
  }
}

SMB_TEST(model_concurrent_neighbours, CFG_BOTH) {
  // every order and direction of the two-port program's elements over the
  // full shape C array: the next word against section 9.2, and as a cell the
  // word-line (column-fast) or bit-line (row-fast) neighbour with TWIST clear
  const Topo topo = default_topo(Shape::C);
  const PassGeom pass = lane_passes(Shape::C, topo)[0];
  const MacroModel mem(Shape::C, topo, 3);
  const LaneResult result = run_lane(two_port_lane(Shape::C, topo), nullptr);
  const std::vector<uint32_t> program = two_port_program();

  for (int instr = 1; instr <= 8; ++instr) {
    const Instr element = decode_instr(program[instr]);
    const int order_field = static_cast<int>(element.order);
    const std::vector<uint32_t> visit = spec_visit_order(pass, order_field, element.down);
    std::vector<uint32_t> reads;
    std::vector<uint32_t> written;
    for (size_t k = 0; k + 1 < result.ops.size(); ++k)
      if (result.ops[k].concurrent && result.ops[k].instr == instr) {
        reads.push_back(result.ops[k].addr);
        written.push_back(result.ops[k + 1].addr);
      }
    const std::vector<uint32_t> expected(visit.begin() + 1, visit.end());
    const std::vector<uint32_t> expected_written(visit.begin(), visit.end() - 1);
    ctx.check(reads == expected && written == expected_written,
              "element %d: concurrent reads do not follow section 9.2", instr);

    // physical neighbours, both bit parities because bit 1 is mirrored
    int neighbours = 0;
    int wraps = 0;
    const int step = element.down ? -1 : 1;
    for (size_t k = 0; k < reads.size() && k < written.size(); ++k) {
      bool neighbour = true;
      for (int bit : {0, 1, 64, 127}) {
        const int wrow = mem.prow_of(written[k], false);
        const int rrow = mem.prow_of(reads[k], false);
        const int wcol = mem.pcol_of(written[k], bit);
        const int rcol = mem.pcol_of(reads[k], bit);
        if (element.order == AddrOrder::ColumnFast) {
          // next column position of the same row: pcol moves by one, away
          // from the write on even bits and mirrored on odd bits
          const int dir = (bit & 1) ? -step : step;
          neighbour &= rrow == wrow && rcol == wcol + dir;
        } else {
          neighbour &= rcol == wcol && rrow == wrow + step;
        }
      }
      if (neighbour)
        ++neighbours;
      else
        ++wraps;
    }
    // column-fast wraps at the end of each row, row-fast at the end of each column
    const int expected_wraps =
        element.order == AddrOrder::ColumnFast ? mem.rows() - 1 : mem.mux() - 1;
    ctx.check(wraps == expected_wraps &&
                  neighbours == static_cast<int>(pass.words) - 1 - expected_wraps,
              "element %d: %d neighbour pairs and %d wraps", instr, neighbours, wraps);
  }
}

SMB_TEST(model_two_port_fault_free, CFG_BOTH) {
  // a fault-free macro passes the two-port program for every background list
  std::mt19937_64 random(ctx.seed);
  for (int list = 0; list < 12; ++list) {
    const int backgrounds = 1 + list % kMaxBg;
    int kinds[kMaxBg];
    for (int k = 0; k < kMaxBg; ++k)
      kinds[k] = list < 5 ? list : static_cast<int>(random() % 5);
    for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
      Topo topo = shape == Shape::C ? default_topo(shape) : plain_topo(shape, 2);
      if (list % 3 == 1) {
        topo.scr_row = true;
        topo.scr_col = true;
      }
      if (list % 4 == 2) topo.twist = true;
      LaneCfg cfg = two_port_lane(shape, topo);
      cfg.bg_count = backgrounds;
      for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = kinds[k];
      cfg.seed = static_cast<uint32_t>(random());
      MacroModel mem(shape, topo, random());
      const LaneResult result = run_lane(cfg, &mem);
      ctx.check(result.fails.empty(), "list %d shape %s: %zu fails, first at addr %u", list,
                shape_name(shape), result.fails.size(),
                result.fails.empty() ? 0u : result.fails[0].addr);

      // the same program with the list's own backgrounds is fault-free as well,
      // because a concurrent read expects the next word's own background
      if (shape != Shape::C) continue;
      cfg.solid_only = false;
      cfg.program.insert(cfg.program.end() - 1, encode_loop());
      MacroModel again(shape, topo, random());
      const LaneResult own = run_lane(cfg, &again);
      ctx.check(own.fails.empty(), "list %d: %zu fails with the list's backgrounds", list,
                own.fails.size());
    }
  }
}

SMB_TEST(model_port_interaction_detect, CFG_BOTH) {
  // each port-interaction variant at a mid-array victim of shape C: the
  // two-port program catches it exactly once, at the victim, in the element
  // whose next word is the victim while it writes the aggressor; March C+
  // never pairs a read with a write and misses it
  const Topo topo = default_topo(Shape::C);
  const uint32_t victim = (60u << 2) | 1u;   // row 60, column 1
  const std::vector<uint32_t> program = two_port_program();
  int variants = 0;
  for (int bit : {6, 77}) {
    for (bool bit_line : {false, true}) {
      for (bool higher : {false, true}) {
        for (int value : {0, 1}) {
          ++variants;
          // the element whose pairs write the aggressor and read the victim:
          // down order writes the higher neighbour, mirrored odd bits swap
          // the word-line direction, and w1 (value 1) is the first of each pair
          const bool mirrored = !bit_line && (bit & 1) && topo.mirror;
          const bool down = higher != mirrored;
          const int element = (bit_line ? 5 : 1) + (down ? 2 : 0) + (value ? 0 : 1);

          MacroModel mem(Shape::C, topo, 100 + variants);
          const Fault fault = port_interaction_fault(mem, victim, bit, bit_line, higher, value);
          mem.add_fault(fault);
          LaneCfg cfg = two_port_lane(Shape::C, topo);
          cfg.bg_count = 3;
          cfg.bg_kind[0] = 1;
          cfg.bg_kind[1] = 2;
          cfg.bg_kind[2] = 3;
          const LaneResult result = run_lane(cfg, &mem);

          bool caught = result.fails.size() == 1;
          if (caught) {
            const ModelFail& fail = result.fails[0];
            const Instr instr = decode_instr(program[fail.instr]);
            Bits bits;
            bits.set(bit, true);
            caught = fail.addr == victim && fail.instr == element && fail.op == 1 &&
                     instr.write[fail.op] && fail.failing_bits == bits && fail.pass == 1 &&
                     fail.bg == 0 && !fail.spare_fail;
            // the fail is the concurrent read of the write in the same slot
            bool slot = false;
            for (size_t k = 0; k + 1 < result.ops.size(); ++k)
              slot |= result.ops[k].concurrent && result.ops[k].offset == fail.offset &&
                      result.ops[k].addr == victim && result.ops[k + 1].we &&
                      result.ops[k + 1].offset == fail.offset;
            caught &= slot;
          }
          ctx.check(caught,
                    "bit %d %s aggressor %s value %d: %zu fails, first instr %d op %d addr %u", bit,
                    bit_line ? "bit-line" : "word-line", higher ? "higher" : "lower", value,
                    result.fails.size(), result.fails.empty() ? -1 : result.fails[0].instr,
                    result.fails.empty() ? -1 : result.fails[0].op,
                    result.fails.empty() ? 0u : result.fails[0].addr);

          MacroModel fresh(Shape::C, topo, 100 + variants);
          fresh.add_fault(fault);
          LaneCfg march = march_lane(Shape::C, topo, 1);
          const LaneResult missed = run_lane(march, &fresh);
          ctx.check(missed.fails.empty(),
                    "bit %d %s aggressor %s value %d: March C+ fails %zu times", bit,
                    bit_line ? "bit-line" : "word-line", higher ? "higher" : "lower", value,
                    missed.fails.size());
        }
      }
    }
  }
  ctx.check(variants == 16, "%d variants", variants);
}

// ============================================================================
// Transparent test (section 22)
// ============================================================================
namespace {

LaneCfg transparent_lane(Shape shape, const Topo& topo, int backgrounds,
                         std::vector<uint32_t> program = transparent_march_cp_program()) {
  LaneCfg cfg;
  cfg.shape = shape;
  cfg.topo = topo;
  cfg.bg_count = backgrounds;
  cfg.program = std::move(program);
  cfg.transparent = true;
  return cfg;
}

Topo random_topo(Shape shape, std::mt19937_64& random, int max_rows) {
  Topo topo = plain_topo(shape, 1 + static_cast<int>(random() % max_rows));
  topo.twist = random() & 1;
  topo.mirror = random() & 1;
  topo.scr_row = random() & 1;
  topo.scr_col = random() & 1;
  return topo;
}

// cells that differ between two macros, spare rows and spare I/O included
uint64_t cells_changed(const MacroModel& a, const MacroModel& b) {
  uint64_t changed = 0;
  for (int row = 0; row < a.phys_rows(); ++row)
    for (int col = 0; col < a.phys_cols(); ++col) changed += a.cell(row, col) != b.cell(row, col);
  return changed;
}

// A program that keeps R1 to R3: every element starts with a read of the
// state, and the state is true again at LOOP and END.
std::vector<uint32_t> random_transparent_program(std::mt19937_64& random) {
  std::vector<uint32_t> words;
  const int elements = 1 + static_cast<int>(random() % 4);
  bool state = false;
  for (int e = 0; e < elements; ++e) {
    // a loop start must begin with the true state, as a taken LOOP does
    const bool mark = !state && random() % 2;
    std::vector<OpSpec> ops = {{false, state}};
    const int count = 1 + static_cast<int>(random() % kMaxOps);
    while (static_cast<int>(ops.size()) < count) {
      if (random() % 2) {
        state = random() & 1;
        ops.push_back({true, state});
      } else {
        ops.push_back({false, state});
      }
    }
    if (e + 1 == elements && state) {
      if (ops.size() == static_cast<size_t>(kMaxOps)) ops.pop_back();
      ops.push_back({true, false});
      state = false;
    }
    const AddrOrder order = static_cast<AddrOrder>(random() % 3);
    words.push_back(encode_element(order, random() & 1, ops, mark));
    if (random() % 4 == 0) words.push_back(encode_pause(1 + random() % 20));
    if (random() % 5 == 0) words.push_back(encode_wait());
  }
  if (random() % 3) words.push_back(encode_loop());
  words.push_back(encode_end());
  return words;
}

// P of section 22.2 bit by bit from the cell parities
Bits spec_pattern(Shape shape, const Topo& topo, const PassGeom& pass, uint32_t addr, int kind,
                  uint32_t lfsr) {
  Bits word;
  for (int bit = 0; bit < shape_macro_width(shape); ++bit) {
    const CellParity cell = cell_parity(topo, pass, addr, bit);
    int value = 0;
    switch (kind) {
      case 0: value = 1; break;
      case 1: value = cell.prow ^ cell.pcol; break;
      case 2: value = cell.prow; break;
      case 3: value = cell.pcol; break;
      default: value = static_cast<int>((lfsr >> (bit % 32)) & 1); break;
    }
    word.set(bit, value != 0);
  }
  return word;
}

std::string fail_text(const LaneResult& result) {
  return "signature " + Bits(result.signature).to_hex(64) + " predicted " +
         Bits(result.predicted).to_hex(64) + ", " + std::to_string(result.fails.size()) +
         " fails";
}

}  // namespace

SMB_TEST(model_transparent_encoding, CFG_BOTH) {
  // the encodings of the table in section 8.2
  const std::vector<uint32_t> expected_words = {0x1080002Cu, 0x00800006u, 0x0280002Cu,
                                                0x02800006u, 0x02000000u, 0x20000000u,
                                                0x80000000u};
  const std::vector<std::string> expected_text = {
      "up/col (r0,w1,r1) MARK", "up/col (r1,w0,r0)", "down/col (r0,w1,r1)",
      "down/col (r1,w0,r0)",    "down/col (r0)",     "LOOP",
      "END"};
  const std::vector<uint32_t> program = transparent_march_cp_program();
  ctx.check(program == expected_words, "transparent March C+ words differ from the table");
  int ops_per_word = 0;
  int bubbles = 0;
  for (size_t k = 0; k < program.size() && k < expected_text.size(); ++k) {
    const Instr instr = decode_instr(program[k]);
    ctx.check(instr_text(instr) == expected_text[k], "word %zu decodes as '%s'", k,
              instr_text(instr).c_str());
    if (instr.kind == InstrKind::Element) ops_per_word += instr.nops;
    bubbles += transparent_bubbles(instr);
  }
  ctx.check(ops_per_word == 13 && bubbles == 4, "%d ops per word and %d bubbles", ops_per_word,
            bubbles);
  ctx.check(transparent_bubbles(decode_instr(encode_element(
                AddrOrder::ColumnFast, false, parse_ops("r0,w1,w0,r0,r0,w1,r1,w0")))) == 3,
            "a write after a write takes no bubble");

  LaneCfg cfg = transparent_lane(Shape::C, plain_topo(Shape::C, 1), 2);
  ctx.check(fetch_exact(cfg), "built-in transparent program is exact");
}

SMB_TEST(model_transparent_cost, CFG_BOTH) {
  // section 22.6 worked by hand at full depth with one background
  const uint64_t full[3] = {212996, 53252, 13316};
  for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
    const LaneCfg cfg = transparent_lane(shape, default_topo(shape), 1);
    const uint64_t hand = full[static_cast<int>(shape)];
    ctx.check(lane_cost(cfg) == hand && run_lane(cfg, nullptr).cost == hand,
              "%s at full depth: walk %llu, expected %llu", shape_name(shape),
              static_cast<unsigned long long>(lane_cost(cfg)),
              static_cast<unsigned long long>(hand));
  }

  for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
    for (int row_bits : {1, 2, 4, shape_full_row_bits(shape)}) {
      for (int backgrounds : {1, 3, 8}) {
        LaneCfg cfg = transparent_lane(shape, plain_topo(shape, row_bits), backgrounds);
        for (int k = 0; k < backgrounds; ++k) cfg.bg_kind[k] = k % 5;
        const uint64_t words = 1ull << (row_bits + shape_full_col_bits(shape));
        const LaneResult result = run_lane(cfg, nullptr);
        const uint64_t closed = transparent_march_cp_closed_form(words, backgrounds);
        const uint64_t predict = static_cast<uint64_t>(backgrounds) * (9 * words + 1) + 1;
        ctx.check(result.cost == closed && lane_cost(cfg) == closed,
                  "%s rows %d bg %d: interpreter %llu, walk %llu, closed form %llu",
                  shape_name(shape), row_bits, backgrounds,
                  static_cast<unsigned long long>(result.cost),
                  static_cast<unsigned long long>(lane_cost(cfg)),
                  static_cast<unsigned long long>(closed));
        ctx.check(result.end_offset == closed - 1 && result.test_start == predict,
                  "%s rows %d bg %d: test pass from %llu, END in %llu", shape_name(shape),
                  row_bits, backgrounds, static_cast<unsigned long long>(result.test_start),
                  static_cast<unsigned long long>(result.end_offset));

        // 9 prediction reads, 13 test ops, main array only
        std::map<uint32_t, int> per_word;
        bool main_only = true;
        for (const ModelOp& op : result.ops) {
          ++per_word[op.addr];
          main_only &= !op.spare && op.pass == 1 && op.predict == (op.offset < predict);
        }
        bool counts = per_word.size() == words;
        for (const auto& entry : per_word) counts &= entry.second == 22 * backgrounds;
        ctx.check(counts && main_only, "%s rows %d bg %d: not 22 main ops per word and background",
                  shape_name(shape), row_bits, backgrounds);

        // every op inside its step
        size_t op = 0;
        bool inside = true;
        for (const ModelStep& step : result.steps)
          while (op < result.ops.size() && result.ops[op].offset < step.start + step.cost) {
            inside &= result.ops[op].offset >= step.start && result.ops[op].instr == step.instr;
            ++op;
          }
        ctx.check(inside && op == result.ops.size(), "%s: ops outside their steps",
                  shape_name(shape));
      }
    }
  }

  // hand-worked user program on eight words, two backgrounds, waits of 9 and 4:
  // prediction 2 x (24 + 1 + 1 + 16 + 1) + 1, test 2 x (56 + 5 + 16 + 1) + 9 + 4 + 1
  LaneCfg user = transparent_lane(
      Shape::C, plain_topo(Shape::C, 1), 2,
      {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1,r1,w0,r0")),
       encode_pause(5), encode_wait(),
       encode_element(AddrOrder::ColumnFast, true, parse_ops("r0,r0")), encode_loop(),
       encode_end()});
  user.wait_cycles = {9, 4};
  const LaneResult result = run_lane(user, nullptr);
  ctx.check(result.cost == 257 && lane_cost(user) == 257 && result.test_start == 87,
            "user program: cost %llu, walk %llu, test pass from %llu",
            static_cast<unsigned long long>(result.cost),
            static_cast<unsigned long long>(lane_cost(user)),
            static_cast<unsigned long long>(result.test_start));
  std::vector<uint64_t> costs;
  for (const ModelStep& step : result.steps) costs.push_back(step.cost);
  ctx.check(list_text64(costs) ==
                "24,1,1,16,1,24,1,1,16,1,1,56,5,9,16,1,56,5,4,16,1,1",
            "step costs %s", list_text64(costs).c_str());

  // shape D ignores TRANSPARENT
  LaneCfg rom = transparent_lane(Shape::D, plain_topo(Shape::D, 2), 2, rom_read_program());
  LaneCfg plain_rom = rom;
  plain_rom.transparent = false;
  const LaneResult with = run_lane(rom, nullptr);
  const LaneResult without = run_lane(plain_rom, nullptr);
  bool same = !with.transparent && with.cost == without.cost &&
              with.ops.size() == without.ops.size();
  for (size_t k = 0; same && k < with.ops.size(); ++k)
    same = with.ops[k].offset == without.ops[k].offset && with.ops[k].addr == without.ops[k].addr;
  ctx.check(same, "shape D does not ignore TRANSPARENT");
}

SMB_TEST(model_transparent_patterns, CFG_BOTH) {
  // the lane code of an inverted operation expands to P bit by bit; a true
  // operation sends zero
  std::mt19937_64 random(ctx.seed);
  for (int trial = 0; trial < 2000; ++trial) {
    const Shape shape = static_cast<Shape>(random() % 3);
    const Topo topo = random_topo(shape, random, shape_full_row_bits(shape));
    const PassGeom pass = lane_passes(shape, topo).back();
    const uint32_t addr = static_cast<uint32_t>(random() % pass.words);
    const int kind = static_cast<int>(random() % 5);
    const uint32_t lfsr = static_cast<uint32_t>(random());
    const Bits want = spec_pattern(shape, topo, pass, addr, kind, lfsr);
    const Bits seen = transparent_pattern(shape, topo, pass, addr, kind, lfsr);
    const LaneCode quiet = transparent_code(topo, pass, addr, kind, lfsr, false);
    if (!ctx.check(seen == want && !quiet.lfsr_sel && !quiet.x_even && !quiet.x_odd &&
                       expand_code(quiet, shape_macro_width(shape)) == Bits(),
                   "shape %s addr %u kind %d: pattern %s, expected %s", shape_name(shape), addr,
                   kind, seen.to_hex(shape_macro_width(shape)).c_str(),
                   want.to_hex(shape_macro_width(shape)).c_str()))
      break;
  }

  // solid complements every bit whatever the scramble
  const Topo topo_a = default_topo(Shape::A);
  const PassGeom main_a = lane_passes(Shape::A, topo_a).back();
  ctx.check(transparent_pattern(Shape::A, topo_a, main_a, 9, 0, 1) == Bits::ones(74),
            "solid pattern on shape A");

  // the signature steps once per 64 data bits, bits at W and above taken as
  // zero: worked by hand, step 0 loads word 0 and step 1 shifts bit 63 out
  Bits data;
  data.w[0] = 0x8000000000000001ull;
  data.w[1] = 0xF00FFull;
  data.w[2] = 0x10005ull;
  ctx.check(transparent_misr_step(0, data, 72) == 0xE6ull, "72-bit step");
  ctx.check(transparent_misr_step(0, data, 128) == 0xF00E6ull, "128-bit step");
  ctx.check(transparent_misr_step(0, data, 144) == 0x1E01C9ull, "144-bit step");
  ctx.check(transparent_misr_step(1ull << 63, Bits(), 64) == 0x1Bull, "feedback polynomial");
  Bits high;
  high.set(100, true);
  ctx.check(transparent_misr_step(0, high, 72) == 0, "bits at W and above are ignored");
}

SMB_TEST(model_transparent_sequence, CFG_BOTH) {
  // shape C with eight words (rows 0 and 1 of four columns), one solid
  // background: the ops of each word in cycle order, with '.' for a bubble
  const Topo topo = plain_topo(Shape::C, 1);
  LaneCfg cfg = transparent_lane(
      Shape::C, topo, 1,
      {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1,r1,w0,r0")),
       encode_element(AddrOrder::ColumnFast, true, parse_ops("r0,w1,w0,r0")), encode_end()});
  MacroModel mem(Shape::C, topo, 71);
  const MacroModel before = mem;
  const LaneResult result = run_lane(cfg, &mem);

  // prediction element 0 at 0..23, element 1 at 24..39, END 40; test from 41
  auto element_map = [&](bool predict, int instr) {
    std::string map;
    uint64_t first = 0;
    bool started = false;
    for (const ModelOp& op : result.ops) {
      if (op.predict != predict || op.instr != instr) continue;
      if (!started) first = op.offset;
      started = true;
      while (first + map.size() < op.offset) map += '.';
      map += op.we ? 'w' : 'r';
    }
    return map;
  };
  ctx.check(result.test_start == 41, "test pass from %llu",
            static_cast<unsigned long long>(result.test_start));
  const std::string predict0 = element_map(true, 0);
  const std::string predict1 = element_map(true, 1);
  const std::string test0 = element_map(false, 0);
  const std::string test1 = element_map(false, 1);
  std::string want0, want1;
  for (int k = 0; k < 8; ++k) {
    want0 += "r.wr.wr";
    want1 += "r.wwr";
  }
  ctx.check(predict0 == std::string(24, 'r') && predict1 == std::string(16, 'r'),
            "prediction elements: %s and %s", predict0.c_str(), predict1.c_str());
  ctx.check(test0 == want0, "test element 0: %s", test0.c_str());
  ctx.check(test1 == want1, "test element 1: %s", test1.c_str());

  // word by word: addresses, op indices, offsets and pin data
  const Bits ones = Bits::ones(128);
  bool ok = true;
  std::string why;
  for (const ModelOp& op : result.ops) {
    if (op.predict) {
      ok = op.data == Bits() && !op.we;
      if (!ok) why = "prediction op at " + std::to_string(op.offset);
    } else {
      const bool first = op.instr == 0;
      const uint64_t start = result.test_start + (first ? 0 : 56);
      const uint32_t step = static_cast<uint32_t>((op.offset - start) / (first ? 7 : 5));
      const uint32_t addr = first ? step : 7 - step;
      const Bits d = before.peek(addr, false);
      static const int kSlot0[] = {0, 2, 3, 5, 6};
      static const int kSlot1[] = {0, 2, 3, 4};
      const uint64_t slot = (op.offset - start) % (first ? 7 : 5);
      const Instr instr = decode_instr(cfg.program[op.instr]);
      const bool inverted = instr.invert[op.op];
      const Bits want = op.we ? (inverted ? d ^ ones : d) : (inverted ? ones : Bits());
      ok = op.addr == addr && static_cast<int>(slot) == (first ? kSlot0 : kSlot1)[op.op] &&
           op.data == want;
      if (!ok)
        why = "test op " + std::to_string(op.op) + " of instruction " + std::to_string(op.instr) +
              " at " + std::to_string(op.offset) + " addr " + std::to_string(op.addr);
    }
    if (!ok) break;
  }
  ctx.check(ok, "%s", why.c_str());
  ctx.check(result.fails.empty() && result.signature == result.predicted &&
                cells_changed(mem, before) == 0,
            "fault-free run: %s", fail_text(result).c_str());
}

SMB_TEST(model_transparent_fault_free, CFG_BOTH) {
  // every background list, random contents and topologies, the built-in and
  // random rule-keeping programs: signature == predicted and the contents
  // unchanged bit for bit
  std::mt19937_64 random(ctx.seed);
  int runs = 0;
  for (int list = 0; list < 16; ++list) {
    LaneCfg base;
    base.bg_count = list < 5 ? 1 : list == 5 ? 5 : 1 + static_cast<int>(random() % kMaxBg);
    for (int k = 0; k < kMaxBg; ++k)
      base.bg_kind[k] = list < 5 ? list : list == 5 ? k % 5 : static_cast<int>(random() % 5);
    base.seed = static_cast<uint32_t>(random());
    for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
      for (int variant = 0; variant < 2; ++variant) {
        LaneCfg cfg = base;
        cfg.shape = shape;
        cfg.topo = random_topo(shape, random, 3);
        cfg.transparent = true;
        cfg.program =
            variant == 0 ? transparent_march_cp_program() : random_transparent_program(random);
        for (int k = 0; k < 4; ++k) cfg.wait_cycles.push_back(1 + random() % 30);
        MacroModel mem(shape, cfg.topo, random());
        const MacroModel before = mem;
        const LaneResult result = run_lane(cfg, &mem);
        ++runs;

        // write data is d XOR the write's pattern, data bits only
        const PassGeom pass = lane_passes(shape, cfg.topo).back();
        const Bits data_mask = Bits::ones(shape_data_width(shape));
        size_t predict_reads = 0, test_reads = 0;
        bool writes_ok = true;
        uint32_t lfsr = lfsr_seed_value(cfg.seed);
        int bg = 0;
        for (const ModelOp& op : result.ops) {
          if (op.bg != bg) {
            lfsr = op.bg == 0 ? lfsr_seed_value(cfg.seed) : lfsr_step(lfsr);
            bg = op.bg;
          }
          if (op.predict) {
            writes_ok &= !op.we;
            ++predict_reads;
            continue;
          }
          if (!op.we) {
            ++test_reads;
            continue;
          }
          const bool inverted = decode_instr(cfg.program[op.instr]).invert[op.op];
          const Bits pattern =
              inverted ? spec_pattern(shape, cfg.topo, pass, op.addr, cfg.bg_kind[op.bg], lfsr)
                       : Bits();
          writes_ok &= op.data == ((before.peek(op.addr, false) ^ pattern) & data_mask);
        }
        const uint64_t changed = cells_changed(mem, before);
        if (!ctx.check(!result.rule_error && result.fails.empty() &&
                           result.signature == result.predicted && result.predicted != 0 &&
                           changed == 0 && writes_ok && predict_reads == test_reads &&
                           predict_reads > 0,
                       "list %d shape %s variant %d: %s, %llu cells changed, writes %s, reads "
                       "%zu and %zu, rule %d",
                       list, shape_name(shape), variant, fail_text(result).c_str(),
                       static_cast<unsigned long long>(changed), writes_ok ? "ok" : "wrong",
                       predict_reads, test_reads, result.rule))
          return;
      }
    }
  }
  ctx.note("%d fault-free transparent runs", runs);
}

SMB_TEST(model_transparent_rules, CFG_BOTH) {
  // each rule broken at a known instruction: the lane stops there, in the
  // prediction pass, before any write
  const AddrOrder col = AddrOrder::ColumnFast;
  struct Case {
    const char* name;
    std::vector<uint32_t> program;
    int rule;
    int instr;
    uint64_t words_before;    // prediction reads ahead of the break, in words
    uint64_t cycles_before;   // and other instructions
  };
  std::vector<uint32_t> past_end = {encode_element(col, false, parse_ops("r0,w1"))};
  for (int k = 1; k < kUcodeDepth; ++k) past_end.push_back(encode_element(col, false, parse_ops("r1")));
  const std::vector<Case> cases = {
      {"R1 first element", {encode_element(col, false, parse_ops("w0")), encode_end()}, 1, 0, 0, 0},
      {"R1 later element",
       {encode_element(col, false, parse_ops("r0")), encode_element(col, true, parse_ops("w1,r1")),
        encode_end()}, 1, 1, 1, 0},
      {"R2 inside an element", {encode_element(col, false, parse_ops("r0,w1,r0")), encode_end()},
       2, 0, 0, 0},
      {"R2 across elements",
       {encode_element(col, false, parse_ops("r0,w1")), encode_pause(40),
        encode_element(col, false, parse_ops("r0,w0")), encode_end()}, 2, 2, 1, 1},
      {"R3 at LOOP",
       {encode_element(col, false, parse_ops("r0,w1"), true), encode_wait(), encode_loop(),
        encode_end()}, 3, 2, 1, 1},
      {"R3 at END", {encode_element(col, false, parse_ops("r0,w1,r1")), encode_end()}, 3, 1, 2, 0},
      {"R3 past word 63", past_end, 3, -1, 64, 0},
  };

  std::mt19937_64 random(ctx.seed);
  for (const Case& test : cases) {
    for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
      const Topo topo = random_topo(shape, random, 2);
      const uint64_t words = 1ull << (topo.row_bits + topo.col_bits);
      LaneCfg cfg = transparent_lane(shape, topo, 2, test.program);
      cfg.bg_kind[1] = 4;
      MacroModel mem(shape, topo, random());
      const MacroModel before = mem;
      const LaneResult result = run_lane(cfg, &mem);
      const uint64_t at = test.words_before * words + test.cycles_before;
      bool reads_only = true;
      for (const ModelOp& op : result.ops) reads_only &= op.predict && !op.we && op.offset < at;
      ctx.check(result.rule_error && result.rule == test.rule && result.error_instr == test.instr &&
                    result.error_offset == at && result.end_offset == at && result.cost == at &&
                    reads_only && result.ops.size() == test.words_before * words &&
                    result.fails.empty() && !result.aborted && cells_changed(mem, before) == 0,
                "%s on shape %s: rule %d instr %d at %llu with %zu ops, expected rule %d instr %d "
                "at %llu",
                test.name, shape_name(shape), result.rule, result.error_instr,
                static_cast<unsigned long long>(result.error_offset), result.ops.size(), test.rule,
                test.instr, static_cast<unsigned long long>(at));
      ctx.check(lane_cost(cfg) == at, "%s on shape %s: walk stops at %llu", test.name,
                shape_name(shape), static_cast<unsigned long long>(lane_cost(cfg)));

      // frozen cycles ahead of the break delay it
      const LaneResult frozen = run_lane(cfg, nullptr, {0, 1, 2});
      ctx.check(frozen.rule_error && frozen.error_offset == at + 3,
                "%s on shape %s: break at %llu with three frozen cycles", test.name,
                shape_name(shape), static_cast<unsigned long long>(frozen.error_offset));
    }
  }

  // the ROM lane keeps no rules, and a standard lane ignores them
  LaneCfg rom = transparent_lane(Shape::D, plain_topo(Shape::D, 1), 1,
                                 {encode_element(col, false, parse_ops("w0")), encode_end()});
  ctx.check(!run_lane(rom, nullptr).rule_error, "shape D checked the rules");
  LaneCfg standard = transparent_lane(Shape::A, plain_topo(Shape::A, 1), 1,
                                      {encode_element(col, false, parse_ops("w0")), encode_end()});
  standard.transparent = false;
  ctx.check(!run_lane(standard, nullptr).rule_error, "a standard lane checked the rules");
}

SMB_TEST(model_transparent_faults, CFG_BOTH) {
  // with the solid background in the list a stuck cell, a stuck word and a
  // dead write port all give signature != predicted, as one fail at the END
  std::mt19937_64 random(ctx.seed);
  const int lists[3][3] = {{0, 0, 0}, {1, 0, 4}, {4, 2, 0}};
  const int counts[3] = {1, 2, 3};
  int caught = 0;
  for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
    for (int list = 0; list < 3; ++list) {
      for (int kind = 0; kind < 3; ++kind) {
        Topo topo = default_topo(shape);
        topo.row_bits = 2;
        LaneCfg cfg = transparent_lane(shape, topo, counts[list]);
        for (int k = 0; k < 3; ++k) cfg.bg_kind[k] = lists[list][k];
        cfg.seed = static_cast<uint32_t>(random());
        MacroModel mem(shape, topo, random());
        const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
        const uint32_t addr = static_cast<uint32_t>(random() % words);
        Fault fault;
        const char* name = "";
        if (kind == 0) {
          name = "stuck cell";
          const int bit = static_cast<int>(random() % shape_data_width(shape));
          fault = stuck_at_fault(mem, addr, false, bit, static_cast<int>(random() & 1));
        } else if (kind == 1) {
          name = "stuck word";
          fault.kind = Fault::StuckWord;
          fault.addr = addr;
          for (int w = 0; w < Bits::kWords; ++w) fault.word.w[w] = random();
          fault.word = fault.word.masked(shape_macro_width(shape));
        } else {
          name = "dead write";
          fault.kind = Fault::DeadWrite;
        }
        mem.add_fault(fault);
        const LaneResult result = run_lane(cfg, &mem);

        bool tag = result.fails.size() == 1;
        if (tag) {
          const ModelFail& fail = result.fails[0];
          tag = fail.offset == result.end_offset && result.end_offset + 1 == result.cost &&
                fail.dyn_offset() == result.end_offset + 3 &&
                fail.failing_bits == Bits(result.signature ^ result.predicted) &&
                fail.pass == 1 && fail.bg == 0 && fail.instr == 63 && fail.op == 7 &&
                fail.addr == (1u << shape_addr_width(shape)) - 1 && !fail.spare_fail &&
                result.inst_fail() && !result.spare_fail() && !ra_final_work(shape, result);
        }
        if (ctx.check(result.signature != result.predicted && tag,
                      "%s on shape %s, list %d: %s", name, shape_name(shape), list,
                      fail_text(result).c_str()))
          ++caught;
      }
    }
  }
  ctx.check(caught == 27, "%d of 27 faults caught", caught);

  // a checkerboard alone complements half of the cells, so a stuck cell with
  // P = 0 escapes, and the spare rows and spare I/O are not tested at all
  Topo topo = default_topo(Shape::A);
  topo.row_bits = 2;
  LaneCfg checker = transparent_lane(Shape::A, topo, 1);
  checker.bg_kind[0] = 1;
  const PassGeom pass = lane_passes(Shape::A, topo).back();
  for (int p : {0, 1}) {
    MacroModel mem(Shape::A, topo, 90 + p);
    uint32_t addr = 0;
    int bit = 0;
    for (uint32_t a = 0; a < pass.words; ++a)
      for (int b = 0; b < 72; ++b)
        if (spec_pattern(Shape::A, topo, pass, a, 1, 1).get(b) == (p != 0)) {
          addr = a;
          bit = b;
        }
    mem.add_fault(stuck_at_fault(mem, addr, false, bit, static_cast<int>(random() & 1)));
    const LaneResult result = run_lane(checker, &mem);
    ctx.check(result.fails.empty() == (p == 0), "checkerboard, stuck cell with P = %d: %s", p,
              fail_text(result).c_str());
  }
  for (bool spare_row : {true, false}) {
    MacroModel mem(Shape::A, topo, 95);
    Fault fault = stuck_at_fault(mem, spare_row ? 8 : 5, spare_row, spare_row ? 3 : 73, 0);
    fault.value = !mem.cell(fault.prow, fault.pcol);
    mem.add_fault(fault);
    const LaneResult result = run_lane(transparent_lane(Shape::A, topo, 1), &mem);
    ctx.check(result.fails.empty(), "stuck cell in a spare %s: %s", spare_row ? "row" : "I/O",
              fail_text(result).c_str());
  }
}

SMB_TEST(model_transparent_abort, CFG_BOTH) {
  // shape C on eight words, solid then checkerboard: prediction 0..146, test
  // pass from 147, its LOOPs at 283 and 420 and its END at 421
  const Topo topo = plain_topo(Shape::C, 1);
  LaneCfg cfg = transparent_lane(Shape::C, topo, 2);
  cfg.bg_kind[1] = 1;
  MacroModel fresh(Shape::C, topo, 33);
  Fault dead;
  dead.kind = Fault::DeadWrite;
  fresh.add_fault(dead);
  MacroModel nominal_mem = fresh;
  const LaneResult nominal = run_lane(cfg, &nominal_mem);
  ctx.check(nominal.test_start == 147 && nominal.cost == 422 && nominal.fails.size() == 1,
            "nominal run: test pass from %llu, cost %llu, %s",
            static_cast<unsigned long long>(nominal.test_start),
            static_cast<unsigned long long>(nominal.cost), fail_text(nominal).c_str());
  std::vector<uint64_t> loops;
  for (const ModelStep& step : nominal.steps)
    if (!step.predict && step.kind != InstrKind::Element) loops.push_back(step.start);
  ctx.check(list_text64(loops) == "283,420,421", "test LOOP, LOOP and END at %s",
            list_text64(loops).c_str());

  // the ops of an aborted run are the nominal ones before `limit`
  auto nominal_prefix = [&](const LaneResult& result, uint64_t limit) {
    size_t count = 0;
    while (count < nominal.ops.size() && nominal.ops[count].offset < limit) ++count;
    bool same = result.ops.size() == count;
    for (size_t k = 0; same && k < count; ++k)
      same = result.ops[k].offset == nominal.ops[k].offset &&
             result.ops[k].addr == nominal.ops[k].addr && result.ops[k].we == nominal.ops[k].we &&
             result.ops[k].data == nominal.ops[k].data;
    return same;
  };

  struct Case {
    uint64_t abort;
    uint64_t stop;
    bool at_once;
  };
  const std::vector<Case> cases = {{0, 0, true},       {10, 9, true},       {146, 145, true},
                                   {147, 283, false},  {152, 283, false},   {282, 283, false},
                                   {283, 283, false},  {284, 420, false},   {421, 421, false}};
  for (const Case& test : cases) {
    LaneCfg aborted = cfg;
    aborted.abort_offset = test.abort;
    MacroModel mem = fresh;
    MacroModel good(Shape::C, topo, 33);
    const MacroModel before = good;
    const LaneResult result = run_lane(aborted, &mem);
    const LaneResult good_result = run_lane(aborted, &good);
    const uint64_t limit = test.at_once ? test.abort : test.stop + 1;
    bool writes = false;
    for (const ModelOp& op : result.ops) writes |= op.we;
    ctx.check(result.aborted && result.stop_offset == test.stop && result.end_offset == test.stop &&
                  result.fails.empty() && nominal_prefix(result, limit) &&
                  writes == !test.at_once,
              "abort at %llu: stop %llu (expected %llu), %zu ops, %zu fails",
              static_cast<unsigned long long>(test.abort),
              static_cast<unsigned long long>(result.stop_offset),
              static_cast<unsigned long long>(test.stop), result.ops.size(), result.fails.size());
    ctx.check(cells_changed(good, before) == 0 && good_result.fails.empty() && good_result.aborted,
              "abort at %llu: contents not back to d at the stop",
              static_cast<unsigned long long>(test.abort));
  }
  LaneCfg late = cfg;
  late.abort_offset = 422;
  MacroModel late_mem = fresh;
  const LaneResult done = run_lane(late, &late_mem);
  ctx.check(!done.aborted && done.fails.size() == 1, "abort after the END: %s",
            fail_text(done).c_str());

  // After the abort PAUSE and WAIT take one cycle, and one under way ends at
  // the abort. Prediction 0..70; test element 0 at 71..102, PAUSE 103..152,
  // element 1 at 153..184, WAIT 185..214, LOOP 215.
  LaneCfg idle = transparent_lane(
      Shape::C, topo, 2,
      {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,w1,r1"), true),
       encode_pause(50), encode_element(AddrOrder::ColumnFast, false, parse_ops("r1,w0,r0")),
       encode_wait(), encode_loop(), encode_end()});
  idle.wait_cycles = {30, 30};
  const LaneResult idle_nominal = run_lane(idle, nullptr);
  ctx.check(idle_nominal.test_start == 71 && idle_nominal.cost == 362,
            "PAUSE and WAIT program: test from %llu, cost %llu",
            static_cast<unsigned long long>(idle_nominal.test_start),
            static_cast<unsigned long long>(idle_nominal.cost));
  auto test_costs = [](const LaneResult& result) {
    std::vector<uint64_t> costs;
    for (const ModelStep& step : result.steps)
      if (!step.predict) costs.push_back(step.cost);
    return costs;
  };
  const std::vector<std::pair<uint64_t, std::string>> idle_cases = {
      {80, "32,1,32,1,1"}, {113, "32,10,32,1,1"}, {160, "32,50,32,1,1"}, {190, "32,50,32,5,1"}};
  for (const auto& test : idle_cases) {
    LaneCfg aborted = idle;
    aborted.abort_offset = test.first;
    MacroModel mem(Shape::C, topo, 35);
    const MacroModel before = mem;
    const LaneResult result = run_lane(aborted, &mem);
    const std::string seen = list_text64(test_costs(result));
    ctx.check(result.aborted && seen == test.second && cells_changed(mem, before) == 0 &&
                  result.stop_offset == result.steps.back().start &&
                  result.steps.back().kind == InstrKind::Loop,
              "abort at %llu: test step costs %s, expected %s",
              static_cast<unsigned long long>(test.first), seen.c_str(), test.second.c_str());
  }

  // frozen cycles after the abort delay the restore point
  LaneCfg frozen_cfg = cfg;
  frozen_cfg.abort_offset = 152;
  const LaneResult frozen = run_lane(frozen_cfg, nullptr, {200, 201, 202, 203});
  ctx.check(frozen.aborted && frozen.stop_offset == 287, "frozen restore point at %llu",
            static_cast<unsigned long long>(frozen.stop_offset));

  // a standard lane stops at once
  LaneCfg standard = march_lane(Shape::C, topo, 1);
  standard.abort_offset = 20;
  MacroModel standard_mem(Shape::C, topo, 37);
  const LaneResult cut = run_lane(standard, &standard_mem);
  bool before_abort = !cut.ops.empty();
  for (const ModelOp& op : cut.ops) before_abort &= op.offset < 20;
  ctx.check(cut.aborted && before_abort && cut.ops.back().offset == 19 && cut.stop_offset == 19,
            "standard lane aborted at 20: %zu ops, stop %llu", cut.ops.size(),
            static_cast<unsigned long long>(cut.stop_offset));
}

// ============================================================================
// Timing-margin sweep
// ============================================================================
namespace {

uint64_t as_ull(uint64_t value) { return value; }

// the lane programs the sweep checks run on: March C+ with two backgrounds,
// the two-port program, the ROM read and a user program with a leading PAUSE
std::vector<LaneCfg> sweep_lanes(Shape shape, const Topo& topo) {
  std::vector<LaneCfg> lanes;
  LaneCfg march = march_lane(shape, topo, 2);
  march.bg_kind[1] = 1;
  lanes.push_back(march);
  LaneCfg two_port;
  two_port.shape = shape;
  two_port.topo = topo;
  two_port.program = two_port_program();
  two_port.solid_only = true;
  lanes.push_back(two_port);
  LaneCfg rom = march_lane(shape, topo, 1);
  rom.program = rom_read_program();
  lanes.push_back(rom);
  LaneCfg user = march_lane(shape, topo, 2);
  user.program = {encode_pause(5), encode_element(AddrOrder::RowFast, false, parse_ops("w1"), true),
                  encode_element(AddrOrder::ColumnFast, true, parse_ops("r1,w0")), encode_loop(),
                  encode_end()};
  lanes.push_back(user);
  return lanes;
}

LaneCfg with_sweep(LaneCfg cfg, int mask, uint32_t table, int gap) {
  cfg.margin = mask;
  cfg.margin_table = table;
  cfg.margin_gap = gap;
  return cfg;
}

bool same_op(const ModelOp& a, const ModelOp& b, uint64_t shift) {
  return a.offset == b.offset + shift && a.we == b.we && a.spare == b.spare && a.addr == b.addr &&
         a.data == b.data && a.pass == b.pass && a.bg == b.bg && a.instr == b.instr &&
         a.op == b.op && a.concurrent == b.concurrent;
}

bool same_fail(const ModelFail& a, const ModelFail& b, uint64_t shift) {
  return a.offset == b.offset + shift && a.failing_bits == b.failing_bits &&
         a.spare_fail == b.spare_fail && a.pass == b.pass && a.bg == b.bg &&
         a.instr == b.instr && a.op == b.op && a.addr == b.addr;
}

// steps of a sweep whose fails are not empty, as a mask
unsigned failing_steps(const LaneResult& result) { return result.margin_fail(); }

// A margin fault's threshold that fails exactly one step of `cfg`, found by
// trying every level, or -1. The model decides, so the test does not depend on
// which side of the threshold is the weak one.
int single_step_threshold(const LaneCfg& cfg, const MacroModel& fresh, Fault fault) {
  for (int value = 0; value <= 3; ++value) {
    fault.threshold = value;
    MacroModel mem = fresh;
    mem.add_fault(fault);
    const unsigned steps = failing_steps(run_lane(cfg, &mem));
    if (steps != 0 && (steps & (steps - 1)) == 0) return value;
  }
  return -1;
}

int lowest_bit(unsigned mask) {
  int bit = 0;
  while (mask && !((mask >> bit) & 1u)) ++bit;
  return bit;
}

}  // namespace

SMB_TEST(model_margin_cycle_formula, CFG_BOTH) {
  // the worked example of the count: e = s + 28,688, done in s + 28,696
  LaneCfg example = march_lane(Shape::C, default_topo(Shape::C), 1);
  ctx.check(lane_cost(example) == 7170, "March C+ on shape C costs %llu",
            as_ull(lane_cost(example)));
  example = with_sweep(example, 0xF, 0x4321, 4);
  const LaneResult example_run = run_lane(example, nullptr);
  ctx.check(example_run.end_offset == 28688 && example_run.cost == 28689 &&
                lane_cost(example) == 28689,
            "MARGIN 1111 with G 4: END at s + %llu, cost %llu, walk %llu",
            as_ull(example_run.end_offset), as_ull(example_run.cost), as_ull(lane_cost(example)));

  const uint32_t table = 0xB7E2;
  for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
    for (const LaneCfg& plain_cfg : sweep_lanes(shape, plain_topo(shape, 1))) {
      const LaneResult plain = run_lane(plain_cfg, nullptr);
      const uint64_t run_cost = plain.cost;
      for (int mask : {0x1, 0x2, 0x5, 0xA, 0xE, 0xF}) {
        for (int gap = 1; gap <= 4; ++gap) {
          const LaneCfg cfg = with_sweep(plain_cfg, mask, table, gap);
          const LaneResult swept = run_lane(cfg, nullptr);
          const std::vector<int> steps = margin_steps(mask);
          const uint64_t count = steps.size();
          const uint64_t pitch = run_cost + gap - 1;
          const uint64_t formula = count * run_cost + (count - 1) * (gap - 1);
          const std::string where = std::string(shape_name(shape)) + " program " +
                                    instr_text(decode_instr(plain_cfg.program[0])) + " mask " +
                                    std::to_string(mask) + " G " + std::to_string(gap);
          if (!ctx.check(swept.cost == formula && margin_sweep_cost(run_cost, mask, gap) == formula &&
                             lane_cost(cfg) == formula && swept.end_offset == formula - 1,
                         "%s: cost %llu, walk %llu, END %llu, formula %llu", where.c_str(),
                         as_ull(swept.cost), as_ull(lane_cost(cfg)), as_ull(swept.end_offset),
                         as_ull(formula)))
            continue;

          // one span per step in ascending order, each a plain run moved on
          bool spans = swept.spans.size() == count;
          for (size_t j = 0; spans && j < count; ++j) {
            const MarginSpan& span = swept.spans[j];
            spans = span.step == steps[j] && span.setting == margin_setting(table, steps[j]) &&
                    span.start == j * pitch && span.end == j * pitch + run_cost - 1 && span.ended;
          }
          ctx.check(spans, "%s: spans differ from the step pitch %llu", where.c_str(),
                    as_ull(pitch));

          bool ops = swept.ops.size() == count * plain.ops.size();
          for (size_t k = 0; ops && k < swept.ops.size(); ++k) {
            const size_t j = k / plain.ops.size();
            ops = same_op(swept.ops[k], plain.ops[k % plain.ops.size()], j * pitch) &&
                  swept.ops[k].step == steps[j];
          }
          ctx.check(ops, "%s: ops are not the plain ops moved by the pitch and tagged",
                    where.c_str());

          // the switching END holds G cycles, every other instruction its own cost
          bool costs = swept.steps.size() == count * plain.steps.size();
          for (size_t k = 0; costs && k < swept.steps.size(); ++k) {
            const size_t j = k / plain.steps.size();
            const ModelStep& want = plain.steps[k % plain.steps.size()];
            const ModelStep& seen = swept.steps[k];
            const bool switching = want.kind == InstrKind::End && want.pass == 1 && j + 1 < count;
            costs = seen.start == want.start + j * pitch && seen.instr == want.instr &&
                    seen.step == steps[j] &&
                    seen.cost == (switching ? static_cast<uint64_t>(gap) : want.cost);
          }
          ctx.check(costs, "%s: instruction starts or costs differ", where.c_str());

          // the first op of the next step is G cycles plus the
          // program's own lead after the END that changed the pins
          const uint64_t lead = plain.ops.front().offset;
          for (size_t j = 0; j + 1 < count && ops; ++j) {
            const ModelOp& next = swept.ops[(j + 1) * plain.ops.size()];
            ctx.check(next.offset - swept.spans[j].end == static_cast<uint64_t>(gap) + lead,
                      "%s: first op of step %d %llu cycles after the change", where.c_str(),
                      steps[j + 1], as_ull(next.offset - swept.spans[j].end));
          }
        }
      }
    }
  }

  // frozen cycles in a step gap delay the next step, and a program that
  // starts with a PAUSE keeps G + c idle cycles after the change
  LaneCfg user = sweep_lanes(Shape::C, plain_topo(Shape::C, 1)).back();
  const uint64_t run_cost = lane_cost(user);
  user = with_sweep(user, 0x3, 0x0051, 3);
  const LaneResult open = run_lane(user, nullptr);
  const uint64_t change = open.spans[0].end;
  const LaneResult frozen = run_lane(user, nullptr, {change + 1, change + 2});
  ctx.check(open.spans[1].start == run_cost + 2 && frozen.spans[1].start == run_cost + 4 &&
                frozen.end_offset == open.end_offset + 2 && frozen.cost == open.cost,
            "gap freeze: step 1 from %llu (open %llu), END %llu (open %llu)",
            as_ull(frozen.spans[1].start), as_ull(open.spans[1].start),
            as_ull(frozen.end_offset), as_ull(open.end_offset));
  size_t first_of_step = 0;
  while (first_of_step < open.ops.size() && open.ops[first_of_step].step != 1) ++first_of_step;
  ctx.check(first_of_step < open.ops.size() &&
                open.ops[first_of_step].offset - change == 3 + 5,
            "leading PAUSE 5 with G 3: first op %llu cycles after the change",
            as_ull(open.ops[first_of_step].offset - change));

  // MARGIN zero is the run of a group without a sweep, whatever the table and gap
  for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
    const Topo topo = plain_topo(shape, 2);
    MacroModel fresh(shape, topo, 91);
    if (shape != Shape::D) fresh.add_fault(stuck_at_fault(fresh, 5, false, 1, 0));
    for (const LaneCfg& cfg : sweep_lanes(shape, topo)) {
      MacroModel plain_mem = fresh;
      MacroModel zero_mem = fresh;
      const LaneResult plain = run_lane(cfg, &plain_mem, {7, 30});
      LaneCfg zero = with_sweep(cfg, 0, 0xFFFF, 0);
      zero.sig_check = true;
      zero.exp_sig = 1;
      const LaneResult swept = run_lane(zero, &zero_mem, {7, 30});
      bool same = plain.ops.size() == swept.ops.size() && plain.fails.size() == swept.fails.size() &&
                  plain.steps.size() == swept.steps.size() && plain.cost == swept.cost &&
                  plain.end_offset == swept.end_offset && swept.spans.size() == 1 &&
                  swept.spans[0].setting == -1 && swept.spans[0].step == 0;
      for (size_t k = 0; same && k < plain.ops.size(); ++k)
        same = same_op(swept.ops[k], plain.ops[k], 0) && swept.ops[k].step == 0;
      for (size_t k = 0; same && k < plain.fails.size(); ++k)
        same = same_fail(swept.fails[k], plain.fails[k], 0) && swept.fails[k].step == 0;
      for (size_t k = 0; same && k < plain.steps.size(); ++k)
        same = swept.steps[k].start == plain.steps[k].start &&
               swept.steps[k].cost == plain.steps[k].cost;
      ctx.check(same && (shape == Shape::D || !plain.fails.empty()) &&
                    swept.margin_fail() == (plain.fails.empty() ? 0u : 1u),
                "%s %s: MARGIN zero differs from a plain run", shape_name(shape),
                instr_text(decode_instr(cfg.program[0])).c_str());
    }
  }
}

SMB_TEST(model_margin_step_tags, CFG_BOTH) {
  // a stuck cell fails in every step, as the plain run does, tagged with the step
  const Topo topo_c = plain_topo(Shape::C, 1);
  MacroModel stuck_fresh(Shape::C, topo_c, 41);
  stuck_fresh.add_fault(stuck_at_fault(stuck_fresh, 3, false, 7, 1));
  const LaneCfg plain_cfg = march_lane(Shape::C, topo_c, 1);
  MacroModel plain_mem = stuck_fresh;
  const LaneResult plain = run_lane(plain_cfg, &plain_mem);
  MacroModel swept_mem = stuck_fresh;
  const LaneResult swept = run_lane(with_sweep(plain_cfg, 0xB, 0x1234, 2), &swept_mem);
  const uint64_t pitch = plain.cost + 1;
  bool tagged = !plain.fails.empty() && swept.fails.size() == 3 * plain.fails.size();
  const int order[3] = {0, 1, 3};
  for (size_t k = 0; tagged && k < swept.fails.size(); ++k) {
    const size_t j = k / plain.fails.size();
    tagged = same_fail(swept.fails[k], plain.fails[k % plain.fails.size()], j * pitch) &&
             swept.fails[k].step == order[j];
  }
  ctx.check(tagged && swept.margin_fail() == 0xB,
            "stuck cell under MARGIN 1011: %zu fails (plain %zu), MARGIN_FAIL 0x%x", swept.fails.size(),
            plain.fails.size(), swept.margin_fail());
  bool op_tags = true;
  for (const ModelOp& op : swept.ops)
    op_tags &= op.step == order[std::min<uint64_t>(op.offset / pitch, 2)];
  for (const ModelStep& step : swept.steps)
    op_tags &= step.step == order[std::min<uint64_t>(step.start / pitch, 2)];
  ctx.check(op_tags, "op or instruction tags do not follow the step of their cycle");

  // A read margin fault on shape A and a write margin fault on shape B, with
  // one level per step. The threshold that fails one step fails it alone,
  // and nowhere else the plain run of the same setting would not.
  struct Weak {
    Shape shape;
    Fault::Kind kind;
    uint32_t table;
    bool spare;
  };
  const std::vector<Weak> weak = {{Shape::A, Fault::MarginRead, 0x3210, false},
                                  {Shape::B, Fault::MarginWrite, 0xC840, false},
                                  {Shape::C, Fault::MarginRead, 0x3210, false},
                                  {Shape::A, Fault::MarginRead, 0x3210, true},
                                  {Shape::B, Fault::MarginWrite, 0xC840, true}};
  for (const Weak& test : weak) {
    const Topo topo = plain_topo(test.shape, 2);
    MacroModel fresh(test.shape, topo, 43);
    const LaneCfg cfg = with_sweep(march_lane(test.shape, topo, 1), 0xF, test.table, 3);
    const uint32_t addr = test.spare ? 2 : 6;
    Fault fault = test.kind == Fault::MarginRead ? margin_read_fault(fresh, addr, test.spare, 4, 0)
                                                 : margin_write_fault(fresh, addr, test.spare, 4, 0);
    const int threshold = single_step_threshold(cfg, fresh, fault);
    const char* kind = test.kind == Fault::MarginRead ? "read" : "write";
    if (!ctx.check(threshold >= 0, "%s margin fault on shape %s%s: no threshold fails one step",
                   kind, shape_name(test.shape), test.spare ? " spare row" : ""))
      continue;
    fault.threshold = threshold;
    MacroModel mem = fresh;
    mem.add_fault(fault);
    const LaneResult result = run_lane(cfg, &mem);
    const int step = lowest_bit(result.margin_fail());

    // the same fault under a lone step at that setting fails, and under the
    // setting of another step it does not
    for (int other = 0; other < kMarginSteps; ++other) {
      MacroModel lone = fresh;
      lone.add_fault(fault);
      const LaneResult single = run_lane(with_sweep(cfg, 1 << other, test.table, 3), &lone);
      ctx.check(single.fails.empty() == (other != step),
                "%s margin fault on shape %s: MARGIN %x alone gives %zu fails", kind,
                shape_name(test.shape), 1 << other, single.fails.size());
    }
    bool own_step = true;
    for (const ModelFail& fail : result.fails)
      own_step &= fail.step == step && fail.spare_fail == test.spare && fail.pass == (test.spare ? 0 : 1);
    ctx.check(own_step, "%s margin fault on shape %s: fails outside step %d or of the wrong class",
              kind, shape_name(test.shape), step);
  }

  // records carry the step in beat 2 bits 53:52, and place_fails keeps it
  for (int step = 0; step < kMarginSteps; ++step) {
    LogRecord record;
    record.inst = 9;
    record.ctrl = 2;
    record.step = step;
    record.addr = 0x123;
    record.bits = Bits::ones(146);
    const RecordBeats beats = record_beats(record);
    const LogRecord back = decode_beats(beats);
    ctx.check(((beats[2] >> 52) & 3u) == static_cast<uint64_t>(step) && (beats[2] >> 54) == 0 &&
                  (beats[2] & ((1ull << 52) - 1)) == (1ull << 52) - 1 && back.step == step &&
                  back.bits == record.bits,
              "step %d record beat 2 %016llx", step, as_ull(beats[2]));
  }
  std::vector<uint64_t> cycles;
  for (const ModelOp& op : swept.ops) cycles.push_back(1000 + op.offset);
  std::vector<LogRecord> records;
  std::string why;
  ctx.check(place_fails(6, 1, Shape::C, swept, cycles, records, &why) &&
                records.size() == swept.fails.size(),
            "place_fails: %s", why.c_str());
  bool placed = true;
  for (size_t k = 0; placed && k < records.size(); ++k)
    placed = records[k].step == swept.fails[k].step &&
             records[k].read_cycle == 1000 + swept.fails[k].offset;
  ctx.check(placed, "placed records lose the step or the cycle");
}

SMB_TEST(model_margin_rom_misr, CFG_BOTH) {
  const Topo topo = plain_topo(Shape::D, 1);
  const uint64_t seed = 47;
  const MacroModel fresh(Shape::D, topo, seed);
  LaneCfg plain_cfg = march_lane(Shape::D, topo, 1);
  plain_cfg.program = rom_read_program();
  const LaneResult plain = run_lane(plain_cfg, nullptr);
  const uint64_t golden = rom_expected_signature(plain, seed);

  // fault-free: every step reads the golden signature and compares clean
  LaneCfg cfg = with_sweep(plain_cfg, 0x7, 0x0321, 2);
  cfg.sig_check = true;
  cfg.exp_sig = golden;
  MacroModel clean_mem = fresh;
  const LaneResult clean = run_lane(cfg, &clean_mem);
  bool golden_steps = clean.spans.size() == 3;
  for (const MarginSpan& span : clean.spans) golden_steps &= span.signature == golden;
  ctx.check(golden_steps && clean.fails.empty(), "fault-free sweep: %zu spans, %zu fails",
            clean.spans.size(), clean.fails.size());

  // a read margin fault on one word fails the signature of one step only
  Fault weak = margin_read_fault(fresh, 5, false, 9, 0);
  const int threshold = single_step_threshold(cfg, fresh, weak);
  if (ctx.check(threshold >= 0, "no threshold fails one ROM step")) {
    weak.threshold = threshold;
    MacroModel mem = fresh;
    mem.add_fault(weak);
    const LaneResult result = run_lane(cfg, &mem);
    const int step = lowest_bit(result.margin_fail());
    const MarginSpan* bad = nullptr;
    bool others_golden = true;
    for (const MarginSpan& span : result.spans) {
      if (span.step == step)
        bad = &span;
      else
        others_golden &= span.signature == golden;
    }
    // the bad step's MISR over its own reads, from a lone run at its setting
    MacroModel lone = fresh;
    lone.add_fault(weak);
    LaneCfg lone_cfg = with_sweep(plain_cfg, 1 << step, cfg.margin_table, 2);
    const LaneResult single = run_lane(lone_cfg, &lone);
    if (ctx.check(bad && result.fails.size() == 1 && others_golden,
                  "ROM margin fault: %zu fails, other steps golden %d", result.fails.size(),
                  others_golden)) {
      const ModelFail& fail = result.fails[0];
      ctx.check(fail.step == step && fail.offset == bad->end + 1 &&
                    fail.dyn_offset() == bad->end + kSigDynDelay &&
                    fail.failing_bits == Bits(bad->signature ^ golden) &&
                    bad->signature == single.spans[0].signature && bad->signature != golden &&
                    fail.instr == kSigInstr && fail.op == kSigOp && fail.addr == kSigAddr &&
                    fail.pass == 1 && fail.bg == 0 && !fail.spare_fail,
                "signature fail: step %d offset %llu, END of the step %llu", fail.step,
                as_ull(fail.offset), as_ull(bad->end));

      // its record holds the step and the fixed tag
      std::vector<uint64_t> cycles;
      for (const ModelOp& op : result.ops) cycles.push_back(500 + op.offset);
      std::vector<LogRecord> records;
      std::string why;
      const bool placed = place_fails(8, 3, Shape::D, result, cycles, records, &why);
      const LogRecord want = signature_record(8, 3, bad->signature, golden, 500 + bad->end, step);
      ctx.check(placed && records.size() == 1 && record_beats(records[0]) == record_beats(want) &&
                    records[0].cycle == want.cycle,
                "signature record: %s", placed ? record_text(records[0]).c_str() : why.c_str());
    }
  }

  // without a sweep the compare stays with the group's end
  MacroModel stuck = fresh;
  stuck.add_fault(stuck_pin_fault(stuck, 2, 0, static_cast<int>(~MacroModel::rom_word(seed, 2) & 1)));
  LaneCfg no_sweep = plain_cfg;
  no_sweep.sig_check = true;
  no_sweep.exp_sig = golden;
  MacroModel stuck_plain = stuck;
  const LaneResult alone = run_lane(no_sweep, &stuck_plain);
  MacroModel stuck_copy = stuck;
  const uint64_t whole = misr_signature(rom_reads(alone, stuck_copy, {}, 0));
  ctx.check(alone.fails.empty() && alone.spans.size() == 1 && alone.spans[0].signature == whole &&
                whole != golden,
            "ROM without a sweep: %zu fails, signature %016llx", alone.fails.size(),
            as_ull(alone.spans[0].signature));

  // an abort skips the compare of the step it interrupts, and March C+ on
  // the ROM lane drops its writes and keeps the reads of each step
  LaneCfg march = with_sweep(march_lane(Shape::D, topo, 1), 0xF, 0, 1);
  const uint64_t march_golden = rom_expected_signature(run_lane(march_lane(Shape::D, topo, 1), nullptr), seed);
  march.sig_check = true;
  march.exp_sig = march_golden;
  const uint64_t march_cost = lane_cost(march_lane(Shape::D, topo, 1));
  for (uint64_t abort : {march_cost - 1, march_cost, 2 * march_cost + 5}) {
    march.abort_offset = abort;
    MacroModel mem = stuck;
    const LaneResult cut = run_lane(march, &mem);
    size_t ended = 0;
    for (const MarginSpan& span : cut.spans) ended += span.ended ? 1 : 0;
    const size_t want_ended = abort / march_cost;
    bool steps = cut.fails.size() == want_ended && cut.aborted;
    for (size_t k = 0; steps && k < cut.fails.size(); ++k) steps = cut.fails[k].step == static_cast<int>(k);
    ctx.check(steps && ended == want_ended,
              "abort at %llu: %zu signature fails, %zu steps ended, %zu expected", as_ull(abort),
              cut.fails.size(), ended, want_ended);
  }
  MacroModel fault_free = fresh;
  march.abort_offset = UINT64_MAX;
  const LaneResult full = run_lane(march, &fault_free);
  bool march_steps = full.spans.size() == 4 && full.fails.empty();
  for (const MarginSpan& span : full.spans) march_steps &= span.signature == march_golden;
  ctx.check(march_steps, "March C+ on the ROM lane: %zu spans, %zu fails", full.spans.size(),
            full.fails.size());
}
