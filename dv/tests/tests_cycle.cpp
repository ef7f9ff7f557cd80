// ============================================================================
// tests_cycle.cpp : exact group cycle count and element gaps
// ============================================================================
#include <random>
#include <vector>

#include "march_util.h"

namespace {

struct CycleRun {
  int ctrl;
  int group;
  int row_bits[4];          // 0 keeps the full depth
  int bg_count;
  int bg_kind[3];
  uint32_t seed;
};

void set_row_bits(MarchGroup& plan, const int row_bits[4]) {
  for (int shape = 0; shape < 4; ++shape) {
    Topo& topo = plan.topo[shape];
    topo.row_bits = row_bits[shape] > 0 ? row_bits[shape]
                                        : shape_full_row_bits(static_cast<Shape>(shape));
  }
}

void run_cycle_case(Tb& tb, TestCtx& ctx, const std::vector<int>& members, const CycleRun& c) {
  MarchGroup plan = march_group(c.ctrl, c.group, members, 0);
  set_row_bits(plan, c.row_bits);
  plan.bg_count = c.bg_count;
  for (int k = 0; k < c.bg_count && k < 3; ++k) plan.bg_kind[k] = c.bg_kind[k];
  plan.seed = c.seed;
  for (int inst : members) tb.mem(inst).clear_faults();

  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return;
  march_check(tb, ctx, run);

  // the slowest lane sets the count, worked from the closed form
  uint64_t closed = 0;
  for (const auto& lane : run.lane) {
    const Shape shape = static_cast<Shape>(lane.first);
    closed = std::max(closed, march_cp_lane_closed_form(shape, plan.topo[lane.first], c.bg_count));
  }
  ctx.check(tb.done_rise_cycle() == run.s + closed - 1 + kDoneDelay,
            "mbist_done in cycle %llu, s %llu + Cmax %llu - 1 + 8",
            static_cast<unsigned long long>(tb.done_rise_cycle()),
            static_cast<unsigned long long>(run.s), static_cast<unsigned long long>(closed));
}

void run_shape_alone(Tb& tb, TestCtx& ctx, Shape shape, int row_bits) {
  const std::vector<int> members = march_members_of(tb, shape);
  int rows[4] = {row_bits, row_bits, row_bits, row_bits};
  run_cycle_case(tb, ctx, members, {0, 2, {rows[0], rows[1], rows[2], rows[3]}, 1, {0, 0, 0}, 1});
  run_cycle_case(tb, ctx, members,
                 {2, 9, {rows[0], rows[1], rows[2], rows[3]}, 3, {1, 4, 2}, 0x2545F491u});
}

}  // namespace

// ============================================================================
// Tests
// ============================================================================
SMB_TEST(cycle_count_shape_a, CFG_REDUCED) { run_shape_alone(tb, ctx, Shape::A, 4); }

SMB_TEST(cycle_count_shape_b, CFG_REDUCED) { run_shape_alone(tb, ctx, Shape::B, 4); }

SMB_TEST(cycle_count_shape_c, CFG_REDUCED) { run_shape_alone(tb, ctx, Shape::C, 4); }

SMB_TEST(cycle_count_shape_d, CFG_REDUCED) { run_shape_alone(tb, ctx, Shape::D, 4); }

SMB_TEST(cycle_count_mixed, CFG_REDUCED) {
  std::vector<int> everyone;
  for (int inst = 0; inst < tb.num_inst(); ++inst) everyone.push_back(inst);

  // shape A is the slowest lane, then shape D
  run_cycle_case(tb, ctx, everyone, {1, 0, {3, 3, 3, 3}, 1, {0, 0, 0}, 1});
  run_cycle_case(tb, ctx, everyone, {3, 15, {2, 4, 4, 5}, 3, {3, 1, 4}, 0xDEADBEEFu});
}

SMB_TEST(cycle_count_full_depth_a, CFG_FULL) {
  run_cycle_case(tb, ctx, {tb.first_of(Shape::A) + 5}, {1, 4, {0, 0, 0, 0}, 1, {1, 0, 0}, 1});
}

SMB_TEST(cycle_count_full_depth_b, CFG_REDUCED) {
  run_cycle_case(tb, ctx, march_members_of(tb, Shape::B), {2, 7, {0, 0, 0, 0}, 1, {0, 0, 0}, 1});
}

SMB_TEST(cycle_read_write_read_pins, CFG_REDUCED) {
  // stuck cells fail the read that follows a write in the next cycle
  std::vector<int> members;
  for (Shape shape : {Shape::A, Shape::B, Shape::C})
    for (int inst : march_members_of(tb, shape)) members.push_back(inst);

  MarchGroup plan = march_group(0, 1, members, 2);
  for (size_t k = 0; k < members.size(); ++k) {
    MacroModel& mem = tb.mem(members[k]);
    mem.clear_faults();
    Fault fault;
    fault.kind = Fault::StuckAt;
    const Shape shape = tb.shape_of(members[k]);
    const uint32_t words = lane_passes(shape, plan.topo[static_cast<int>(shape)]).back().words;
    const uint32_t addr = static_cast<uint32_t>(3 * k + 1) % words;
    fault.prow = mem.prow_of(addr, false);
    fault.pcol = mem.pcol_of(addr, static_cast<int>(5 * k) % mem.data_w());
    fault.value = static_cast<int>(k & 1);
    mem.add_fault(fault);
  }

  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return;
  march_check(tb, ctx, run);

  // every member must fail on a read one cycle after a write to the same word
  for (int inst : members) {
    bool after_write = false;
    for (const ModelFail& fail : run.result.at(inst).fails) {
      const Instr instr = decode_instr(march_cp_program()[fail.instr]);
      after_write |= fail.op > 0 && instr.write[fail.op - 1];
    }
    ctx.check(after_write, "inst %d: no fail on a read right after a write", inst);
  }
}

// ============================================================================
// Other programs
// ============================================================================
SMB_TEST(cycle_user_program_orders, CFG_REDUCED) {
  // every order and direction under a MARK and LOOP over three backgrounds.
  // PAUSE 7 keeps LOOP and END inside the fetch window, so the count is exact.
  std::mt19937_64 random(ctx.seed + 99);
  std::vector<int> everyone;
  for (int inst = 0; inst < tb.num_inst(); ++inst) everyone.push_back(inst);

  MarchGroup plan = march_group(3, 8, everyone, 3);
  plan.topo[static_cast<int>(Shape::B)].row_bits = 2;
  plan.topo[static_cast<int>(Shape::C)] = {4, 2, true, false, true, true};
  plan.prog = reg::PROG_USER;
  plan.bg_count = 3;
  plan.bg_kind[0] = 1;
  plan.bg_kind[1] = 4;
  plan.bg_kind[2] = 3;
  plan.seed = 0x8BADF00Du;
  plan.ucode = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                encode_element(AddrOrder::RowFast, false, parse_ops("r0,w1"), true),
                encode_element(AddrOrder::AddrComplement, false, parse_ops("r1,w0,r0")),
                encode_element(AddrOrder::RowFast, true, parse_ops("r0,w1")),
                encode_element(AddrOrder::AddrComplement, true, parse_ops("r1,r1")),
                encode_loop(),
                encode_pause(7),
                encode_end()};

  for (int inst : everyone) {
    MacroModel& mem = tb.mem(inst);
    mem.clear_faults();
    if (tb.shape_of(inst) == Shape::D) continue;
    Fault fault;
    fault.kind = inst % 2 ? Fault::CouplingIn : Fault::StuckAt;
    fault.prow = static_cast<int>(random() % 8);
    fault.pcol = static_cast<int>(random() % mem.phys_cols());
    fault.prow2 = fault.prow ^ 1;
    fault.pcol2 = fault.pcol;
    fault.value = static_cast<int>(random() & 1);
    mem.add_fault(fault);
  }

  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return;
  march_check(tb, ctx, run);
}

SMB_TEST(cycle_rom_read_program, CFG_REDUCED) {
  // one pass whatever BG_COUNT says; the SRAM and RF lanes compare random
  // contents against the background, so nearly every read fails
  std::vector<int> everyone;
  for (int inst = 0; inst < tb.num_inst(); ++inst) everyone.push_back(inst);
  MarchGroup plan = march_group(1, 14, everyone, 3);
  plan.prog = reg::PROG_ROM_READ;
  plan.bg_count = 3;
  plan.bg_kind[0] = 1;
  for (int inst : everyone) tb.mem(inst).clear_faults();

  MarchRun run;
  run.plan = plan;
  if (!march_run(tb, ctx, run)) return;
  march_check(tb, ctx, run);

  const uint64_t main_words = 1u << (3 + shape_full_col_bits(Shape::D));
  ctx.check(run.cmax == 16 + 1 + 64 + 1 && run.lane.at(3).cost == main_words + 1,
            "ROM read costs: Cmax %llu", static_cast<unsigned long long>(run.cmax));
  ctx.check(run.result.at(0).fails.size() > 40, "random contents gave only %zu fails",
            run.result.at(0).fails.size());
}
