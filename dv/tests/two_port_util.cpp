// ============================================================================
// two_port_util.cpp : concurrent read runs and port-interaction faults
// ============================================================================
#include "two_port_util.h"

#include <map>

#include "../../sw/smb_regs.h"
#include "log_util.h"

namespace {

const AddrOrder kPairOrders[2] = {AddrOrder::ColumnFast, AddrOrder::RowFast};

std::vector<ModelOp> visible_ops(Shape shape, const LaneResult& result) {
  std::vector<ModelOp> ops;
  for (const ModelOp& op : result.ops)
    if (op_visible(shape, op)) ops.push_back(op);
  return ops;
}

// counter value of every address in one order
std::vector<uint32_t> step_of_address(const PassGeom& pass, AddrOrder order) {
  std::vector<uint32_t> steps(pass.words, 0);
  for (uint32_t step = 0; step < pass.words; ++step) steps[order_address(pass, order, step)] = step;
  return steps;
}

}  // namespace

// ============================================================================
// Port-interaction faults
// ============================================================================
std::vector<PortFaultVariant> two_port_variants() {
  std::vector<PortFaultVariant> variants;
  for (int bit_line = 0; bit_line < 2; ++bit_line)
    for (int higher = 0; higher < 2; ++higher)
      for (int value = 0; value < 2; ++value)
        variants.push_back({bit_line != 0, higher != 0, value});
  return variants;
}

std::string two_port_variant_text(const PortFaultVariant& variant) {
  return std::string(variant.bit_line ? "bit-line" : "word-line") + " aggressor " +
         (variant.aggressor_higher ? "higher" : "lower") + " value " +
         std::to_string(variant.value);
}

bool two_port_paired(const PassGeom& pass, uint32_t written, uint32_t read) {
  for (AddrOrder order : kPairOrders) {
    for (uint32_t step = 0; step < pass.words; ++step) {
      if (order_address(pass, order, step) != written) continue;
      if (step + 1 < pass.words && order_address(pass, order, step + 1) == read) return true;
      if (step > 0 && order_address(pass, order, step - 1) == read) return true;
    }
  }
  return false;
}

uint32_t two_port_word_of_cell(const MacroModel& mem, const PassGeom& pass, int prow, int pcol) {
  for (uint32_t addr = 0; addr < pass.words; ++addr) {
    if (mem.prow_of(addr, false) != prow) continue;
    for (int bit = 0; bit < mem.macro_w(); ++bit)
      if (mem.pcol_of(addr, bit) == pcol) return addr;
  }
  return ~0u;
}

bool two_port_site(TestCtx& ctx, const MacroModel& mem, const Topo& programmed, uint32_t victim,
                   const PortFaultVariant& variant, int first_bit, PortFaultSite* site) {
  const PassGeom pass = lane_passes(mem.shape(), programmed).back();
  const int step = variant.aggressor_higher ? 1 : -1;
  for (int n = 0; n < mem.data_w(); ++n) {
    const int bit = (first_bit + n) % mem.data_w();
    const int prow = mem.prow_of(victim, false);
    const int pcol = mem.pcol_of(victim, bit);
    const int prow2 = variant.bit_line ? prow + step : prow;
    const int pcol2 = variant.bit_line ? pcol : pcol + step;
    if (prow2 < 0 || prow2 >= mem.rows() || pcol2 < 0 || pcol2 >= mem.phys_cols()) continue;

    const uint32_t aggressor = two_port_word_of_cell(mem, pass, prow2, pcol2);
    if (aggressor == ~0u || aggressor == victim || !two_port_paired(pass, aggressor, victim))
      continue;

    site->variant = variant;
    site->fault = port_interaction_fault(mem, victim, bit, variant.bit_line,
                                         variant.aggressor_higher, variant.value);
    site->victim = victim;
    site->bit = bit;
    site->aggressor = aggressor;
    site->name = two_port_variant_text(variant) + ", victim word " + std::to_string(victim) +
                 " bit " + std::to_string(bit) + ", aggressor word " + std::to_string(aggressor);
    const Fault& fault = site->fault;
    return ctx.check(fault.kind == Fault::PortInteraction && fault.prow == prow &&
                         fault.pcol == pcol && fault.prow2 == prow2 && fault.pcol2 == pcol2 &&
                         fault.value == variant.value,
                     "port_interaction_fault for %s gives victim (%d, %d) aggressor (%d, %d), "
                     "expected (%d, %d) and (%d, %d)",
                     site->name.c_str(), fault.prow, fault.pcol, fault.prow2, fault.pcol2, prow,
                     pcol, prow2, pcol2);
  }
  return false;
}

// ============================================================================
// Layouts
// ============================================================================
Topo two_port_scrambled_topo(int row_bits) {
  Topo topo = default_topo(Shape::C);
  topo.row_bits = row_bits;
  topo.twist = false;
  topo.mirror = !topo.mirror;
  topo.scr_row = true;
  topo.scr_col = true;
  return topo;
}

void two_port_replace_macros(Tb& tb, const std::vector<int>& members, const Topo& layout,
                             uint64_t seed) {
  for (int inst : members) {
    const Shape shape = tb.shape_of(inst);
    Topo macro = layout;
    macro.row_bits = shape_full_row_bits(shape);
    macro.col_bits = shape_full_col_bits(shape);
    tb.mem(inst) = MacroModel(shape, macro, seed + 31 * static_cast<uint64_t>(inst));
  }
}

// ============================================================================
// Runs
// ============================================================================
uint64_t two_port_lane_closed_form(Shape shape, const Topo& topo) {
  uint64_t cost = 0;
  for (const PassGeom& pass : lane_passes(shape, topo)) cost += two_port_closed_form(pass.words);
  return cost;
}

bool two_port_run(Tb& tb, TestCtx& ctx, MarchRun& run) {
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  march_invoke(tb, ctx, run);
  return march_finish(tb, ctx, run, march_watchdog(run));
}

// ============================================================================
// Checks
// ============================================================================
uint64_t two_port_check_pairs(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  const std::vector<ModelOp> model = visible_ops(shape, run.result.at(inst));
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  if (model.size() != pins.size()) return 0;

  const std::vector<uint32_t> program = march_program_words(run.plan);
  const PassGeom pass = lane_passes(shape, run.plan.topo[static_cast<int>(shape)]).back();
  std::map<AddrOrder, std::vector<uint32_t>> steps;
  for (AddrOrder order : {AddrOrder::ColumnFast, AddrOrder::RowFast, AddrOrder::AddrComplement})
    steps[order] = step_of_address(pass, order);

  uint64_t pairs = 0;
  for (size_t k = 0; k < pins.size(); ++k) {
    const PinOp& write = pins[k];
    if (!write.we) continue;
    const bool paired = k > 0 && !pins[k - 1].we && pins[k - 1].cycle == write.cycle;
    if (shape != Shape::C || write.spare || model[k].instr >= static_cast<int>(program.size())) {
      if (!ctx.check(!paired, "inst %d: read and write in cycle %llu", inst,
                     static_cast<unsigned long long>(write.cycle)))
        return pairs;
      continue;
    }

    const Instr element = decode_instr(program[model[k].instr]);
    const uint32_t step = steps[element.order][write.addr];
    const bool last = element.down ? step == 0 : step + 1 == pass.words;
    const bool wanted = element.conc && !last;
    if (!wanted) {
      if (!ctx.check(!paired, "inst %d: write @%u in cycle %llu (instr %d) carries a read of @%u",
                     inst, write.addr, static_cast<unsigned long long>(write.cycle),
                     model[k].instr, pins[k - 1].addr))
        return pairs;
      continue;
    }
    const uint32_t next = order_address(pass, element.order, element.down ? step - 1 : step + 1);
    if (!ctx.check(paired && pins[k - 1].addr == next,
                   "inst %d: write @%u in cycle %llu (instr %d) carries %s, expected a read of @%u",
                   inst, write.addr, static_cast<unsigned long long>(write.cycle), model[k].instr,
                   paired ? ("a read of @" + std::to_string(pins[k - 1].addr)).c_str()
                          : "no read",
                   next))
      return pairs;
    ++pairs;
  }
  return pairs;
}

void two_port_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  std::vector<LogRecord> fails;
  for (const auto& entry : run.result) {
    std::vector<uint64_t> cycles;
    for (const PinOp& op : march_test_ops(tb, entry.first)) cycles.push_back(op.cycle);
    std::string why;
    if (!place_fails(entry.first, run.plan.ctrl, tb.shape_of(entry.first), entry.second, cycles,
                     fails, &why)) {
      ctx.fail("%s", why.c_str());
      return;
    }
  }
  for (const auto& entry : run.signature) {
    const uint64_t expected = run.exp_sig.at(entry.first);
    if (entry.second != expected)
      fails.push_back(signature_record(entry.first, run.plan.ctrl, entry.second, expected,
                                       run.end_cycle));
  }

  LogConfig cfg;
  cfg.mode = LogMode::Count;
  const LogOutcome outcome = fail_tree(fails, cfg);

  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == outcome.overflow, "OVERFLOW %u, model %llu", overflow,
            static_cast<unsigned long long>(outcome.overflow));
  std::vector<RecordBeats> drained;
  log_drain(tb, ctx, drained);
  log_check_records(ctx, "log", drained, outcome.logged);
  if (!fails.empty())
    ctx.note("group %d: %zu fails, %zu logged, %llu counted", run.plan.group, fails.size(),
             drained.size(), static_cast<unsigned long long>(overflow));
}

void two_port_check(Tb& tb, TestCtx& ctx, const MarchRun& run) {
  march_check(tb, ctx, run);
  for (int inst : run.plan.members) two_port_check_pairs(tb, ctx, run, inst);
  two_port_check_log(tb, ctx, run);
}

bool two_port_inst_fail(Tb& tb, TestCtx& ctx, int inst) {
  const uint16_t addr = inst < 32 ? reg::INST_FAIL_LO : reg::INST_FAIL_HI;
  return ((apb_read_ok(tb, ctx, addr, "INST_FAIL") >> (inst % 32)) & 1u) != 0;
}
