// ============================================================================
// tests_scan.cpp : scan isolation modes at the collars
// ============================================================================
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "../../sw/smb_regs.h"
#include "Vsmb_top.h"
#include "apb_checked.h"
#include "march_util.h"
#include "runner.h"
#include "tb.h"

namespace {

// ============================================================================
// Pin probe
// ============================================================================
template <class T>
bool pin(const T& sig, int b) {
    if constexpr (std::is_integral<T>::value)
        return (uint64_t(sig) >> b) & 1u;
    else
        return (sig[size_t(b >> 5)] >> (b & 31)) & 1u;
}

template <class T>
Bits pins(const T& sig, int lo, int width) {
    Bits r;
    for (int i = 0; i < width; ++i) r.set(i, pin(sig, lo + i));
    return r;
}

// Macro enables and functional read data of every instance, as sampled in
// the last completed cycle.
class ScanProbe : public PinAgent {
 public:
    explicit ScanProbe(Tb& tb) : tb_(tb), enables_(NUM_INST, false), rdata_(NUM_INST) {}

    void drive(Vsmb_top& top, uint64_t cycle) override { (void)top, (void)cycle; }

    void sample(const Vsmb_top& top, uint64_t cycle) override {
        cycle_ = cycle;
        for (int i = 0; i < NUM_INST; ++i) {
            const Shape s = tb_.shape_of(i);
            const int n = i - tb_.first_of(s);
            const int width = shape_data_width(s);
            switch (s) {
                case Shape::A:
                    enables_[i] = pin(top.m_mem_a_ce, n) || pin(top.m_mem_a_we, n);
                    rdata_[i] = pins(top.s_func_a_rdata, n * width, width);
                    break;
                case Shape::B:
                    enables_[i] = pin(top.m_mem_b_ce, n) || pin(top.m_mem_b_we, n);
                    rdata_[i] = pins(top.s_func_b_rdata, n * width, width);
                    break;
                case Shape::C:
                    enables_[i] = pin(top.m_mem_c_wen, n) || pin(top.m_mem_c_ren, n);
                    rdata_[i] = pins(top.s_func_c_rdata, n * width, width);
                    break;
                default:
                    enables_[i] = pin(top.m_mem_d_ce, n);
                    rdata_[i] = pins(top.s_func_d_rdata, n * width, width);
                    break;
            }
        }
    }

    uint64_t cycle() const { return cycle_; }
    bool enabled(int inst) const { return enables_[size_t(inst)]; }
    int enabled_count() const {
        int count = 0;
        for (bool e : enables_) count += e;
        return count;
    }
    const Bits& rdata(int inst) const { return rdata_[size_t(inst)]; }

 private:
    Tb& tb_;
    uint64_t cycle_ = 0;
    std::vector<bool> enables_;
    std::vector<Bits> rdata_;
};

// ============================================================================
// Reference for the functional read data in scan mode
// ============================================================================
// Requests are presented in cycle c and held by the macro input register in
// cycle c+1. In transparency the read data of cycle c+1 are the write data of
// cycle c. The fake word takes a write at the edge that ends cycle c, and a
// read presented in cycle c returns it from cycle c+2 on. The stimulus never
// presents a write right after a read, and never a read and a write of the
// register file together, so the value a read returns does not depend on
// whether a write loaded at the same edge is seen.
class ScanReference {
 public:
    ScanReference(Shape shape, int iso) : shape_(shape), iso_(iso) {}

    // request of cycle c, called before the tick of cycle c
    void present(const Tb::FuncReq& req) {
        const int width = shape_data_width(shape_);
        // edge that ends cycle c
        prev_wdata_ = req.wdata.masked(width);
        if (pending_read_) {
            read_value_ = fake_;
            known_ = true;
            pending_read_ = false;
        }
        if (req.wr) fake_ = (fake_ & ~req.wmask) | (req.wdata & req.wmask);
        if (req.rd) pending_read_ = true;
    }

    // expected read data of the cycle after the last presented request
    bool expected(Bits& value) const {
        if (shape_ == Shape::D || iso_ == 0 || iso_ == 3) {
            value = Bits();
            return true;
        }
        if (iso_ == 1) {
            value = prev_wdata_;
            return true;
        }
        value = read_value_;
        return known_;
    }

 private:
    Shape shape_;
    int iso_;
    Bits fake_;
    Bits prev_wdata_;
    Bits read_value_;
    bool pending_read_ = false;
    bool known_ = false;
};

Tb::FuncReq random_request(Shape shape, std::mt19937_64& random, bool read_before) {
    const int width = shape_data_width(shape);
    Tb::FuncReq r;
    for (int w = 0; w < Bits::kWords; ++w) {
        r.wdata.w[w] = random();
        r.wmask.w[w] = random();
    }
    r.wdata = r.wdata.masked(width);
    r.wmask = r.wmask.masked(width);
    r.waddr = uint32_t(random() & ((1u << shape_addr_width(shape)) - 1));
    r.raddr = uint32_t(random() & ((1u << shape_addr_width(shape)) - 1));
    const unsigned pick = unsigned(random() % 4);
    switch (shape) {
        case Shape::D:
            r.rd = pick < 2;
            break;
        default:
            r.wr = pick == 0 && !read_before;
            r.rd = pick == 1 || pick == 2;
            break;
    }
    return r;
}

// ============================================================================
// Mode cases
// ============================================================================
// From a fresh reset, functional requests are presented to the last
// instance of each shape for 48 cycles with scan_mode high, then for 300
// cycles with it low again under the harness's own path check.
void scan_mode_case(Tb& tb, TestCtx& ctx, ScanProbe& probe, Shape shape, int iso, uint64_t seed) {
    const int inst = tb.first_of(shape) + tb.num_of(shape) - 1;
    const int width = shape_data_width(shape);
    const std::string what = std::string("shape ") + shape_name(shape) + " mode " + std::to_string(iso);
    std::mt19937_64 random(seed);

    tb.reset();
    tb.clear_monitors();
    ScanReference reference(shape, iso);

    // the macro input register holds the request of the cycle before scan_mode rises
    Tb::FuncReq lead = random_request(shape, random, false);
    lead.rd = lead.wr = false;
    tb.func_request(inst, lead);
    reference.present(lead);
    tb.tick();

    const uint64_t scan_from = tb.cycle();
    tb.set_scan(true, iso);
    bool read_before = false;
    int mismatches = 0, reads = 0, writes = 0, compared = 0;
    for (int k = 0; k < 48; ++k) {
        const Tb::FuncReq req = random_request(shape, random, read_before);
        read_before = req.rd;
        reads += req.rd;
        writes += req.wr;
        tb.func_request(inst, req);
        tb.tick();

        if (probe.enabled_count() > 0)
            ctx.check(false, "%s: macro enable at the pins in scan cycle %llu", what.c_str(),
                      (unsigned long long)probe.cycle());
        Bits expected;
        const bool known = reference.expected(expected);
        reference.present(req);
        if (!known) continue;
        ++compared;
        const Bits seen = probe.rdata(inst).masked(width);
        if (seen != expected && ++mismatches <= 3)
            ctx.fail("%s: cycle %llu read data %s, expected %s", what.c_str(), (unsigned long long)probe.cycle(),
                     seen.to_hex(width).c_str(), expected.to_hex(width).c_str());
    }
    const uint64_t scan_to = tb.cycle();
    ctx.check(mismatches == 0, "%s: %d read data mismatches in %d compared cycles", what.c_str(), mismatches,
              compared);
    ctx.check(compared >= 30, "%s: only %d cycles compared", what.c_str(), compared);
    ctx.check(reads > 0 && (writes > 0 || shape == Shape::D), "%s: %d reads and %d writes presented",
              what.c_str(), reads, writes);
    for (int i = 0; i < NUM_INST; ++i)
        for (const PinOp& op : tb.pin_ops(i))
            if (op.cycle >= scan_from && op.cycle < scan_to) {
                ctx.fail("%s: instance %d operation at the pins in scan cycle %llu", what.c_str(), i,
                         (unsigned long long)op.cycle);
                break;
            }

    // functional path after scan_mode falls
    tb.set_scan(false, iso);
    const uint64_t mismatches_before = tb.func_mismatches();
    tb.func_traffic(1ull << inst, 0.6);
    tb.tick(300);
    tb.func_traffic(0, 0.0);
    tb.tick(2);
    ctx.check(tb.func_mismatches() == mismatches_before, "%s: %llu functional path mismatches after scan",
              what.c_str(), (unsigned long long)(tb.func_mismatches() - mismatches_before));
    size_t after = 0;
    for (const PinOp& op : tb.pin_ops(inst)) after += op.cycle >= scan_to && op.func;
    ctx.check(after > 100, "%s: %zu functional operations at the pins after scan", what.c_str(), after);
}

void scan_mode_all_shapes(Tb& tb, TestCtx& ctx, int iso) {
    auto probe = std::make_shared<ScanProbe>(tb);
    tb.add_agent(probe);
    uint64_t seed = 0x5CA0 + uint64_t(iso) * 16 + ctx.seed;
    for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) scan_mode_case(tb, ctx, *probe, shape, iso, ++seed);
}

SMB_TEST(scan_black_box, CFG_BOTH) { scan_mode_all_shapes(tb, ctx, 0); }

SMB_TEST(scan_transparency, CFG_BOTH) { scan_mode_all_shapes(tb, ctx, 1); }

SMB_TEST(scan_fake_word, CFG_BOTH) { scan_mode_all_shapes(tb, ctx, 2); }

SMB_TEST(scan_code_3, CFG_REDUCED) { scan_mode_all_shapes(tb, ctx, 3); }

// ============================================================================
// scan_mode during a run
// ============================================================================
// A March C+ on one instance of every shape has scan_mode raised 120 cycles
// after its first operation. No operation may reach the macros from then on,
// and DONE must rise in the cycle the model gives for the unfrozen run. A
// second run with scan_mode low must then work normally.
SMB_TEST(scan_rises_mid_run, CFG_REDUCED) {
    auto probe = std::make_shared<ScanProbe>(tb);
    tb.add_agent(probe);

    std::vector<int> members;
    for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) members.push_back(tb.first_of(shape));
    MarchRun run;
    run.plan = march_group(1, 2, members, 2);
    march_program(tb, ctx, run.plan);
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;

    while (tb.cycle() < run.s + 120) tb.tick();
    const uint64_t scan_from = tb.cycle();
    tb.set_scan(true, 0);
    int enabled_cycles = 0;
    uint64_t guard = 0;
    while (!tb.done() && guard++ < march_watchdog(run)) {
        tb.tick();
        enabled_cycles += probe->enabled_count() > 0;
    }
    ctx.check(tb.done(), "mbist_done did not rise with scan_mode high");
    ctx.check(enabled_cycles == 0, "%d cycles with a macro enable after scan_mode rose", enabled_cycles);
    for (int inst : members)
        for (const PinOp& op : tb.pin_ops(inst))
            if (op.cycle >= scan_from) {
                ctx.fail("instance %d: operation at the pins in cycle %llu, scan_mode rose in %llu", inst,
                         (unsigned long long)op.cycle, (unsigned long long)scan_from);
                break;
            }
    if (march_finish(tb, ctx, run, 100)) march_check_done(tb, ctx, run);
    ctx.check((apb_read_ok(tb, ctx, SMB_STATUS) & (SMB_ST_DONE | SMB_ST_BUSY)) == SMB_ST_DONE,
              "STATUS after the run in scan mode");

    // the same run with scan_mode low
    tb.set_scan(false, 0);
    tb.tick(4);
    MarchRun again;
    again.plan = run.plan;
    march_invoke(tb, ctx, again);
    if (march_finish(tb, ctx, again, march_watchdog(again))) march_check(tb, ctx, again);
}

}  // namespace
