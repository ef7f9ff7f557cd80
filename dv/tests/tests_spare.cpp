// ============================================================================
// tests_spare.cpp : faulty unused spares set SPARE_FAIL only
// ============================================================================
#include "sched_util.h"

namespace {

Fault stuck_cell(int prow, int pcol, int value) {
  Fault fault;
  fault.kind  = Fault::StuckAt;
  fault.prow  = prow;
  fault.pcol  = pcol;
  fault.value = value;
  return fault;
}

// Every dynamic fail follows a test read at the pins by three cycles.
void check_fail_follows_read(const Tb& tb, TestCtx& ctx, int inst) {
  for (uint64_t cycle : tb.dyn_fail_cycles(inst)) {
    bool read = false;
    for (const PinOp& op : tb.pin_ops(inst)) {
      if (!op.func && !op.we && op.cycle + 3 == cycle) read = true;
    }
    if (!read) {
      ctx.check(false, "instance %d: mbist_dyn_fail in cycle %llu without a read 3 cycles before",
                inst, static_cast<unsigned long long>(cycle));
      return;
    }
  }
}

}  // namespace

// ============================================================================
// Spare I/O column and spare row cells stuck
// ============================================================================
SMB_TEST(fault_spare_no_fail, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);

  // spare I/O 0 of A0 in main row 0, spare row 0 of A1, spare I/O 1 of B0
  MacroModel& column_a = tb.mem(a + 0);
  column_a.add_fault(stuck_cell(0, column_a.pcol_of_io(column_a.data_w() + 0, 3), 1));
  MacroModel& row_a = tb.mem(a + 1);
  row_a.add_fault(stuck_cell(row_a.rows() + 0, row_a.pcol_of_io(5, 2), 0));
  MacroModel& column_b = tb.mem(b + 0);
  column_b.add_fault(stuck_cell(1, column_b.pcol_of_io(column_b.data_w() + 1, 1), 0));
  const uint32_t spare_mask = (1u << (a + 0)) | (1u << (a + 1)) | (1u << (b + 0));

  RunConfig config(tb.num_inst());
  config.bg_count[0] = 2;
  config.bg_list[0]  = SMB_BG_ENTRY(0, SMB_BG_SOLID) | SMB_BG_ENTRY(1, SMB_BG_CHECKER);
  config.add_group(0, 0);
  config.add_member(a + 0, 0, 1);
  config.add_member(a + 1, 0, 1);
  config.add_member(a + 2, 0, 1);
  config.add_member(b + 0, 0, 1);
  config.add_member(c + 0, 0, 1);

  {
    RunMonitor monitor(tb, ctx, config.budget);
    run_built_in(tb, ctx, config, monitor);

    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_SPARE_FAIL) && !(status & SMB_ST_FAIL),
              "STATUS 0x%08x, expected SPARE_FAIL without FAIL", status);
    const uint32_t spare_lo = apb_read_ok(tb, ctx, SMB_SPARE_FAIL_LO, "SPARE_FAIL_LO");
    ctx.check(spare_lo == spare_mask, "SPARE_FAIL_LO 0x%08x, expected 0x%08x", spare_lo,
              spare_mask);
    const uint32_t inst_lo = apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO");
    const uint32_t inst_hi = apb_read_ok(tb, ctx, SMB_INST_FAIL_HI, "INST_FAIL_HI");
    ctx.check(inst_lo == 0 && inst_hi == 0, "INST_FAIL 0x%08x_%08x for spare faults", inst_hi,
              inst_lo);
    ctx.check(monitor.fail_pin_cycles() == 0, "mbist_fail high in %llu cycles",
              static_cast<unsigned long long>(monitor.fail_pin_cycles()));

    for (int inst = 0; inst < tb.num_inst(); ++inst) {
      const bool faulty = (spare_mask >> inst) & 1u;
      ctx.check(tb.dyn_fail_cycles(inst).empty() != faulty,
                "instance %d: %zu dynamic fails, faulty spare %d", inst,
                tb.dyn_fail_cycles(inst).size(), faulty);
      check_fail_follows_read(tb, ctx, inst);
    }
  }

  // positive control: a main-array cell of A3 fails, the spare flags clear
  {
    MacroModel& main_a = tb.mem(a + 3);
    main_a.add_fault(stuck_cell(1, main_a.pcol_of_io(10, 0), 1));
    RunConfig control(tb.num_inst());
    control.add_group(6, 1);
    control.add_member(a + 3, 6, 1);
    RunMonitor monitor(tb, ctx, control.budget);
    run_built_in(tb, ctx, control, monitor, true);

    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_FAIL) && !(status & SMB_ST_SPARE_FAIL) && tb.fail(),
              "main-array fault: STATUS 0x%08x mbist_fail %d", status, tb.fail());
    ctx.check(apb_read_ok(tb, ctx, SMB_INST_FAIL_LO, "INST_FAIL_LO") == (1u << (a + 3)),
              "INST_FAIL_LO is not instance %d alone", a + 3);
    ctx.check(apb_read_ok(tb, ctx, SMB_SPARE_FAIL_LO, "SPARE_FAIL_LO") == 0,
              "SPARE_FAIL_LO not cleared by the invoke");
    ctx.check(apb_read_ok(tb, ctx, SMB_GROUP_FAIL, "GROUP_FAIL") == (1u << 6),
              "GROUP_FAIL is not group 6 alone");
  }
}
