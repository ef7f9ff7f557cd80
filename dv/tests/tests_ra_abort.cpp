// ============================================================================
// tests_ra_abort.cpp : RA result of a group aborted in mid-test
// ============================================================================
#include <cstdint>

#include "../../sw/smb_regs.h"
#include "apb_checked.h"
#include "march_util.h"
#include "repair_util.h"
#include "runner.h"
#include "tb.h"

namespace {

constexpr int kRowBits = 3;
// far into the first read element of the main pass, far from its end
constexpr int kCyclesBeforeAbort = 400;

bool bit_set(uint32_t value, int bit) { return (value >> bit) & 1u; }

}  // namespace

// An aborted group's slice skips the final allocation and reads incomplete
// with the repair register's entries alone, until RA is cleared.
SMB_TEST(ra_abort_reads_incomplete, CFG_REDUCED) {
    const int inst = 0;
    const int other = 1;
    tb.mem(inst).add_fault(stuck_main(tb.mem(inst), 3u << 3 | 2u, 20, 1));
    ctx.check(wait_repair_ready(tb, 20000), "repair_ready low after the initial reset");

    MarchRun run;
    run.plan = march_group(0, 0, {inst}, kRowBits);
    march_program(tb, ctx, run.plan);
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 4000)) return;
    tb.tick(kCyclesBeforeAbort);
    if (!ctx.check(tb.busy(), "the group ended before the abort")) return;
    ctx.check(!tb.dyn_fail_cycles(inst).empty(), "no fail of instance %d before the abort", inst);

    apb_write_ok(tb, ctx, SMB_CMD, SMB_CMD_ABORT, "CMD.ABORT");
    if (!ctx.check(tb.run_until_done(100), "no mbist_done after the abort")) return;
    const uint32_t status = apb_read_ok(tb, ctx, SMB_STATUS, "STATUS");
    ctx.check((status & SMB_ST_DONE) && (status & SMB_ST_ABORTED), "STATUS 0x%08x, expected DONE and ABORTED",
              status);

    const RaRegs aborted = read_ra(tb, ctx, inst);
    ctx.check(SMB_RAR_STATE(aborted.result) == SMB_RA_INCOMPLETE && !(aborted.result & SMB_RAR_BUSY),
              "RA_RESULT 0x%08x of the aborted instance, expected state incomplete and not busy", aborted.result);
    ctx.check(SMB_RAR_ROW_EN(aborted.result) == 0 && SMB_RAR_COL_EN(aborted.result) == 0,
              "RA_RESULT 0x%08x enables lines that the repair register does not hold", aborted.result);
    ctx.check(!bit_set(apb_read_ok(tb, ctx, SMB_RA_REPAIRED_LO, "RA_REPAIRED_LO"), inst) &&
                  !bit_set(apb_read_ok(tb, ctx, SMB_RA_UNREP_LO, "RA_UNREP_LO"), inst),
              "an incomplete instance is reported repaired or unrepairable");

    const RaRegs idle = read_ra(tb, ctx, other);
    ctx.check(SMB_RAR_STATE(idle.result) == SMB_RA_CLEAN, "RA_RESULT 0x%08x of an instance outside the group",
              idle.result);

    apb_write_ok(tb, ctx, SMB_RA_CMD, SMB_RA_CMD_CLEAR, "RA_CMD.CLEAR");
    tb.tick(4);
    const RaRegs cleared = read_ra(tb, ctx, inst);
    ctx.check(SMB_RAR_STATE(cleared.result) == SMB_RA_CLEAN && SMB_RAR_ROW_EN(cleared.result) == 0 &&
                  SMB_RAR_COL_EN(cleared.result) == 0,
              "RA_RESULT 0x%08x after RA_CMD.CLEAR, expected clean with no line", cleared.result);
}
