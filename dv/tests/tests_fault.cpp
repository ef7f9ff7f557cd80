// ============================================================================
// tests_fault.cpp : fault-by-fault agreement with the March model
// ============================================================================
#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "march_util.h"

namespace {

// ============================================================================
// Fault catalog
// ============================================================================
struct CatalogCase {
  std::string name;
  Fault fault;
  bool must_fail_main  = false;     // the model must report INST_FAIL
  bool must_fail_spare = false;     // the model must report SPARE_FAIL only
  bool must_fail_any   = false;
};

struct Cell {
  int prow;
  int pcol;
};

Cell cell_of(const MacroModel& mem, uint32_t addr, bool spare, int bit) {
  return {mem.prow_of(addr, spare), mem.pcol_of(addr, bit)};
}

// neighbour in the same physical row and I/O block, so a different word
Cell row_neighbour(const MacroModel& mem, const Cell& cell) {
  const int mux = mem.mux();
  const int next = cell.pcol + 1;
  if (next % mux != 0) return {cell.prow, next};
  return {cell.prow, cell.pcol - 1};
}

// the other row of the physical row pair, which the pass also covers
Cell pair_neighbour(const MacroModel& mem, const Cell& cell) {
  if (cell.prow >= mem.rows() && mem.spare_rows() < 2) return row_neighbour(mem, cell);
  return {cell.prow ^ 1, cell.pcol};
}

Fault two_cell(Fault::Kind kind, const Cell& victim, const Cell& aggressor) {
  Fault fault;
  fault.kind = kind;
  fault.prow = victim.prow;
  fault.pcol = victim.pcol;
  fault.prow2 = aggressor.prow;
  fault.pcol2 = aggressor.pcol;
  return fault;
}

std::string where(const char* site, uint32_t addr, int bit) {
  return std::string(site) + " word " + std::to_string(addr) + " bit " + std::to_string(bit);
}

std::vector<CatalogCase> build_catalog(const MacroModel& mem, const Topo& programmed,
                                       std::mt19937_64& random) {
  const Shape shape = mem.shape();
  const int data_w = mem.data_w();
  const std::vector<PassGeom> passes = lane_passes(shape, programmed);
  const PassGeom& main = passes.back();
  const int col_bits = main.col_bits;
  const uint32_t rows_tested = 1u << programmed.row_bits;
  std::vector<CatalogCase> catalog;

  // main array: word 0, the last word where the direction reverses, random words
  const uint32_t positions[3] = {0, main.words - 1,
                                 1 + static_cast<uint32_t>(random() % (main.words - 2))};
  const char* const labels[3] = {"first", "last", "random"};
  for (int p = 0; p < 3; ++p) {
    const uint32_t addr = positions[p];
    const int bit = static_cast<int>(random() % data_w);
    const Cell cell = cell_of(mem, addr, false, bit);
    const std::string at = where(labels[p], addr, bit);

    for (int value = 0; value < 2; ++value) {
      CatalogCase item;
      item.name = "stuck-at-" + std::to_string(value) + " " + at;
      item.fault.kind = Fault::StuckAt;
      item.fault.prow = cell.prow;
      item.fault.pcol = cell.pcol;
      item.fault.value = value;
      item.must_fail_main = true;
      catalog.push_back(item);
    }

    CatalogCase word;
    word.name = "stuck word " + at;
    word.fault.kind = Fault::StuckWord;
    word.fault.addr = addr;
    for (int b = 0; b < mem.macro_w(); ++b) word.fault.word.set(b, random() & 1);
    word.must_fail_main = true;
    catalog.push_back(word);

    CatalogCase bridge_and;
    bridge_and.name = "bridge AND along the row " + at;
    bridge_and.fault = two_cell(Fault::BridgeAnd, cell, row_neighbour(mem, cell));
    bridge_and.must_fail_any = true;
    catalog.push_back(bridge_and);

    CatalogCase bridge_or;
    bridge_or.name = "bridge OR across rows " + at;
    bridge_or.fault = two_cell(Fault::BridgeOr, cell, pair_neighbour(mem, cell));
    bridge_or.must_fail_any = true;
    catalog.push_back(bridge_or);

    CatalogCase idempotent;
    idempotent.fault = two_cell(Fault::CouplingId, cell, row_neighbour(mem, cell));
    idempotent.fault.value = static_cast<int>(random() & 1);
    idempotent.fault.transition = static_cast<int>(random() % 3) - 1;
    idempotent.name = "coupling idempotent edge " + std::to_string(idempotent.fault.transition) +
                      " to " + std::to_string(idempotent.fault.value) + " " + at;
    idempotent.must_fail_any = true;
    catalog.push_back(idempotent);

    CatalogCase inversion;
    inversion.fault = two_cell(Fault::CouplingIn, cell, pair_neighbour(mem, cell));
    inversion.fault.value = static_cast<int>(random() & 1);
    inversion.name = "coupling inversion edge " + std::to_string(inversion.fault.value) + " " + at;
    inversion.must_fail_any = true;
    catalog.push_back(inversion);

    const int row = static_cast<int>(addr >> col_bits);
    CatalogCase row_decode;
    row_decode.fault.kind = Fault::RowDecode;
    row_decode.fault.row = row;
    const uint32_t other = row + 1 + static_cast<uint32_t>(random() % (rows_tested - 1));
    row_decode.fault.row2 = static_cast<int>(other % rows_tested);
    row_decode.name = "row decode " + std::to_string(row) + " to " +
                      std::to_string(row_decode.fault.row2);
    row_decode.must_fail_main = true;
    catalog.push_back(row_decode);

    const int col = static_cast<int>(addr & ((1u << col_bits) - 1));
    CatalogCase col_decode;
    col_decode.fault.kind = Fault::ColDecode;
    col_decode.fault.col = col;
    col_decode.fault.col2 = col ^ 1;
    col_decode.name = "column decode " + std::to_string(col) + " to " + std::to_string(col ^ 1);
    col_decode.must_fail_main = true;
    catalog.push_back(col_decode);

    if (mem.spare_io() > 0) {
      const int io = data_w + static_cast<int>(random() % mem.spare_io());
      const Cell spare_cell = cell_of(mem, addr, false, io);
      CatalogCase spare_io;
      spare_io.fault.kind = Fault::StuckAt;
      spare_io.fault.prow = spare_cell.prow;
      spare_io.fault.pcol = spare_cell.pcol;
      spare_io.fault.value = static_cast<int>(random() & 1);
      spare_io.name = "stuck-at-" + std::to_string(spare_io.fault.value) + " spare I/O " +
                      where(labels[p], addr, io);
      spare_io.must_fail_spare = true;
      catalog.push_back(spare_io);
    }
  }

  // spare rows: first, last and a random spare word
  if (passes.size() > 1) {
    const PassGeom& spare = passes.front();
    const uint32_t spare_positions[3] = {0, spare.words - 1,
                                         static_cast<uint32_t>(random() % spare.words)};
    for (int p = 0; p < 3; ++p) {
      const uint32_t addr = spare_positions[p];
      const int bit = p == 2 ? data_w + static_cast<int>(random() % mem.spare_io())
                             : static_cast<int>(random() % data_w);
      const Cell cell = cell_of(mem, addr, true, bit);
      const std::string at = where(p == 2 ? "spare row, spare I/O," : "spare row", addr, bit);

      CatalogCase stuck;
      stuck.fault.kind = Fault::StuckAt;
      stuck.fault.prow = cell.prow;
      stuck.fault.pcol = cell.pcol;
      stuck.fault.value = static_cast<int>(random() & 1);
      stuck.name = "stuck-at-" + std::to_string(stuck.fault.value) + " " + at;
      stuck.must_fail_spare = true;
      catalog.push_back(stuck);

      CatalogCase coupling;
      coupling.fault = two_cell(Fault::CouplingIn, cell, pair_neighbour(mem, cell));
      coupling.fault.value = static_cast<int>(random() & 1);
      coupling.name = "coupling inversion " + at;
      coupling.must_fail_spare = true;
      catalog.push_back(coupling);
    }
  }
  return catalog;
}

// ============================================================================
// Topology variants
// ============================================================================
// Each variant gives the macro layout and the TOPO flags programmed for it.
// Variant 2 programs TOPO unlike the macro, which must still agree with the
// model because the model uses the same two descriptions.
struct TopoVariant {
  const char* name;
  bool replace_macro;
  bool macro_flags[4];     // twist, mirror, scr_row, scr_col
  bool topo_flags[4];
};

//                                 replace  macro flags     TOPO flags
const TopoVariant kVariants[4] = {{"reset layout",            false, {0, 0, 0, 0}, {0, 0, 0, 0}},
                                  {"twisted, both scrambles", true,  {1, 0, 1, 1}, {1, 0, 1, 1}},
                                  {"TOPO unlike the macro",   false, {0, 0, 0, 0}, {1, 1, 0, 1}},
                                  {"plain layout",            true,  {0, 0, 0, 0}, {0, 0, 0, 0}}};

Topo with_flags(Topo topo, const bool flags[4]) {
  topo.twist = flags[0];
  topo.mirror = flags[1];
  topo.scr_row = flags[2];
  topo.scr_col = flags[3];
  return topo;
}

void apply_variant(Tb& tb, MarchGroup& plan, Shape shape, int variant, uint64_t seed) {
  const TopoVariant& v = kVariants[variant];
  Topo& programmed = plan.topo[static_cast<int>(shape)];
  if (variant == 0) return;
  programmed = with_flags(programmed, v.topo_flags);
  for (int inst : plan.members) {
    if (tb.shape_of(inst) != shape) continue;
    const Topo macro = v.replace_macro ? with_flags(default_topo(shape), v.macro_flags)
                                       : tb.mem(inst).topo();
    if (v.replace_macro)
      tb.mem(inst) = MacroModel(shape, macro, seed + static_cast<uint64_t>(inst));
  }
}

// ============================================================================
// Catalog run
// ============================================================================
void run_catalog(Tb& tb, TestCtx& ctx, Shape shape, int row_bits) {
  std::mt19937_64 random(ctx.seed * 7919 + static_cast<uint64_t>(shape));
  const std::vector<int> members = march_members_of(tb, shape);
  const int per_run = static_cast<int>(members.size());

  int run_index = 0;
  int detected = 0;
  int total = 0;
  int mixed_reads = 0;
  for (int variant = 0; variant < 4; ++variant) {
    MarchGroup plan = march_group(run_index % 4, (run_index * 5 + 3) % 16, members, row_bits);
    apply_variant(tb, plan, shape, variant, ctx.seed * 1000 + static_cast<uint64_t>(run_index));
    const Topo programmed = plan.topo[static_cast<int>(shape)];

    for (int inst : members) tb.mem(inst).clear_faults();
    const std::vector<CatalogCase> catalog = build_catalog(tb.mem(members[0]), programmed, random);

    for (size_t first = 0; first < catalog.size(); first += per_run, ++run_index) {
      plan.ctrl = run_index % 4;
      plan.group = (run_index * 5 + 3) % 16;
      static const int kBgSets[3][3] = {{0, 0, 0}, {1, 4, 0}, {2, 3, 1}};
      const int set = run_index % 3;
      plan.bg_count = set == 0 ? 1 : set == 1 ? 2 : 3;
      for (int k = 0; k < 3; ++k) plan.bg_kind[k] = kBgSets[set][k];
      plan.seed = static_cast<uint32_t>(random());

      std::vector<const CatalogCase*> placed(members.size(), nullptr);
      for (size_t k = 0; k < members.size(); ++k) {
        tb.mem(members[k]).clear_faults();
        if (first + k >= catalog.size()) continue;
        placed[k] = &catalog[first + k];
        tb.mem(members[k]).add_fault(catalog[first + k].fault);
      }

      MarchRun run;
      run.plan = plan;
      const int failures_before = ctx.failures();
      if (!march_run(tb, ctx, run)) return;
      march_check(tb, ctx, run);

      for (size_t k = 0; k < members.size(); ++k) {
        if (!placed[k]) continue;
        const CatalogCase& item = *placed[k];
        const LaneResult& result = run.result.at(members[k]);
        ++total;
        if (!result.fails.empty()) ++detected;
        for (const ModelFail& fail : result.fails) {
          const Bits data_bits = fail.failing_bits & Bits::ones(shape_data_width(shape));
          if (fail.pass == 1 && data_bits.any() && data_bits != fail.failing_bits) ++mixed_reads;
        }
        if (item.must_fail_main)
          ctx.check(result.inst_fail(), "model misses '%s' on inst %d", item.name.c_str(),
                    members[k]);
        if (item.must_fail_spare)
          ctx.check(result.spare_fail() && !result.inst_fail(),
                    "model classes '%s' on inst %d wrongly", item.name.c_str(), members[k]);
        if (item.must_fail_any)
          ctx.check(!result.fails.empty(), "model misses '%s' on inst %d", item.name.c_str(),
                    members[k]);
      }
      if (ctx.failures() != failures_before) {
        std::string names;
        for (size_t k = 0; k < members.size(); ++k)
          if (placed[k])
            names += " [inst " + std::to_string(members[k]) + ": " + placed[k]->name + "]";
        ctx.note("run %d (%s, ctrl %d, %d backgrounds):%s", run_index, kVariants[variant].name,
                 plan.ctrl, plan.bg_count, names.c_str());
        return;
      }
    }
  }
  ctx.check(total > 0 && detected == total, "model detected %d of %d catalog faults", detected,
            total);

  // main reads that fail in data and spare I/O bits together must have been compared
  if (shape_spare_rows(shape) > 0)
    ctx.check(mixed_reads > 0, "no main read failed in data and spare I/O bits together");
}

// ============================================================================
// Coupling across a physical row boundary
// ============================================================================
// Finds the logical main word at column `col` whose row sits at physical row `prow`.
uint32_t word_at_prow(const MacroModel& mem, uint32_t words, int prow, int col) {
  for (uint32_t addr = static_cast<uint32_t>(col); addr < words; addr += mem.mux())
    if (mem.prow_of(addr, false) == prow) return addr;
  return ~0u;
}

void run_row_boundary(Tb& tb, TestCtx& ctx, Shape shape, const bool macro_flags[4],
                      int row_bits, int run_index) {
  std::mt19937_64 random(ctx.seed * 104729 + static_cast<uint64_t>(run_index));
  const std::vector<int> members = march_members_of(tb, shape);
  MarchGroup plan = march_group(run_index % 4, run_index % 16, members, row_bits);
  Topo& programmed = plan.topo[static_cast<int>(shape)];
  programmed = with_flags(programmed, macro_flags);
  plan.bg_count = 2;
  plan.bg_kind[0] = 0;
  plan.bg_kind[1] = 1;

  const uint32_t words = 1u << (row_bits + shape_full_col_bits(shape));
  const int last_prow = (1 << row_bits) - 1;
  for (size_t k = 0; k < members.size(); ++k) {
    const int inst = members[k];
    tb.mem(inst) = MacroModel(shape, with_flags(default_topo(shape), macro_flags),
                              ctx.seed + 17 * static_cast<uint64_t>(inst));
    const MacroModel& mem = tb.mem(inst);

    // row p ends with the word at the last column; row p+1 starts at column 0
    const int prow = static_cast<int>(random() % static_cast<uint64_t>(last_prow));
    const uint32_t last_word = word_at_prow(mem, words, prow, mem.mux() - 1);
    const uint32_t first_word = word_at_prow(mem, words, prow + 1, 0);
    if (!ctx.check(last_word != ~0u && first_word != ~0u, "no word at physical row %d", prow))
      return;
    const int bit = static_cast<int>(random() % mem.data_w());
    const Cell end_cell = cell_of(mem, last_word, false, bit);
    const Cell start_cell = cell_of(mem, first_word, false, bit);
    if (macro_flags[2] && !macro_flags[3])
      ctx.check(mem.inverted(end_cell.prow, end_cell.pcol) !=
                    mem.inverted(start_cell.prow, start_cell.pcol),
                "row scramble does not separate the two cells");

    const bool forward = k % 2 == 0;
    Fault fault = two_cell(k % 4 < 2 ? Fault::CouplingIn : Fault::CouplingId,
                           forward ? start_cell : end_cell, forward ? end_cell : start_cell);
    fault.value = static_cast<int>(random() & 1);
    fault.transition = static_cast<int>(random() & 1);
    tb.mem(inst).clear_faults();
    tb.mem(inst).add_fault(fault);
  }

  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return;
  march_check(tb, ctx, run);
  for (int inst : members)
    ctx.check(run.result.at(inst).inst_fail(), "model misses the row boundary coupling on inst %d",
              inst);
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================
SMB_TEST(fault_catalog_shape_a, CFG_REDUCED) { run_catalog(tb, ctx, Shape::A, 3); }

SMB_TEST(fault_catalog_shape_b, CFG_REDUCED) { run_catalog(tb, ctx, Shape::B, 3); }

SMB_TEST(fault_catalog_shape_c, CFG_REDUCED) { run_catalog(tb, ctx, Shape::C, 3); }

SMB_TEST(fault_row_boundary_scrambled, CFG_REDUCED) {
  const bool row_scramble[4] = {false, true, true, false};
  const bool both_scrambles[4] = {true, true, true, true};
  run_row_boundary(tb, ctx, Shape::A, row_scramble, 3, 0);
  run_row_boundary(tb, ctx, Shape::A, both_scrambles, 4, 1);
  run_row_boundary(tb, ctx, Shape::B, both_scrambles, 3, 2);
  run_row_boundary(tb, ctx, Shape::C, row_scramble, 3, 3);
}

// ============================================================================
// ROM signature
// ============================================================================
// One ROM carries a stuck cell that flips a tested word and the other is
// clean. The shape A member makes the group end later than the ROM lane, so
// the signature fail is placed from the group's end and not the ROM's.
SMB_TEST(fault_rom_signature, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 2654435761u + 5);
  const std::vector<int> roms = march_members_of(tb, Shape::D);
  const int good = roms.at(0);
  const int bad = roms.at(1);
  const int probe = tb.first_of(Shape::A);

  const int progs[2] = {reg::PROG_MARCH_CP, reg::PROG_ROM_READ};
  for (int k = 0; k < 2; ++k) {
    MarchGroup plan = march_group(k + 1, 5 + k, {probe, good, bad}, 3);
    plan.prog = progs[k];
    plan.bg_count = 2;
    plan.bg_kind[1] = 1;

    for (int inst : plan.members) tb.mem(inst).clear_faults();
    MacroModel& mem = tb.mem(bad);
    const uint32_t words = lane_passes(Shape::D, plan.topo[static_cast<int>(Shape::D)]).back().words;
    const uint32_t addr = static_cast<uint32_t>(random() % words);
    const int bit = static_cast<int>(random() % mem.data_w());
    Fault fault;
    fault.kind = Fault::StuckAt;
    fault.prow = mem.prow_of(addr, false);
    fault.pcol = mem.pcol_of(addr, bit);
    fault.value = !mem.cell(fault.prow, fault.pcol);
    mem.add_fault(fault);

    MarchRun run;
    run.plan = plan;
    if (!march_run(tb, ctx, run)) return;
    march_check(tb, ctx, run);

    ctx.check(run.signature.at(bad) != run.exp_sig.at(bad),
              "program %d: model misses the stuck cell at ROM word %u bit %d", plan.prog, addr, bit);
    ctx.check(run.signature.at(good) == run.exp_sig.at(good),
              "program %d: model fails the clean ROM", plan.prog);
    ctx.check(run.end_cycle > run.s + run.result.at(bad).end_offset,
              "program %d: the ROM lane does not end first", plan.prog);
    if (ctx.failures()) {
      ctx.note("program %d: stuck-at-%d at ROM word %u bit %d", plan.prog, fault.value, addr, bit);
      return;
    }
  }
  tb.mem(bad).clear_faults();
}
