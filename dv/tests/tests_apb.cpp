// ============================================================================
// tests_apb.cpp : APB register access, reset values and refusals
// ============================================================================
#include <string>
#include <vector>

#include "apb_checked.h"
#include "runner.h"
#include "tb.h"

namespace {

// The boot load of a blank fuse array ends well within 1,000 cycles, see the
// bound of the boot load in the specification.
void wait_repair_ready(Tb& tb, TestCtx& ctx) {
    for (int k = 0; k < 1000 && !tb.repair_ready(); ++k) tb.tick();
    ctx.check(tb.repair_ready(), "repair_ready did not rise within 1000 cycles of reset");
}

struct Expected {
    uint16_t addr;
    uint32_t value;
    std::string name;
};

std::vector<Expected> reset_values() {
    std::vector<Expected> list = {
        {reg::ID, reg::ID_VALUE, "ID"},
        {reg::CMD, 0, "CMD"},
        {reg::HOLD, 0, "HOLD"},
        {reg::STATUS, reg::ST_REPAIR_READY, "STATUS"},
        {reg::BUDGET, 0x0000FFFF, "BUDGET"},
        {reg::ACTIVE_WEIGHT, 0, "ACTIVE_WEIGHT"},
        {reg::GROUP_ENABLE, 0, "GROUP_ENABLE"},
        {reg::GROUP_DONE, 0, "GROUP_DONE"},
        {reg::GROUP_FAIL, 0, "GROUP_FAIL"},
        {reg::GROUP_ERROR, 0, "GROUP_ERROR"},
        {reg::GROUP_ABORTED, 0, "GROUP_ABORTED"},
        {reg::GROUP_STARTED, 0, "GROUP_STARTED"},
        {reg::INST_FAIL_LO, 0, "INST_FAIL_LO"},
        {reg::INST_FAIL_HI, 0, "INST_FAIL_HI"},
        {reg::SPARE_FAIL_LO, 0, "SPARE_FAIL_LO"},
        {reg::SPARE_FAIL_HI, 0, "SPARE_FAIL_HI"},
    };
    for (int g = 0; g < 16; ++g) list.push_back({reg::group_cfg(g), 0, "GROUP_CFG[" + std::to_string(g) + "]"});
    for (int i = 0; i < NUM_INST; ++i) list.push_back({reg::inst_cfg(i), 0, "INST_CFG[" + std::to_string(i) + "]"});
    for (int c = 0; c < NUM_CTRL; ++c) {
        std::string block = "CTRL[" + std::to_string(c) + "].";
        list.push_back({reg::bg_count(c), 1, block + "BG_COUNT"});
        list.push_back({reg::lfsr_seed(c), 1, block + "LFSR_SEED"});
        list.push_back({reg::bg_list(c), 0, block + "BG_LIST"});
        list.push_back({reg::ctrl_status(c), 0, block + "STATUS"});
    }
    //                                 ROW  COL        TWIST     MIRROR    SCR_ROW    SCR_COL
    list.push_back({reg::topo(0), 10 | (3 << 4) | (0 << 8) | (1 << 9) | (1 << 10) | (0 << 11), "TOPO[A]"});
    list.push_back({reg::topo(1),  9 | (2 << 4) | (1 << 8) | (1 << 9) | (0 << 10) | (1 << 11), "TOPO[B]"});
    list.push_back({reg::topo(2),  7 | (2 << 4) | (0 << 8) | (1 << 9) | (0 << 10) | (0 << 11), "TOPO[C]"});
    list.push_back({reg::topo(3),  9 | (3 << 4) | (0 << 8) | (0 << 9) | (0 << 10) | (0 << 11), "TOPO[D]"});
    return list;
}


// write that must be refused and leave the register as it was
void write_refused(Tb& tb, TestCtx& ctx, uint16_t addr, uint32_t data, const char* why, bool readable = true,
                   uint8_t strb = 0xF) {
    uint32_t before = readable ? apb_read_ok(tb, ctx, addr) : 0;
    bool err = false;
    tb.apb_write(addr, data, &err, strb);
    ctx.check(err, "write 0x%08x to 0x%03x (%s) not refused", data, addr, why);
    ctx.check(tb.apb_last_rdata() == 0, "refused write at 0x%03x returned PRDATA 0x%08x", addr,
              tb.apb_last_rdata());
    if (readable) {
        uint32_t after = apb_read_ok(tb, ctx, addr);
        ctx.check(after == before, "refused write (%s) changed 0x%03x from 0x%08x to 0x%08x", why, addr, before,
                  after);
    }
}

void unmapped(Tb& tb, TestCtx& ctx, uint16_t addr, const char* why) {
    bool err = false;
    uint32_t v = tb.apb_read(addr, &err);
    ctx.check(err, "read of 0x%04x (%s) not refused", addr, why);
    ctx.check(v == 0, "refused read of 0x%04x returned 0x%08x", addr, v);
    tb.apb_write(addr, 0xFFFFFFFFu, &err);
    ctx.check(err, "write of 0x%04x (%s) not refused", addr, why);
}

// ============================================================================
// Tests
// ============================================================================
SMB_TEST(apb_id_register, CFG_BOTH) {
    ctx.check(apb_read_ok(tb, ctx, reg::ID) == reg::ID_VALUE, "ID reads 0x%08x", tb.apb_last_rdata());

    // address bits 1:0 are ignored
    for (uint16_t low = 1; low < 4; ++low)
        ctx.check(apb_read_ok(tb, ctx, uint16_t(reg::ID | low)) == reg::ID_VALUE, "ID at byte offset %u reads 0x%08x",
                  low, tb.apb_last_rdata());

    // back-to-back reads without idle cycles
    for (int i = 0; i < 4; ++i) {
        tb.apb_start(false, reg::ID, 0);
        while (tb.apb_busy()) tb.tick();
        ctx.check(!tb.apb_last_err() && tb.apb_last_rdata() == reg::ID_VALUE, "back-to-back ID read %d", i);
        ctx.check(tb.apb_last_waits() == 2, "ID read %d took %d wait states without TAP traffic", i,
                  tb.apb_last_waits());
    }
}

SMB_TEST(apb_reset_values, CFG_BOTH) {
    // the boot load of the blank fuse array is still running
    const uint32_t early = apb_read_ok(tb, ctx, reg::STATUS);
    ctx.check(early == 0, "STATUS reads 0x%08x during the boot load, expected 0", early);
    wait_repair_ready(tb, ctx);
    for (const Expected& e : reset_values()) {
        uint32_t v = apb_read_ok(tb, ctx, e.addr);
        ctx.check(v == e.value, "%s (0x%03x) resets to 0x%08x, expected 0x%08x", e.name.c_str(), e.addr, v, e.value);
    }
}

SMB_TEST(apb_ucode_reset_value, CFG_REDUCED) {
    int wrong = 0;
    for (int c = 0; c < NUM_CTRL; ++c)
        for (int k = 0; k < 64; ++k) {
            uint32_t v = apb_read_ok(tb, ctx, reg::ucode(c, k));
            if (v != 0 && wrong++ < 4) ctx.fail("UCODE[%d][%d] resets to 0x%08x", c, k, v);
        }
}

// The store itself is not reset, so words written before a reset must read
// zero from the first access after it, while the clear is still walking.
// A byte write to a word the clear has not reached yet, in the first cycles
// after reset, merges into zero and survives the clear.
SMB_TEST(apb_ucode_write_during_clear, CFG_REDUCED) {
    for (int k = 48; k < 64; ++k) tb.apb_write(reg::ucode(1, k), 0xA5A5A5A5u);
    tb.reset();
    tb.apb_write(reg::ucode(1, 62), 0x11223344u, nullptr, 0x1);
    tb.apb_write(reg::ucode(1, 63), 0x55667788u, nullptr, 0xC);
    tb.tick(80);
    ctx.check(apb_read_ok(tb, ctx, reg::ucode(1, 62)) == 0x00000044u, "UCODE[1][62] after a strobe-0 write in the clear");
    ctx.check(apb_read_ok(tb, ctx, reg::ucode(1, 63)) == 0x55660000u, "UCODE[1][63] after a strobe-2,3 write in the clear");
    ctx.check(apb_read_ok(tb, ctx, reg::ucode(1, 61)) == 0u, "UCODE[1][61] cleared");
}

SMB_TEST(apb_ucode_read_during_clear, CFG_REDUCED) {
    for (int c = 0; c < NUM_CTRL; ++c)
        for (int k = 40; k < 64; ++k) tb.apb_write(reg::ucode(c, k), 0xA5A50000u | (c << 8) | k);
    ctx.check(apb_read_ok(tb, ctx, reg::ucode(2, 63)) == 0xA5A5023Fu, "written word reads back");

    tb.reset();
    int wrong = 0;
    for (int c = NUM_CTRL - 1; c >= 0; --c)
        for (int k = 63; k >= 60; --k) {
            uint32_t v = apb_read_ok(tb, ctx, reg::ucode(c, k));
            if (v != 0 && wrong++ < 4) ctx.fail("UCODE[%d][%d] reads 0x%08x during the clear", c, k, v);
        }
    tb.tick(80);
    for (int c = 0; c < NUM_CTRL; ++c)
        for (int k = 40; k < 64; ++k) {
            uint32_t v = apb_read_ok(tb, ctx, reg::ucode(c, k));
            if (v != 0 && wrong++ < 8) ctx.fail("UCODE[%d][%d] reads 0x%08x after the clear", c, k, v);
        }
}

// Each INST_CFG byte lane holds its own fields, so a strobe keeps the others.
SMB_TEST(apb_pstrb_inst_cfg, CFG_BOTH) {
    const uint16_t cfg = reg::inst_cfg(1);
    tb.apb_write(cfg, 0x0000A531u);
    ctx.check(apb_read_ok(tb, ctx, cfg) == 0x0000A531u, "full write reads 0x%08x", tb.apb_last_rdata());
    tb.apb_write(cfg, 0x00005C70u, nullptr, 0x2);
    ctx.check(apb_read_ok(tb, ctx, cfg) == 0x00005C31u, "weight lane alone reads 0x%08x", tb.apb_last_rdata());
    tb.apb_write(cfg, 0x0000FF20u, nullptr, 0x1);
    ctx.check(apb_read_ok(tb, ctx, cfg) == 0x00005C20u, "enable and group lane alone reads 0x%08x",
              tb.apb_last_rdata());
}

SMB_TEST(apb_pstrb_merge, CFG_BOTH) {
    const uint16_t seed = reg::lfsr_seed(1);
    tb.apb_write(seed, 0x11223344u);
    ctx.check(apb_read_ok(tb, ctx, seed) == 0x11223344u, "full write reads 0x%08x", tb.apb_last_rdata());

    const struct {
        uint8_t strb;
        uint32_t expect;
    } steps[] = {
        {0x5, 0x11BB33DDu},
        {0xA, 0xAABBCCDDu},
        {0x0, 0xAABBCCDDu},
        {0x8, 0xAABBCCDDu},
    };
    for (const auto& s : steps) {
        tb.apb_write(seed, 0xAABBCCDDu, nullptr, s.strb);
        uint32_t v = apb_read_ok(tb, ctx, seed);
        ctx.check(v == s.expect, "PSTRB 0x%x gives 0x%08x, expected 0x%08x", s.strb, v, s.expect);
    }
    tb.apb_write(seed, 0x00000000u, nullptr, 0x3);
    ctx.check(apb_read_ok(tb, ctx, seed) == 0xAABB0000u, "lower lanes cleared");

    // range checks apply to the merged value: BG_COUNT is 1 after reset
    const uint16_t count = reg::bg_count(2);
    bool err = true;
    tb.apb_write(count, 0x00000000u, &err, 0x0);
    ctx.check(!err, "BG_COUNT write with no lane refused although the merged value is 1");
    tb.apb_write(count, 0x00000500u, &err, 0x2);
    ctx.check(!err && apb_read_ok(tb, ctx, count) == 1, "BG_COUNT upper lane write");
    tb.apb_write(count, 0x00000100u, &err, 0x1);
    ctx.check(err, "BG_COUNT merged to 0 not refused");
    ctx.check(apb_read_ok(tb, ctx, count) == 1, "refused BG_COUNT write took effect");
    tb.apb_write(count, 0x00000008u, &err, 0x1);
    ctx.check(!err && apb_read_ok(tb, ctx, count) == 8, "BG_COUNT 8 accepted");

    // reserved bits read as zero
    tb.apb_write(reg::BUDGET, 0xFFFF1234u);
    ctx.check(apb_read_ok(tb, ctx, reg::BUDGET) == 0x1234u, "BUDGET reserved bits read 0x%08x", tb.apb_last_rdata());
}

SMB_TEST(apb_refused_unmapped, CFG_BOTH) {
    unmapped(tb, ctx, reg::inst_cfg(NUM_INST), "instance past the configuration");
    unmapped(tb, ctx, 0x0180, "gap after INST_CFG");
    unmapped(tb, ctx, uint16_t(reg::ctrl_base(0) + 0x10), "controller block gap");
    unmapped(tb, ctx, uint16_t(reg::ctrl_base(3) + 0x3C), "end of controller block 3");
    unmapped(tb, ctx, 0x0320, "after the MARGIN_FAIL registers");
    unmapped(tb, ctx, 0x03FC, "before the TOPO registers");
    unmapped(tb, ctx, 0x0424, "after MARGIN_GAP");
    unmapped(tb, ctx, 0x0480, "gap after the TOPO registers");
    unmapped(tb, ctx, 0x04FC, "gap before the ECC block");
    unmapped(tb, ctx, 0x1400, "UCODE past controller 3");
    unmapped(tb, ctx, 0x2000, "above the UCODE blocks");
    unmapped(tb, ctx, 0xFFFC, "top of the address space");
}

SMB_TEST(apb_refused_read_only, CFG_BOTH) {
    wait_repair_ready(tb, ctx);
    const uint16_t read_only[] = {reg::ID,          reg::STATUS,        reg::ACTIVE_WEIGHT, reg::GROUP_DONE,
                                  reg::GROUP_FAIL,  reg::GROUP_ERROR,   reg::GROUP_ABORTED, reg::GROUP_STARTED,
                                  reg::INST_FAIL_LO, reg::INST_FAIL_HI, reg::SPARE_FAIL_LO, reg::SPARE_FAIL_HI,
                                  reg::ctrl_status(0), reg::ctrl_status(3)};
    for (uint16_t addr : read_only) write_refused(tb, ctx, addr, 0xFFFFFFFFu, "read-only");
}

SMB_TEST(apb_refused_out_of_range, CFG_BOTH) {
    write_refused(tb, ctx, reg::bg_count(0), 0, "BG_COUNT 0");
    write_refused(tb, ctx, reg::bg_count(0), 9, "BG_COUNT 9");
    write_refused(tb, ctx, reg::bg_count(3), 15, "BG_COUNT 15");
    write_refused(tb, ctx, reg::bg_list(0), 5, "BG_LIST entry 0 kind 5");
    write_refused(tb, ctx, reg::bg_list(1), 7u << 28, "BG_LIST entry 7 kind 7");

    // PROG 3 is the built-in two-port program and is accepted
    bool prog_err = true;
    tb.apb_write(reg::group_cfg(0), reg::group_cfg_value(0, 3), &prog_err);
    ctx.check(!prog_err, "GROUP_CFG PROG 3 refused");
    ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(0)) == reg::group_cfg_value(0, 3),
              "GROUP_CFG PROG 3 not written");

    // TOPO ROW_BITS must be 1 up to the shape's row bits
    const int max_rows[4] = {10, 9, 7, 9};
    for (int s = 0; s < 4; ++s) {
        Topo t = default_topo(Shape(s));
        t.row_bits = 0;
        write_refused(tb, ctx, reg::topo(s), reg::topo_value(t), "TOPO ROW_BITS 0");
        t.row_bits = max_rows[s] + 1;
        write_refused(tb, ctx, reg::topo(s), reg::topo_value(t), "TOPO ROW_BITS above the shape");
        t.row_bits = 1;
        bool err = true;
        tb.apb_write(reg::topo(s), reg::topo_value(t), &err);
        ctx.check(!err, "TOPO[%d] ROW_BITS 1 refused", s);
        ctx.check((apb_read_ok(tb, ctx, reg::topo(s)) & 0xF) == 1, "TOPO[%d] ROW_BITS not written", s);
    }

    // CMD refusals: RESUME while the log is not built, INVOKE with ABORT,
    // RELEASE of a controller that does not wait
    write_refused(tb, ctx, reg::CMD, reg::cmd_resume(0), "CMD RESUME", false);
    write_refused(tb, ctx, reg::CMD, reg::CMD_INVOKE | reg::CMD_ABORT, "CMD INVOKE with ABORT", false);
    write_refused(tb, ctx, reg::CMD, reg::cmd_release(2), "CMD RELEASE without pause", false);
    ctx.check((apb_read_ok(tb, ctx, reg::STATUS) & (reg::ST_BUSY | reg::ST_DONE)) == 0, "a refused CMD started a run");

    // ABORT alone is not refused when idle, it has no effect
    bool err = true;
    tb.apb_write(reg::CMD, reg::CMD_ABORT, &err);
    ctx.check(!err, "CMD ABORT while idle refused");
    ctx.check(apb_read_ok(tb, ctx, reg::STATUS) == reg::ST_REPAIR_READY, "CMD ABORT while idle changed STATUS to 0x%08x",
              tb.apb_last_rdata());
}

SMB_TEST(apb_refused_block_gaps, CFG_BOTH) {
    // gaps inside the log and ROM signature blocks, and ROMs past NUM_D
    const uint16_t gaps[] = {0x0818, 0x081C, 0x0838, 0x0900, 0x09FC,
                             uint16_t(0x0C00 + 0x10 * NUM_D), uint16_t(0x0C0C + 0x10 * NUM_D), 0x0DFC};
    for (uint16_t a : gaps) unmapped(tb, ctx, a, "unmapped offset inside a block");

    // offsets of the repair block that hold no register
    const uint16_t repair_gaps[] = {0x0A24, 0x0A28, 0x0A2C, 0x0A40, 0x0A44, 0x0A80, 0x0BFC};
    for (uint16_t a : repair_gaps) unmapped(tb, ctx, a, "repair block gap");
}

}  // namespace
