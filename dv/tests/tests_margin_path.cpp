// ============================================================================
// tests_margin_path.cpp : margin registers, functional path and reset
// ============================================================================
#include <algorithm>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "log_util.h"
#include "margin_util.h"
#include "repair_util.h"
#include "sched_util.h"

namespace {

constexpr uint64_t kReadyWait = 20000;

void tick_to(Tb& tb, uint64_t cycle) {
  while (tb.cycle() < cycle) tb.tick();
}

std::vector<int> everyone(const Tb& tb) {
  std::vector<int> members;
  for (int inst = 0; inst < tb.num_inst(); ++inst) members.push_back(inst);
  return members;
}

uint64_t all_mask(const Tb& tb) { return (1ull << tb.num_inst()) - 1; }

// a write that must be refused and leave the register as it was
void check_refused(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t value, const char* what) {
  const uint32_t before = apb_read_ok(tb, ctx, addr, what);
  bool err = false;
  tb.apb_write(addr, value, &err);
  const uint32_t after = apb_read_ok(tb, ctx, addr, what);
  ctx.check(err && after == before, "%s write of 0x%08x: PSLVERR %d, 0x%08x before, 0x%08x after",
            what, value, err, before, after);
}

void check_accepted(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t value, uint32_t reads,
                    const char* what) {
  bool err = false;
  tb.apb_write(addr, value, &err);
  const uint32_t after = apb_read_ok(tb, ctx, addr, what);
  ctx.check(!err && after == reads, "%s write of 0x%08x: PSLVERR %d, reads 0x%08x, expected 0x%08x",
            what, value, err, after, reads);
}

}  // namespace

// ============================================================================
// Registers
// ============================================================================
SMB_TEST(margin_register_rules, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");

  // reset values
  ctx.check(apb_read_ok(tb, ctx, margin_reg::GAP, "MARGIN_GAP") == 4, "MARGIN_GAP does not reset to 4");
  for (int s = 0; s < 4; ++s)
    ctx.check(apb_read_ok(tb, ctx, margin_reg::table(s), "MARGIN") == 0, "MARGIN[%d] not zero", s);
  for (unsigned nibble : margin_read_fail(tb, ctx))
    ctx.check(nibble == 0, "MARGIN_FAIL not zero after reset");

  // MARGIN_GAP takes 1 to 4 only
  for (uint32_t value : {0u, 5u, 6u, 7u}) check_refused(tb, ctx, margin_reg::GAP, value, "MARGIN_GAP");
  for (uint32_t value : {1u, 3u, 2u, 4u}) {
    check_accepted(tb, ctx, margin_reg::GAP, value, value, "MARGIN_GAP");
    for (uint32_t bad : {0u, 5u, 7u}) check_refused(tb, ctx, margin_reg::GAP, bad, "MARGIN_GAP");
  }

  // MARGIN[s] takes any value in 15:0
  for (int s = 0; s < 4; ++s) {
    check_accepted(tb, ctx, margin_reg::table(s), 0xFFFFFFFFu, 0xFFFFu, "MARGIN");
    check_accepted(tb, ctx, margin_reg::table(s), 0x5A3Cu + static_cast<uint32_t>(s), 0x5A3Cu + s,
                   "MARGIN");
  }
  for (int w = 0; w < 8; ++w) check_refused(tb, ctx, margin_reg::fail(w), 0xFFFFFFFFu, "MARGIN_FAIL");

  // GROUP_CFG refuses MARGIN with TRANSPARENT, whichever was written first
  const uint16_t cfg = reg::group_cfg(11);
  const uint32_t transparent = reg::group_cfg_value(0, reg::PROG_MARCH_CP) | reg::GCFG_TRANSPARENT;
  const uint32_t margin = reg::group_cfg_value(1, reg::PROG_MARCH_CP) | margin_reg::gcfg_mask(0x5);
  check_accepted(tb, ctx, cfg, transparent, transparent, "GROUP_CFG");
  check_refused(tb, ctx, cfg, transparent | margin_reg::gcfg_mask(0x3), "GROUP_CFG");
  check_accepted(tb, ctx, cfg, margin, margin, "GROUP_CFG");
  check_refused(tb, ctx, cfg, margin | reg::GCFG_TRANSPARENT, "GROUP_CFG");
  // byte 0 alone keeps MARGIN
  const uint32_t ctrl_two = reg::group_cfg_value(2, reg::PROG_USER);
  bool lane0_err = false;
  tb.apb_write(cfg, ctrl_two, &lane0_err, 0x1);
  ctx.check(!lane0_err && apb_read_ok(tb, ctx, cfg, "GROUP_CFG") == (ctrl_two | margin_reg::gcfg_mask(0x5)),
            "GROUP_CFG byte 0 write: PSLVERR %d, read 0x%08x", lane0_err, tb.apb_last_rdata());
  check_accepted(tb, ctx, cfg, margin, margin, "GROUP_CFG");
  // byte 1 alone holds both fields
  bool err = false;
  tb.apb_write(cfg, reg::GCFG_TRANSPARENT | margin_reg::gcfg_mask(0x8), &err, 0x2);
  ctx.check(err && apb_read_ok(tb, ctx, cfg, "GROUP_CFG") == margin,
            "GROUP_CFG byte write of MARGIN and TRANSPARENT: PSLVERR %d", err);
  check_accepted(tb, ctx, cfg, transparent, transparent, "GROUP_CFG");
  // byte 0 alone over a transparent group is no sweep
  tb.apb_write(cfg, ctrl_two, &lane0_err, 0x1);
  ctx.check(!lane0_err && apb_read_ok(tb, ctx, cfg, "GROUP_CFG") == (ctrl_two | reg::GCFG_TRANSPARENT),
            "GROUP_CFG byte 0 write over TRANSPARENT: PSLVERR %d, read 0x%08x", lane0_err, tb.apb_last_rdata());
  check_accepted(tb, ctx, cfg, margin_reg::gcfg_mask(0xF), margin_reg::gcfg_mask(0xF), "GROUP_CFG");
  check_accepted(tb, ctx, cfg, 0, 0, "GROUP_CFG");

  // locked during a run; an accepted invoke clears the step-fail bits
  const int c = tb.first_of(Shape::C);
  tb.mem(c).add_fault(stuck_pin_fault(tb.mem(c), 2, 5, 1));
  MarginRun run;
  run.plan = march_group(0, 1, {c}, 0);
  run.sweep.mask = 0x9;
  run.sweep.gap = 2;
  run.sweep.table[2] = 0x7531;
  if (!margin_run(tb, ctx, run)) return;
  margin_check(tb, ctx, run);
  ctx.check(run.expect.at(c).margin_fail == 0x9, "model steps %s for a stuck cell",
            margin_mask_text(run.expect.at(c).margin_fail).c_str());

  // the tables and the gap read back beside nonzero step-fail bits
  ctx.check(apb_read_ok(tb, ctx, margin_reg::GAP, "MARGIN_GAP") == 2, "MARGIN_GAP 0x%08x after the sweep",
            tb.apb_last_rdata());
  ctx.check(apb_read_ok(tb, ctx, margin_reg::table(2), "MARGIN") == 0x7531u, "MARGIN[2] 0x%08x after the sweep",
            tb.apb_last_rdata());

  margin_program(tb, ctx, run);
  bool invoke_err = false;
  tb.apb_write(reg::CMD, reg::CMD_INVOKE, &invoke_err);
  ctx.check(!invoke_err, "INVOKE refused");
  for (unsigned nibble : margin_read_fail(tb, ctx))
    ctx.check(nibble == 0, "MARGIN_FAIL not cleared by the invoke");
  check_refused(tb, ctx, margin_reg::GAP, 1, "MARGIN_GAP while busy");
  check_refused(tb, ctx, margin_reg::table(2), 0x1111, "MARGIN while busy");
  check_refused(tb, ctx, reg::group_cfg(1), 0, "GROUP_CFG while busy");
  ctx.check(tb.run_until_done(20000), "second run did not finish");
}

// ============================================================================
// Functional write at done
// ============================================================================
// The exit gap ends inside the done delay, so a functional write issued in
// the cycle mbist_done rises is at the pins in the next cycle.
SMB_TEST(margin_rf_write_at_done, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  const int c = tb.first_of(Shape::C);
  for (int gap = 4; gap >= 1; gap -= 3) {
    MarginRun run;
    run.plan = march_group(gap & 3, 13, march_members_of(tb, Shape::C), 2);
    run.sweep.mask = gap == 4 ? 0x3 : 0xC;
    run.sweep.gap = gap;
    run.sweep.table[2] = 0x9E61;
    tb.set_func_margin(c, 0xA);
    margin_program(tb, ctx, run);
    margin_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;
    const uint64_t done = run.s + run.lane.at(static_cast<int>(Shape::C)).end_offset + kDoneDelay;
    tick_to(tb, done);

    Tb::FuncReq write;
    write.wr = true;
    write.waddr = 0x15u + static_cast<uint32_t>(gap);
    write.wmask = Bits::ones(shape_data_width(Shape::C));
    write.wdata = Bits(0xFEEDFACE00000000ull | static_cast<uint64_t>(gap));
    tb.func_request(c, write);
    tb.tick();
    if (!margin_finish(tb, ctx, run, margin_watchdog(run))) return;
    margin_check(tb, ctx, run);

    ctx.check(tb.done_rise_cycle() == done, "G %d: mbist_done in cycle %llu, model %llu", gap,
              as_ull(tb.done_rise_cycle()), as_ull(done));
    bool seen = false;
    for (const PinOp& op : tb.pin_ops(c))
      if (op.cycle == done + 1 && op.we && op.func && op.addr == write.waddr && op.margin == 0xA)
        seen = true;
    ctx.check(seen, "G %d: functional write of cycle %llu not at the pins in %llu at margin a", gap,
              as_ull(done), as_ull(done + 1));
    const Bits stored = tb.mem(c).peek(write.waddr, false).masked(shape_data_width(Shape::C));
    ctx.check(stored == write.wdata, "G %d: word 0x%x holds %s after the functional write", gap,
              write.waddr, stored.to_hex(128).c_str());
    if (ctx.failures()) return;
  }
}

// ============================================================================
// MARGIN zero
// ============================================================================
// A new random functional margin every cycle on every instance: the margin
// pins stay the plain pipeline and the run is that of a group without a sweep.
SMB_TEST(margin_zero_functional_pipeline, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0x5851F42D4C957F2Dull + 23);
  // faults on shape C only, so no RA slice has work and the count is exact
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    tb.mem(inst).clear_faults();
    if (tb.shape_of(inst) == Shape::C)
      tb.mem(inst).add_fault(stuck_pin_fault(tb.mem(inst), static_cast<uint32_t>(random() % 16),
                                             static_cast<int>(random() % 64),
                                             static_cast<int>(random() & 1)));
  }

  // pins of cycle n against the input of cycle n - 1
  std::vector<int> last(static_cast<size_t>(tb.num_inst()), -1);
  std::vector<uint64_t> last_cycle(static_cast<size_t>(tb.num_inst()), 0);
  uint64_t compared = 0;
  uint64_t differ = 0;
  uint64_t changes = 0;
  tb.set_margin_monitor([&](int inst, uint64_t cycle, bool, int margin) {
    const size_t k = static_cast<size_t>(inst);
    if (last[k] >= 0 && last_cycle[k] + 1 == cycle) {
      ++compared;
      if (margin != last[k] && differ++ == 0)
        ctx.fail("inst %d: margin pins %x in cycle %llu, functional input %x in the cycle before",
                 inst, static_cast<unsigned>(margin), as_ull(cycle), static_cast<unsigned>(last[k]));
    }
    changes += last[k] >= 0 && tb.func_margin(inst) != last[k] ? 1 : 0;
    last[k] = tb.func_margin(inst);
    last_cycle[k] = cycle;
  });
  tb.func_margin_random(all_mask(tb));

  MarginRun run;
  run.plan = march_group(3, 0, everyone(tb), 2);
  run.plan.bg_count = 2;
  run.plan.bg_kind[1] = 3;
  run.sweep.mask = 0;
  run.sweep.gap = 1;
  for (int s = 0; s < 4; ++s) run.sweep.table[s] = 0xF00Du + static_cast<uint32_t>(s);
  if (!margin_run(tb, ctx, run)) return;
  tb.tick(20);
  tb.func_margin_random(0);
  MarginChecks checks;
  checks.margin = false;
  margin_check(tb, ctx, run, checks);

  // the count of a group without a sweep
  uint64_t run_cost = 0;
  for (int inst : run.plan.members)
    run_cost = std::max(run_cost, lane_cost(march_lane_cfg(run.plan, tb.shape_of(inst))));
  ctx.check(tb.done_rise_cycle() == run.s + run_cost - 1 + kDoneDelay,
            "mbist_done in %llu, plain count %llu", as_ull(tb.done_rise_cycle()),
            as_ull(run.s + run_cost - 1 + kDoneDelay));
  const uint64_t cycles = tb.cycle() - run.invoke_cycle;
  const uint64_t count = static_cast<uint64_t>(tb.num_inst());
  ctx.check(compared + 8 * count >= cycles * count && differ == 0 &&
                changes > compared / 2,
            "%llu cycle pairs compared over %llu cycles, %llu differ, %llu input changes",
            as_ull(compared), as_ull(cycles), as_ull(differ), as_ull(changes));
  tb.set_margin_monitor(nullptr);
}

// ============================================================================
// Leading PAUSE
// ============================================================================
// Every step of a program that starts with PAUSE c has its first op G + c
// idle cycles after the change, and the count stays exact.
SMB_TEST(margin_user_leading_pause, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  const int pause = 7;
  const std::vector<int> members = {tb.first_of(Shape::A), tb.first_of(Shape::B),
                                    tb.first_of(Shape::C), tb.first_of(Shape::D)};
  for (int inst : members) tb.mem(inst).clear_faults();
  MarginRun run;
  run.plan = march_group(2, 14, members, 2);
  run.plan.prog = reg::PROG_USER;
  run.plan.ucode = {encode_pause(static_cast<uint32_t>(pause)),
                    encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                    encode_element(AddrOrder::RowFast, false, parse_ops("r0,w1")),
                    encode_element(AddrOrder::ColumnFast, true, parse_ops("r1,w0")), encode_end()};
  run.sweep.mask = 0xD;
  run.sweep.gap = 3;
  for (int s = 0; s < 4; ++s) run.sweep.table[s] = 0x8421u << s;
  for (int inst : members) tb.set_func_margin(inst, 0x6);
  if (!margin_run(tb, ctx, run)) return;
  margin_check(tb, ctx, run);

  for (int inst : members) {
    if (tb.shape_of(inst) == Shape::D) continue;
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    for (const MarginChange& change : tb.margin_changes(inst)) {
      if (change.value == 0x6) continue;
      uint64_t next = 0;
      for (const PinOp& op : pins)
        if (op.cycle > change.cycle) {
          next = op.cycle;
          break;
        }
      ctx.check(next == change.cycle + run.sweep.gap + pause,
                "inst %d: first op %llu cycles after the change in %llu, expected G + %d",
                inst, as_ull(next - change.cycle), as_ull(change.cycle), pause);
    }
  }

  const LaneCfg plain = march_lane_cfg(run.plan, Shape::A);
  const uint64_t run_cost = lane_cost(plain);
  const uint64_t e = run.s + 3 * run_cost + 2 * (run.sweep.gap - 1) - 1;
  ctx.check(tb.done_rise_cycle() == e + kDoneDelay, "mbist_done in %llu, formula %llu",
            as_ull(tb.done_rise_cycle()), as_ull(e + kDoneDelay));
}

// ============================================================================
// Reset inside a step
// ============================================================================
// rst_n low in cycle m resets the domain at edge m + 3: from then on the
// pins carry the functional margin, and a register access presented in the
// first cycle after the reset is served.
SMB_TEST(margin_reset_in_step, CFG_REDUCED) {
  ctx.check(wait_repair_ready(tb, kReadyWait), "repair_ready low");
  std::mt19937_64 random(ctx.seed * 0xD1B54A32D192ED03ull + 31);
  const int functional = 0x9;
  const std::vector<int> members = {tb.first_of(Shape::A), tb.first_of(Shape::B),
                                    tb.first_of(Shape::C), tb.first_of(Shape::D)};
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    tb.mem(inst).clear_faults();
    tb.set_func_margin(inst, functional);
  }
  MarginRun run;
  run.plan = march_group(1, 10, members, 3);
  run.sweep.mask = 0xF;
  run.sweep.gap = 3;
  for (int s = 0; s < 4; ++s) run.sweep.table[s] = 0x3C5Au;
  margin_program(tb, ctx, run);
  margin_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const MarginSpan& span = run.lane.at(static_cast<int>(Shape::A)).spans[1];
  tick_to(tb, run.s + span.start + 1 + random() % (span.end - span.start - 2));
  const uint64_t m = tb.cycle();
  tb.set_rst_n(false);
  tb.tick(5);
  const uint64_t f = tb.cycle();
  tb.set_rst_n(true);
  tick_to(tb, f + 2);

  // setup in f + 2, so the access phase starts in f + 3, the first cycle out of reset
  tb.apb_start(false, margin_reg::GAP, 0);
  while (tb.apb_busy()) tb.tick();
  ctx.check(tb.reset_exit_cycle() == f + 3, "domain left reset at %llu, expected %llu",
            as_ull(tb.reset_exit_cycle()), as_ull(f + 3));
  ctx.check(!tb.apb_last_err() && tb.apb_last_rdata() == 4 && tb.apb_last_waits() == 2,
            "MARGIN_GAP read at the reset exit: PSLVERR %d, 0x%08x, %d wait states",
            tb.apb_last_err(), tb.apb_last_rdata(), tb.apb_last_waits());
  for (unsigned nibble : margin_read_fail(tb, ctx))
    ctx.check(nibble == 0, "MARGIN_FAIL not cleared by the reset");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(run.plan.group), "GROUP_CFG") == 0,
            "GROUP_CFG not cleared by the reset");

  for (int k = 0; k < 2000 && !tb.repair_ready(); ++k) tb.tick();
  if (!ctx.check(tb.repair_ready(), "repair_ready did not rise after the reset")) return;
  const uint64_t mismatches = tb.func_mismatches();
  tb.func_traffic(all_mask(tb), 0.5);
  tb.tick(500);
  tb.func_traffic(0, 0.0);
  tb.tick(4);
  ctx.check(tb.func_mismatches() == mismatches, "%llu functional path mismatches after the reset",
            as_ull(tb.func_mismatches() - mismatches));

  // from the reset edge on the pins never leave the functional value
  for (int inst = 0; inst < tb.num_inst(); ++inst) {
    int value = -1;
    bool functional_from_reset = true;
    for (const MarginChange& change : tb.margin_changes(inst)) {
      if (change.cycle <= m + 3) value = change.value;
      else functional_from_reset = false;
    }
    const bool member = std::find(members.begin(), members.end(), inst) != members.end();
    ctx.check(functional_from_reset && (!member || value == functional),
              "inst %d: margin pins %x at the reset edge, %zu changes since the invoke", inst,
              static_cast<unsigned>(value), tb.margin_changes(inst).size());
    ctx.check(first_test_op(tb, inst, m + 3) == kSchedNever, "inst %d: test op after the reset",
              inst);
    for (const PinOp& op : tb.pin_ops(inst))
      if (op.cycle > m + 3 && op.margin != functional) {
        ctx.fail("inst %d: op in cycle %llu at margin %x", inst, as_ull(op.cycle),
                 static_cast<unsigned>(op.margin));
        break;
      }
  }

  // a sweep after the reset runs as any other
  MarginRun again;
  again.plan = march_group(0, 2, members, 2);
  again.sweep.mask = 0x6;
  again.sweep.gap = 1;
  for (int s = 0; s < 4; ++s) again.sweep.table[s] = 0x1234u;
  if (!margin_run(tb, ctx, again)) return;
  margin_check(tb, ctx, again);
}
