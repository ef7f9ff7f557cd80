// ============================================================================
// tests_model.cpp : reference model checks against hand-worked cases
// ============================================================================
#include <algorithm>
#include <cstdint>
#include <map>
#include <random>
#include <tuple>
#include <vector>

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
  Fault fault;
  fault.kind = Fault::StuckAt;
  fault.prow = mem.prow_of(0, false);
  fault.pcol = mem.pcol_of(0, 0);
  fault.value = 1;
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
  Fault spare_fault;
  spare_fault.kind = Fault::StuckAt;
  spare_fault.prow = spare_mem.prow_of(8, true);
  spare_fault.pcol = spare_mem.pcol_of(8, 5);
  spare_fault.value = 1;
  spare_mem.add_fault(spare_fault);
  const LaneResult spare = run_lane(march_lane(Shape::A, topo_a, 1), &spare_mem);
  bool spare_pass_only = !spare.fails.empty();
  for (const ModelFail& fail : spare.fails) spare_pass_only &= fail.pass == 0 && fail.addr == 8;
  ctx.check(spare_pass_only && spare.spare_fail() && !spare.inst_fail(), "spare row fault class");
  ctx.check(spare_fault.prow == 4 + 1, "spare row 1 is physical row ROWS+1");

  // a stuck spare I/O cell in the main array gives a spare fail
  MacroModel io_mem(Shape::A, topo_a, 13);
  Fault io_fault;
  io_fault.kind = Fault::StuckAt;
  io_fault.prow = io_mem.prow_of(5, false);
  io_fault.pcol = io_mem.pcol_of(5, 73);
  io_fault.value = 0;
  io_mem.add_fault(io_fault);
  const LaneResult io = run_lane(march_lane(Shape::A, topo_a, 1), &io_mem);
  ctx.check(!io.fails.empty() && io.spare_fail() && !io.inst_fail(), "spare I/O fault class");

  // the ROM lane never compares
  MacroModel rom(Shape::D, plain_topo(Shape::D, 1), 14);
  const LaneResult rom_run = run_lane(march_lane(Shape::D, plain_topo(Shape::D, 1), 1), &rom);
  ctx.check(rom_run.fails.empty(), "ROM lane reported a fail");
}
