// ============================================================================
// tests_release.cpp : release refused during a log stop
// ============================================================================
#include "../../sw/smb_regs.h"
#include "apb_checked.h"
#include "log_util.h"
#include "march_util.h"
#include "runner.h"
#include "tb.h"

// A log stop raises mbist_paused without any lane waiting for a release, so
// CMD.RELEASE of that controller must still be refused. RESUME then ends the
// stop and the run finishes.
SMB_TEST(release_refused_during_log_stop, CFG_REDUCED) {
    const int ctrl = 2;
    MarchGroup group = march_group(ctrl, 3, {1}, 2);
    group.prog = SMB_PROG_USER;
    group.ucode = log_read_program(8);
    log_stick_io(tb, 1, group, 9);

    LogRun run;
    run.plan.groups = {group};
    run.plan.mode = LogMode::Stop;
    run.plan.diag_inst = 1;
    run.plan.stop_count = 3;
    log_program(tb, ctx, run.plan);
    log_invoke(tb, ctx, run);

    uint64_t waited = 0;
    while (((tb.paused() >> ctrl) & 1u) == 0 && waited < 4000) {
        tb.tick();
        ++waited;
    }
    if (!ctx.check(((tb.paused() >> ctrl) & 1u) != 0, "no log stop within 4000 cycles")) return;
    const uint32_t log_status = apb_read_ok(tb, ctx, SMB_LOG_STATUS, "LOG_STATUS");
    ctx.check((log_status & SMB_LST_STOPPED(ctrl)) != 0, "LOG_STATUS 0x%08x without STOPPED", log_status);
    const uint32_t ctrl_status = apb_read_ok(tb, ctx, SMB_CTRL_STATUS(ctrl), "controller STATUS");
    ctx.check((ctrl_status & SMB_CST_PAUSED) == 0, "controller STATUS 0x%08x shows a wait", ctrl_status);

    bool err = false;
    tb.apb_write(SMB_CMD, SMB_CMD_RELEASE(ctrl), &err);
    ctx.check(err, "RELEASE accepted during a log stop");

    for (int resumes = 0; resumes < 64 && !tb.done(); ++resumes) {
        while (((tb.paused() >> ctrl) & 1u) == 0 && !tb.done()) tb.tick();
        if (tb.done()) break;
        std::vector<RecordBeats> drained;
        log_drain(tb, ctx, drained);
        bool resume_err = false;
        tb.apb_write(SMB_CMD, SMB_CMD_RESUME(ctrl), &resume_err);
        ctx.check(!resume_err, "RESUME refused while stopped");
        tb.tick(8);
    }
    ctx.check(tb.run_until_done(200000), "run did not finish after the resumes");
}
