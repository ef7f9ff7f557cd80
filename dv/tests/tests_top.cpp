// ============================================================================
// tests_top.cpp : functional path, mid-traffic reset, March C+ smoke
// ============================================================================
#include <algorithm>
#include <map>
#include <string>
#include <utility>
#include <vector>

#include "runner.h"
#include "tb.h"

namespace {

// ============================================================================
// Helpers
// ============================================================================
uint64_t all_instances() { return NUM_INST >= 64 ? ~0ull : (1ull << NUM_INST) - 1; }

void set_row_bits(Tb& tb, Shape s, int row_bits) {
    Topo t = default_topo(s);
    t.row_bits = row_bits;
    tb.apb_write(reg::topo(int(s)), reg::topo_value(t));
}

// one enabled group with a built-in or user program
void setup_group(Tb& tb, int group, int ctrl, int prog, uint64_t members, int weight = 1) {
    for (int i = 0; i < NUM_INST; ++i)
        if ((members >> i) & 1u) tb.apb_write(reg::inst_cfg(i), reg::inst_cfg_value(true, group, weight));
    tb.apb_write(reg::group_cfg(group), reg::group_cfg_value(ctrl, prog));
    uint32_t enable = tb.apb_read(reg::GROUP_ENABLE);
    tb.apb_write(reg::GROUP_ENABLE, enable | (1u << group));
}

size_t count_ops(const std::vector<PinOp>& ops, bool func, uint64_t from = 0, uint64_t to = ~0ull) {
    return size_t(std::count_if(ops.begin(), ops.end(), [&](const PinOp& op) {
        return op.func == func && op.cycle >= from && op.cycle <= to;
    }));
}

// first and last cycle of test operations, {0, 0} when none
std::pair<uint64_t, uint64_t> test_span(const std::vector<PinOp>& ops) {
    uint64_t first = 0, last = 0;
    for (const PinOp& op : ops) {
        if (op.func) continue;
        if (first == 0) first = op.cycle;
        last = op.cycle;
    }
    return {first, last};
}

// ============================================================================
// Functional path
// ============================================================================
SMB_TEST(func_path_test_off, CFG_BOTH) {
    const uint64_t cycles = build_config() == CFG_FULL ? 1500 : 4000;
    const double p = 0.6;
    tb.clear_monitors();
    uint64_t start = tb.cycle();
    tb.func_traffic(all_instances(), p);
    tb.tick(int(cycles));
    tb.func_traffic(0, 0.0);
    tb.tick(4);

    ctx.check(tb.func_mismatches() == 0, "%llu functional path mismatches", (unsigned long long)tb.func_mismatches());
    for (int i = 0; i < NUM_INST; ++i) {
        const std::vector<PinOp>& ops = tb.pin_ops(i);
        size_t test_ops = count_ops(ops, false);
        size_t reads = size_t(std::count_if(ops.begin(), ops.end(), [](const PinOp& op) { return !op.we; }));
        ctx.check(test_ops == 0, "instance %d: %zu operations that match no functional request", i, test_ops);
        // about p of the cycles carry a request; a dropped path shows far fewer
        ctx.check(ops.size() >= size_t(0.4 * double(cycles)), "instance %d: only %zu operations in %llu cycles", i,
                  ops.size(), (unsigned long long)(tb.cycle() - start));
        ctx.check(reads > 0, "instance %d: no reads", i);
        if (tb.shape_of(i) != Shape::D) {
            bool wrote = std::any_of(ops.begin(), ops.end(), [](const PinOp& op) { return op.we; });
            ctx.check(wrote, "instance %d: no writes", i);
        }
    }
}

// Group 0 runs March C+ on the first A and the first B instance while every
// other instance carries functional traffic. After the run all of them do.
SMB_TEST(func_path_outside_running_group, CFG_REDUCED) {
    const int inst_a = tb.first_of(Shape::A);
    const int inst_b = tb.first_of(Shape::B);
    const uint64_t members = (1ull << inst_a) | (1ull << inst_b);

    set_row_bits(tb, Shape::A, 2);
    set_row_bits(tb, Shape::B, 1);
    setup_group(tb, 0, 0, reg::PROG_MARCH_CP, members);
    tb.clear_monitors();
    tb.func_traffic(all_instances(), 0.5);

    tb.apb_write(reg::CMD, reg::CMD_INVOKE);
    bool finished = tb.run_until_done(200000);
    ctx.check(finished, "run did not finish");
    uint64_t done_cycle = tb.done_rise_cycle();
    ctx.check(!tb.fail(), "mbist_fail set by a run without faults");

    auto span_a = test_span(tb.pin_ops(inst_a));
    ctx.check(span_a.first != 0, "no test operations on instance %d", inst_a);
    ctx.check(count_ops(tb.pin_ops(inst_b), false) > 0, "no test operations on instance %d", inst_b);

    for (int i = 0; i < NUM_INST; ++i) {
        const std::vector<PinOp>& ops = tb.pin_ops(i);
        if ((members >> i) & 1u) {
            // a functional write during the run would be a request that got through
            size_t leaked = size_t(std::count_if(ops.begin(), ops.end(), [&](const PinOp& op) {
                return op.func && op.we && op.cycle >= span_a.first && op.cycle <= span_a.second;
            }));
            ctx.check(leaked == 0, "instance %d: %zu functional writes reached the macro during the run", i, leaked);
        } else {
            ctx.check(count_ops(ops, false) == 0, "instance %d outside the group saw test operations", i);
            ctx.check(count_ops(ops, true, span_a.first, span_a.second) > 0,
                      "instance %d: no functional operations while the group ran", i);
        }
    }

    // after done every instance is functional again
    tb.clear_monitors();
    tb.tick(1500);
    tb.func_traffic(0, 0.0);
    tb.tick(4);
    for (int i = 0; i < NUM_INST; ++i) {
        ctx.check(count_ops(tb.pin_ops(i), false) == 0, "instance %d: non-functional operations after done", i);
        ctx.check(count_ops(tb.pin_ops(i), true) > 300, "instance %d: functional traffic missing after done", i);
    }
    ctx.check(tb.func_mismatches() == 0, "%llu functional path mismatches", (unsigned long long)tb.func_mismatches());
    ctx.note("run finished in cycle %llu", (unsigned long long)done_cycle);
}

// ============================================================================
// Reset in mid-traffic
// ============================================================================
// rst_n goes low in cycle m and high in cycle f. The domain resets at edges
// m+3 .. f+2, the internal reset is high from cycle f+2, and repair_ready
// rises when the boot load of the blank fuse array ends.
SMB_TEST(reset_mid_traffic_and_run, CFG_REDUCED) {
    const int member = tb.first_of(Shape::A);
    const int dropped_inst = member + 1;
    const int served_inst = member + 2;

    set_row_bits(tb, Shape::A, 3);
    setup_group(tb, 0, 0, reg::PROG_MARCH_CP, 1ull << member);
    tb.func_traffic(all_instances(), 0.5);
    tb.apb_write(reg::CMD, reg::CMD_INVOKE);

    // wait until the group is well under way
    for (int i = 0; i < 20000 && count_ops(tb.pin_ops(member), false) < 200; ++i) tb.tick();
    ctx.check(count_ops(tb.pin_ops(member), false) >= 200, "group did not start");
    ctx.check(tb.busy(), "mbist_busy low during the run");
    tb.clear_monitors();

    // reset pulse with per-cycle samples of repair_ready and mbist_busy, which
    // the harness reports for the cycle before cycle()
    const int low_cycles = 6;
    const uint64_t m = tb.cycle();
    std::map<uint64_t, std::pair<bool, bool>> seen;
    unsigned paused_seen = 0;
    tb.set_rst_n(false);
    for (int k = 0; k < low_cycles; ++k) {
        tb.tick();
        seen[tb.cycle() - 1] = {tb.repair_ready(), tb.busy()};
    paused_seen |= tb.paused();
    }
    const uint64_t f = tb.cycle();
    tb.set_rst_n(true);
    tb.tick();
    seen[tb.cycle() - 1] = {tb.repair_ready(), tb.busy()};
    paused_seen |= tb.paused();

    // cycle f+1: APB setup, so the access phase opens in the first cycle after the internal reset
    ctx.check(tb.cycle() == f + 1, "cycle bookkeeping");
    tb.func_traffic(0, 0.0);
    tb.apb_start(false, reg::ID, 0);
    tb.tick();

    // cycle f+2: functional read on an instance outside the group, dropped
    Tb::FuncReq read;
    read.rd = true;
    read.raddr = 0x155;
    tb.func_request(dropped_inst, read);
    seen[tb.cycle() - 1] = {tb.repair_ready(), tb.busy()};
    paused_seen |= tb.paused();
    tb.tick();

    // cycle f+3: the boot load runs, so a functional write is dropped
    seen[tb.cycle() - 1] = {tb.repair_ready(), tb.busy()};
    paused_seen |= tb.paused();
    Tb::FuncReq early;
    early.wr = true;
    early.waddr = 0x0A5;
    early.wmask = Bits::ones(72);
    early.wdata = Bits(0x0FEDCBA987654321ull);
    tb.func_request(served_inst, early);
    tb.tick();
    seen[tb.cycle() - 1] = {tb.repair_ready(), tb.busy()};
    paused_seen |= tb.paused();
    for (int i = 0; i < 20 && tb.apb_busy(); ++i) tb.tick();

    // the first cycle with repair_ready high serves a functional write
    for (int i = 0; i < 1000 && !tb.repair_ready(); ++i) {
        tb.tick();
        paused_seen |= tb.paused();
    }
    ctx.check(tb.repair_ready(), "repair_ready did not rise within 1000 cycles of the reset");
    const uint64_t ready = tb.cycle() - 1;
    Tb::FuncReq write;
    write.wr = true;
    write.waddr = 0x0AA;
    write.wmask = Bits::ones(72);
    write.wdata = Bits(0x0123456789ABCDEFull);
    const uint64_t write_cycle = tb.cycle();
    tb.func_request(served_inst, write);
    tb.tick(2);

    ctx.check(!tb.apb_busy(), "APB read in the first cycle after reset never completed");
    ctx.check(!tb.apb_last_err() && tb.apb_last_rdata() == reg::ID_VALUE,
              "APB read after reset: err %d data 0x%08x", tb.apb_last_err(), tb.apb_last_rdata());

    // repair_ready and busy around the reset: both low from m+3 through the boot load
    std::string trace;
    bool as_expected = true;
    for (const auto& entry : seen) {
        uint64_t n = entry.first;
        bool ready = entry.second.first, busy = entry.second.second;
        trace += " m+" + std::to_string(n - m) + ":" + (ready ? "R" : "-") + (busy ? "B" : "-");
        if (n >= m + 3) as_expected &= !busy && !ready;
    }
    ctx.check(paused_seen == 0, "mbist_paused 0x%x seen between the reset and repair_ready", paused_seen);
    ctx.check(as_expected, "repair_ready (R) and mbist_busy (B) with rst_n low in m..m+%d:%s", low_cycles - 1,
              trace.c_str());

    // no macro operation from the first reset edge until the first served request
    for (int i = 0; i < NUM_INST; ++i)
        for (const PinOp& op : tb.pin_ops(i))
            if (op.cycle >= m + 3 && op.cycle <= ready)
                ctx.fail("instance %d: operation at the pins in cycle m+%llu", i, (unsigned long long)(op.cycle - m));
    bool served = false;
    for (const PinOp& op : tb.pin_ops(served_inst))
        if (op.cycle == write_cycle + 1 && op.we && op.addr == write.waddr && op.func) served = true;
    ctx.check(served, "functional write of the first ready cycle %llu not at the pins in the next cycle",
              (unsigned long long)write_cycle);


    // every status and configuration register is back at its reset value
    ctx.check(tb.apb_read(reg::STATUS) == reg::ST_REPAIR_READY, "STATUS after reset 0x%08x", tb.apb_last_rdata());
    ctx.check(tb.apb_read(reg::GROUP_ENABLE) == 0, "GROUP_ENABLE after reset 0x%08x", tb.apb_last_rdata());
    ctx.check(tb.apb_read(reg::inst_cfg(member)) == 0, "INST_CFG after reset 0x%08x", tb.apb_last_rdata());
    ctx.check(tb.apb_read(reg::GROUP_STARTED) == 0, "GROUP_STARTED after reset 0x%08x", tb.apb_last_rdata());
    ctx.check(tb.apb_read(reg::ACTIVE_WEIGHT) == 0, "ACTIVE_WEIGHT after reset 0x%08x", tb.apb_last_rdata());
    ctx.check(tb.apb_read(reg::topo(0)) == reg::topo_value(default_topo(Shape::A)), "TOPO[A] after reset 0x%08x",
              tb.apb_last_rdata());
    ctx.check(!tb.done() && !tb.fail() && !tb.busy(), "mbist_done/fail/busy after reset");

    // the aborted run does not resume
    tb.clear_monitors();
    tb.func_traffic(all_instances(), 0.5);
    tb.tick(1500);
    ctx.check(count_ops(tb.pin_ops(member), false) == 0, "test operations after the reset");
    ctx.check(!tb.done() && !tb.busy(), "run state after the reset");

    // and a fresh run completes cleanly
    set_row_bits(tb, Shape::A, 1);
    setup_group(tb, 0, 0, reg::PROG_MARCH_CP, 1ull << member);
    tb.apb_write(reg::CMD, reg::CMD_INVOKE);
    ctx.check(tb.run_until_done(100000), "run after reset did not finish");
    ctx.check(!tb.fail(), "run after reset failed");
    ctx.check(tb.func_mismatches() == 0, "%llu functional path mismatches", (unsigned long long)tb.func_mismatches());
}

// A transfer whose access phase spans the end of reset is served normally.
SMB_TEST(reset_apb_access_spanning_release, CFG_BOTH) {
    tb.set_rst_n(false);
    tb.tick(4);
    tb.set_apb_expect_waits(-1);
    tb.apb_start(false, reg::ID, 0);
    tb.tick(2);
    tb.set_rst_n(true);
    uint64_t f = tb.cycle();
    for (int i = 0; i < 50 && tb.apb_busy(); ++i) tb.tick();
    ctx.check(!tb.apb_busy(), "transfer over the reset release never completed");
    ctx.check(!tb.apb_last_err() && tb.apb_last_rdata() == reg::ID_VALUE, "err %d data 0x%08x", tb.apb_last_err(),
              tb.apb_last_rdata());
    ctx.check(tb.apb_last_ready_cycle() >= f + 3, "PREADY in cycle f+%lld, before the domain left reset",
              (long long)tb.apb_last_ready_cycle() - (long long)f);
    tb.set_apb_expect_waits(0);
    ctx.check(tb.apb_read(reg::BUDGET) == 0xFFFF, "BUDGET after reset");
}

// ============================================================================
// March C+ smoke
// ============================================================================
// One A instance at ROW_BITS 1 (16 main words, 16 spare words) with two
// backgrounds: every word sees the 14-operation March C+ pattern twice.
SMB_TEST(march_cp_smoke_shape_a, CFG_REDUCED) {
    const int inst = tb.first_of(Shape::A);
    const int backgrounds = 2;
    const int words = 16;
    const bool pattern[14] = {1, 0, 1, 0, 0, 1, 0, 0, 1, 0, 0, 1, 0, 0};

    set_row_bits(tb, Shape::A, 1);
    tb.apb_write(reg::bg_count(0), backgrounds);
    tb.apb_write(reg::bg_list(0), (1u << 4) | 0u);
    setup_group(tb, 0, 0, reg::PROG_MARCH_CP, 1ull << inst);
    tb.clear_monitors();

    tb.apb_write(reg::CMD, reg::CMD_INVOKE);
    ctx.check(tb.run_until_done(100000), "March C+ did not finish");
    ctx.check(!tb.fail(), "mbist_fail set without a fault");
    uint32_t status = tb.apb_read(reg::STATUS);
    ctx.check((status & (reg::ST_DONE | reg::ST_FAIL | reg::ST_BUSY)) == reg::ST_DONE, "STATUS 0x%08x", status);
    ctx.check(tb.dyn_fail_cycles(inst).empty(), "%zu dyn_fail cycles", tb.dyn_fail_cycles(inst).size());

    // operations per word, in order
    std::map<std::pair<bool, uint32_t>, std::vector<bool>> per_word;
    std::vector<uint64_t> cycles;
    for (const PinOp& op : tb.pin_ops(inst)) {
        ctx.check(!op.func, "functional operation in a run without traffic");
        per_word[{op.spare, op.addr}].push_back(op.we);
        cycles.push_back(op.cycle);
    }
    ctx.check(per_word.size() == size_t(2 * words), "%zu distinct words, expected %d", per_word.size(), 2 * words);
    for (const auto& entry : per_word) {
        bool spare = entry.first.first;
        uint32_t addr = entry.first.second;
        const std::vector<bool>& seq = entry.second;
        ctx.check(addr < uint32_t(words), "operation on %s word 0x%x outside the pass", spare ? "spare" : "main", addr);
        if (!ctx.check(seq.size() == size_t(14 * backgrounds), "%s word %u: %zu operations, expected %d",
                       spare ? "spare" : "main", addr, seq.size(), 14 * backgrounds))
            continue;
        for (size_t k = 0; k < seq.size(); ++k)
            if (seq[k] != pattern[k % 14]) {
                ctx.fail("%s word %u: operation %zu is a %s", spare ? "spare" : "main", addr, k,
                         seq[k] ? "write" : "read");
                break;
            }
    }
    for (int i = 0; i < NUM_INST; ++i)
        if (i != inst) ctx.check(tb.pin_ops(i).empty(), "instance %d outside the group saw operations", i);

    // one operation per cycle inside a pass: idle gaps are the taken LOOP
    // (1), LOOP and END between the passes (2), and the taken LOOP again (1)
    std::vector<uint64_t> gaps;
    for (size_t k = 1; k < cycles.size(); ++k)
        if (cycles[k] != cycles[k - 1] + 1) gaps.push_back(cycles[k] - cycles[k - 1] - 1);
    ctx.check(gaps == std::vector<uint64_t>({1, 2, 1}), "idle gaps between operations differ from 1, 2, 1 (%zu gaps)",
              gaps.size());

    // cycle count: each pass costs B x (14N + 1) + 1, done follows END by 8
    if (!cycles.empty()) {
        uint64_t s = cycles.front();
        uint64_t cost = 2 * (uint64_t(backgrounds) * (14 * words + 1) + 1);
        ctx.check(cycles.back() == s + cost - 3, "last operation in cycle s+%llu, expected s+%llu",
                  (unsigned long long)(cycles.back() - s), (unsigned long long)(cost - 3));
        ctx.check(tb.done_rise_cycle() == s + cost - 1 + 8, "mbist_done rose in cycle s+%llu, expected s+%llu",
                  (unsigned long long)(tb.done_rise_cycle() - s), (unsigned long long)(cost - 1 + 8));
    }
}

}  // namespace
