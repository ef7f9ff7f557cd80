// ============================================================================
// tests_ecc_transparent.cpp : ECC-aware transparent runs against the model
// ============================================================================
#include <algorithm>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "ecc_tp_util.h"
#include "log_util.h"
#include "sched_util.h"
#include "transparent_util.h"

namespace {

constexpr int kRows       = 2;       // ROW_BITS of every shape in these runs
constexpr int kAbortQuiet = 3;       // no test op from this many cycles after the abort
constexpr int kAbortMax   = 16;      // done after the abort or the restore point

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

// ============================================================================
// Setup
// ============================================================================
MarchGroup ecc_transparent(int ctrl, int group, const std::vector<int>& members, bool correct) {
  MarchGroup plan = transparent_group(ctrl, group, members, kRows);
  plan.ecc = true;
  plan.ecc_correct = correct;
  return plan;
}

void fresh(Tb& tb, const std::vector<int>& members, uint64_t seed) {
  for (int inst : members) ecc_fresh_code_words(tb, inst, seed * 1000003 + static_cast<uint64_t>(inst));
}

std::vector<int> shapes_ab(const Tb& tb) {
  std::vector<int> members = march_members_of(tb, Shape::A);
  for (int inst : march_members_of(tb, Shape::B)) members.push_back(inst);
  return members;
}

std::vector<int> every_instance(const Tb& tb) {
  std::vector<int> members;
  for (int inst = 0; inst < tb.num_inst(); ++inst) members.push_back(inst);
  return members;
}

uint32_t tested_words(const MarchGroup& plan, Shape shape) {
  const Topo& topo = plan.topo[static_cast<int>(shape)];
  return 1u << (topo.row_bits + topo.col_bits);
}

// the preloaded word of every address that holds an error, per member
std::map<int, SoftErrors> collect_errors(Tb& tb, const MarchGroup& plan) {
  std::map<int, SoftErrors> errors;
  for (int inst : plan.members) {
    if (ecc_ref_code_words(tb.shape_of(inst)) == 0) continue;
    const MacroModel& mem = tb.mem(inst);
    SoftErrors& own = errors[inst];
    for (uint32_t addr : ecc_bad_words(mem, tested_words(plan, tb.shape_of(inst))))
      own.words[addr] = mem.peek(addr, false);
  }
  return errors;
}

// ============================================================================
// One transparent ECC run
// ============================================================================
// the ECC block of every member with errors against the specification
void check_soft_errors(Tb& tb, TestCtx& ctx, const MarchRun& run,
                       const std::map<int, SoftErrors>& errors) {
  for (const auto& entry : errors) {
    const EccRegs want = ecc_check_soft_errors(tb, ctx, run, entry.first, entry.second);
    const EccRegs seen = march_read_ecc(tb, ctx, entry.first);
    ctx.check(seen.count == want.count && seen.capture == want.capture &&
                  seen.syndrome == want.syndrome,
              "inst %d: ECC block %s, worked from the specification %s", entry.first,
              ecc_regs_text(seen).c_str(), ecc_regs_text(want).c_str());
  }
}

// Runs the plan, checks it against the model and the specification, and
// expects every word as it was at the invoke.
void run_and_check(Tb& tb, TestCtx& ctx, const MarchGroup& plan, bool expect_fail) {
  const std::map<int, SoftErrors> errors = collect_errors(tb, plan);
  MarchRun run;
  run.plan = plan;
  if (!ecc_run_checked(tb, ctx, run)) return;
  transparent_check_active(tb, ctx, {&run});
  march_check_contents(tb, ctx, run);

  check_soft_errors(tb, ctx, run, errors);
  for (int inst : plan.members) {
    const LaneResult& lane = run.result.at(inst);
    ctx.check(lane.signature == lane.predicted,
              "inst %d: model signatures 0x%016llx and 0x%016llx differ for errors held in place",
              inst, ull(lane.signature), ull(lane.predicted));
  }
  ctx.check(tb.fail() == expect_fail, "mbist_fail %d, expected %d (ECC_CORRECT %d)", tb.fail(),
            expect_fail, plan.ecc_correct);

  // the cycle count is that of the group without ECC
  uint64_t closed = 0;
  for (int inst : plan.members) {
    const Shape shape = tb.shape_of(inst);
    closed = std::max(closed, transparent_lane_closed_form(shape, plan.topo[static_cast<int>(shape)],
                                                           plan.bg_count));
  }
  if (plan.prog == reg::PROG_MARCH_CP)
    ctx.check(tb.done_rise_cycle() == run.s + closed - 1 + kDoneDelay,
              "mbist_done in cycle %llu, s %llu + C %llu - 1 + 8", ull(tb.done_rise_cycle()),
              ull(run.s), ull(closed));
}

// ============================================================================
// Pins of two runs of one plan, relative to their own start
// ============================================================================
struct RelOp {
  uint64_t offset;
  bool we;
  bool spare;
  uint32_t addr;
  Bits data;
  bool operator==(const RelOp& o) const {
    return offset == o.offset && we == o.we && spare == o.spare && addr == o.addr && data == o.data;
  }
};

// With `with_data` clear the check bits may differ, as they do between a
// group with ECC and one without.
std::vector<RelOp> relative_ops(const Tb& tb, int inst, uint64_t base, bool with_data) {
  std::vector<RelOp> ops;
  const Shape shape = tb.shape_of(inst);
  const int width = shape_geom(shape).macro_w;
  for (const PinOp& op : march_test_ops(tb, inst)) {
    RelOp rel;
    rel.offset = op.cycle - base;
    rel.we = op.we;
    rel.spare = op.spare;
    rel.addr = op.addr;
    // a ROM read drives no data
    if (with_data && (op.we || shape != Shape::D)) rel.data = op.wdata & Bits::ones(width);
    ops.push_back(rel);
  }
  return ops;
}

void compare_ops(TestCtx& ctx, int inst, const std::vector<RelOp>& with_ecc,
                 const std::vector<RelOp>& without, const char* what) {
  const size_t count = std::min(with_ecc.size(), without.size());
  for (size_t k = 0; k < count; ++k) {
    if (with_ecc[k] == without[k]) continue;
    ctx.fail("inst %d %s op %zu: %s @%u at s+%llu data %s with ECC, %s @%u at s+%llu data %s "
             "without", inst, what, k, with_ecc[k].we ? "w" : "r", with_ecc[k].addr,
             ull(with_ecc[k].offset), with_ecc[k].data.to_hex(146).c_str(),
             without[k].we ? "w" : "r", without[k].addr, ull(without[k].offset),
             without[k].data.to_hex(146).c_str());
    return;
  }
  ctx.check(with_ecc.size() == without.size(), "inst %d %s: %zu test ops with ECC, %zu without",
            inst, what, with_ecc.size(), without.size());
}

std::vector<uint64_t> relative(const std::vector<uint64_t>& cycles, uint64_t base) {
  std::vector<uint64_t> out;
  for (uint64_t cycle : cycles) out.push_back(cycle - base);
  return out;
}

// ============================================================================
// Aborts
// ============================================================================
struct AbortRun {
  MarchRun run;
  uint64_t edge = 0;
  uint64_t done = 0;
  std::map<int, std::vector<RelOp>> ops;
  std::map<int, std::vector<uint64_t>> dyn;
  uint32_t status = 0;
  uint32_t group_aborted = 0;
  uint32_t group_fail = 0;
  uint64_t inst_fail = 0;
  std::map<int, EccRegs> regs;
  std::map<int, std::vector<uint64_t>> restored;
};

// Invokes the plan on the contents given and aborts at s + offset, with the
// write timed so its edge lands there.
bool run_abort(Tb& tb, TestCtx& ctx, AbortRun& out, const std::map<int, MacroModel>& contents,
               uint64_t offset) {
  for (const auto& entry : contents) tb.mem(entry.first) = entry.second;
  march_program(tb, ctx, out.run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  march_invoke(tb, ctx, out.run);
  if (!march_wait_start(tb, ctx, out.run, 400)) return false;

  // CMD acts at the edge before PREADY, two wait states after the setup cycle
  const uint64_t target = out.run.s + offset;
  if (!ctx.check(tb.cycle() + 3 < target, "abort target s+%llu is already past", ull(offset)))
    return false;
  tb.tick(static_cast<int>(target - 3 - tb.cycle()));
  bool err = false;
  out.edge = cmd_write(tb, reg::CMD_ABORT, &err);
  if (!ctx.check(!err, "ABORT refused")) return false;
  const uint64_t limit = tb.cycle() + out.run.cmax + 400;
  while (!tb.done() && tb.cycle() < limit) tb.tick();
  if (!ctx.check(tb.done(), "mbist_done not high by cycle %llu after the abort", ull(limit)))
    return false;
  tb.tick(40);

  out.done = tb.done_rise_cycle();
  for (int inst : out.run.plan.members) {
    out.ops[inst] = relative_ops(tb, inst, out.run.s, tb.shape_of(inst) == Shape::C ||
                                                          tb.shape_of(inst) == Shape::D);
    out.dyn[inst] = relative(tb.dyn_fail_cycles(inst), out.run.s);
    out.regs[inst] = march_read_ecc(tb, ctx, inst);
    out.restored[inst] = relative(tb.restored_cycles(inst), out.run.s);
  }
  out.status = apb_read_ok(tb, ctx, reg::STATUS, "STATUS") &
               (reg::ST_DONE | reg::ST_BUSY | reg::ST_FAIL | reg::ST_ABORTED | reg::ST_ERROR |
                reg::ST_SPARE_FAIL);
  out.group_aborted = apb_read_ok(tb, ctx, reg::GROUP_ABORTED, "GROUP_ABORTED");
  out.group_fail = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  out.inst_fail = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO");
  return true;
}

// The group with ECC against the same group without it
void compare_aborts(TestCtx& ctx, const AbortRun& with_ecc, const AbortRun& without) {
  ctx.check(with_ecc.edge - with_ecc.run.s == without.edge - without.run.s,
            "abort edges at s+%llu and s+%llu, the runs cannot be compared",
            ull(with_ecc.edge - with_ecc.run.s), ull(without.edge - without.run.s));
  ctx.check(with_ecc.done - with_ecc.edge == without.done - without.edge,
            "mbist_done %llu cycles after the abort edge with ECC, %llu without",
            ull(with_ecc.done - with_ecc.edge), ull(without.done - without.edge));
  ctx.check(with_ecc.done <= with_ecc.edge + 4000, "mbist_done far after the abort");
  ctx.check(with_ecc.status == without.status && with_ecc.group_aborted == without.group_aborted &&
                with_ecc.group_fail == without.group_fail && with_ecc.inst_fail == without.inst_fail,
            "STATUS 0x%08x GROUP_ABORTED 0x%04x GROUP_FAIL 0x%04x INST_FAIL 0x%08llx with ECC, "
            "0x%08x 0x%04x 0x%04x 0x%08llx without", with_ecc.status, with_ecc.group_aborted,
            with_ecc.group_fail, ull(with_ecc.inst_fail), without.status, without.group_aborted,
            without.group_fail, ull(without.inst_fail));
  ctx.check((with_ecc.status & reg::ST_ABORTED) &&
                with_ecc.group_aborted == (1u << with_ecc.run.plan.group),
            "STATUS 0x%08x GROUP_ABORTED 0x%04x, the group was not reported aborted",
            with_ecc.status, with_ecc.group_aborted);
  for (int inst : with_ecc.run.plan.members) {
    compare_ops(ctx, inst, with_ecc.ops.at(inst), without.ops.at(inst), "after the abort");
    ctx.check(with_ecc.dyn.at(inst) == without.dyn.at(inst),
              "inst %d: dyn_fail at s+%s with ECC, s+%s without", inst,
              march_cycles_text(with_ecc.dyn.at(inst)).c_str(),
              march_cycles_text(without.dyn.at(inst)).c_str());
    ctx.check(with_ecc.restored.at(inst) == without.restored.at(inst),
              "inst %d: mbist_restored at s+%s with ECC, s+%s without", inst,
              march_cycles_text(with_ecc.restored.at(inst)).c_str(),
              march_cycles_text(without.restored.at(inst)).c_str());
    if (!with_ecc.ops.at(inst).empty())
      ctx.check(with_ecc.run.s + with_ecc.ops.at(inst).back().offset < with_ecc.done,
                "inst %d: test op after mbist_done", inst);
  }
}

// an offset inside an element of the lane's test pass, clear of its edges
uint64_t test_pass_offset(TestCtx& ctx, const LaneResult& lane, uint64_t margin) {
  for (const ModelStep& step : lane.steps)
    if (!step.predict && step.start >= lane.test_start && step.kind == InstrKind::Element &&
        step.cost > 2 * margin && step.instr >= 1)
      return step.start + step.cost / 2;
  ctx.fail("model: no test-pass element long enough for the abort");
  return lane.test_start + margin;
}

}  // namespace

// ============================================================================
// Code table
// ============================================================================
// The model's code against a second transcription of section 23.1 and the
// properties the section states for the table.
SMB_TEST(ecc_tp_code_table, CFG_REDUCED) {
  for (int bit = 0; bit < 72; ++bit)
    ctx.check(ecc_column(bit) == ecc_ref_column(bit), "H column %d: model 0x%02x, specification 0x%02x",
              bit, ecc_column(bit), ecc_ref_column(bit));

  // odd weight, distinct, 26 data columns per row
  for (int bit = 0; bit < 72; ++bit) {
    ctx.check(__builtin_popcount(ecc_ref_column(bit)) % 2 == 1, "H column %d has even weight", bit);
    for (int other = 0; other < bit; ++other)
      ctx.check(ecc_ref_column(bit) != ecc_ref_column(other), "H columns %d and %d are equal", bit,
                other);
  }
  for (int row = 0; row < 8; ++row) {
    int count = 0;
    for (int bit = 0; bit < 64; ++bit) count += (ecc_ref_column(bit) >> row) & 1;
    ctx.check(count == 26, "H row %d holds %d data columns", row, count);
  }
  ctx.check(ecc_encode(~0ull) == 0, "all-ones data encodes to 0x%02x", ecc_encode(~0ull));

  // G_w(L) per LFSR bit: the listed bytes and the columns of H agree
  for (int w = 0; w < 2; ++w)
    for (int k = 0; k < 32; ++k) {
      uint8_t from_h = 0;
      for (int j = 0; j < 64; ++j)
        if ((72 * w + j) % 32 == k) from_h ^= ecc_ref_column(j);
      ctx.check(from_h == kEccLfsrBytes[w][k] && ecc_lfsr_check(w, 1u << k) == from_h,
                "G_%d for L bit %d: from H 0x%02x, listed 0x%02x, model 0x%02x", w, k, from_h,
                kEccLfsrBytes[w][k], ecc_lfsr_check(w, 1u << k));
    }

  // E and O are zero, and the LFSR term is linear in L
  std::mt19937_64 random(ctx.seed + 3);
  for (int trial = 0; trial < 64; ++trial) {
    const uint32_t lfsr = static_cast<uint32_t>(random());
    for (int w = 0; w < 2; ++w) {
      uint8_t sum = 0;
      for (int k = 0; k < 32; ++k)
        if ((lfsr >> k) & 1u) sum ^= kEccLfsrBytes[w][k];
      ctx.check(ecc_code_check(true, true, true, lfsr, w) == sum &&
                    ecc_code_check(false, true, true, lfsr, w) == 0 && ecc_lfsr_check(w, lfsr) == sum,
                "code word %d, L 0x%08x: check bits 0x%02x, listed bytes give 0x%02x", w, lfsr,
                ecc_code_check(true, true, true, lfsr, w), sum);
    }
    Bits word;
    for (int k = 0; k < Bits::kWords; ++k) word.w[k] = random();
    word = ecc_encoded(word.masked(146), 2);
    for (int w = 0; w < 2; ++w) {
      const int bit = static_cast<int>(random() % 72);
      Bits flipped = word;
      flipped.set(72 * w + bit, !flipped.get(72 * w + bit));
      const uint8_t syndrome = ecc_ref_syndrome(flipped, w);
      ctx.check(ecc_ref_syndrome(word, w) == 0 && ecc_word_syndrome(flipped, w) == syndrome &&
                    ecc_class(syndrome) == EccClass::Correctable && ecc_error_bit(syndrome) == bit,
                "code word %d bit %d: syndrome 0x%02x, model class %s bit %d", w, bit, syndrome,
                ecc_class_name(ecc_class(syndrome)), ecc_error_bit(syndrome));
    }
  }
}

// ============================================================================
// Fault-free runs
// ============================================================================
SMB_TEST(ecc_tp_clean_backgrounds, CFG_REDUCED) {
  const std::vector<int> members = shapes_ab(tb);
  struct Case {
    std::vector<int> kinds;
    bool correct;
  };
  const Case cases[] = {{{kBgSolid}, false},
                        {{kBgChecker}, false},
                        {{kBgLfsr}, false},
                        {{kBgLfsr, kBgSolid, kBgChecker}, true}};
  int index = 0;
  for (const Case& c : cases) {
    MarchGroup plan = ecc_transparent(index % NUM_CTRL, 3 + 4 * index, members, c.correct);
    transparent_set_backgrounds(plan, c.kinds, 0x9E3779B9u * static_cast<uint32_t>(index + 1) + 5u);
    fresh(tb, members, ctx.seed * 17 + static_cast<uint64_t>(index));
    const int failures = ctx.failures();
    run_and_check(tb, ctx, plan, false);
    for (int inst : members) {
      const EccRegs regs = march_read_ecc(tb, ctx, inst);
      ctx.check(regs.count == 0 && regs.capture == 0 && regs.syndrome == 0,
                "inst %d: %s after a run over code words", inst, ecc_regs_text(regs).c_str());
    }
    if (ctx.failures() != failures) {
      ctx.note("case %d: first background %d of %d, ECC_CORRECT %d, seed 0x%08x", index,
               plan.bg_kind[0], plan.bg_count, c.correct, plan.seed);
      return;
    }
    ++index;
  }
}

// ============================================================================
// Soft errors in live data
// ============================================================================
// One flipped bit per code word: check bits, data bits, both code words of
// shape B, and one word of B with a single error in each of its code words.
void place_correctable(Tb& tb) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  ecc_flip_bits(tb, a, 5, {17});
  ecc_flip_bits(tb, a, 30, {66});
  ecc_flip_bits(tb, a + 1, 0, {63});
  ecc_flip_bits(tb, b, 3, {72 + 28});
  ecc_flip_bits(tb, b, 9, {40});
  ecc_flip_bits(tb, b + 1, 15, {71, 72 + 70});
}

// Two flipped bits in one code word, and on shape B a word whose other code
// word is correctable.
void place_uncorrectable(Tb& tb) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  ecc_flip_bits(tb, a, 7, {3, 70});
  ecc_flip_bits(tb, a + 2, 31, {0, 1});
  ecc_flip_bits(tb, b, 2, {80, 140});
  ecc_flip_bits(tb, b + 1, 12, {10, 11, 72 + 5});
}

void run_soft(Tb& tb, TestCtx& ctx, void (*place)(Tb&), bool uncorrectable) {
  const std::vector<int> members = shapes_ab(tb);
  for (int trial = 0; trial < 2; ++trial) {
    const bool correct = trial == 1;
    MarchGroup plan = ecc_transparent(trial, 6 + trial, members, correct);
    transparent_set_backgrounds(plan, {kBgSolid, kBgLfsr}, 0x1234567u + 77u * static_cast<uint32_t>(trial));
    fresh(tb, members, ctx.seed * 5 + static_cast<uint64_t>(trial));
    place(tb);
    const int failures = ctx.failures();
    run_and_check(tb, ctx, plan, uncorrectable || !correct);
    if (ctx.failures() != failures) {
      ctx.note("ECC_CORRECT %d, backgrounds solid and LFSR, seed 0x%08x", correct, plan.seed);
      return;
    }
  }
}

SMB_TEST(ecc_tp_soft_correctable, CFG_REDUCED) { run_soft(tb, ctx, place_correctable, false); }

SMB_TEST(ecc_tp_soft_uncorrectable, CFG_REDUCED) { run_soft(tb, ctx, place_uncorrectable, true); }

// Random flips of one to three bits per code word. Three flips can alias to
// a single-bit syndrome, which a transparent group classifies as
// correctable, as the tile's decoder would.
SMB_TEST(ecc_tp_soft_random, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + 71);
  const std::vector<int> members = shapes_ab(tb);
  const std::vector<int> kinds = {kBgSolid, kBgChecker, kBgRowStripe, kBgColStripe, kBgLfsr};
  for (int trial = 0; trial < 6; ++trial) {
    const bool correct = random() & 1u;
    MarchGroup plan = ecc_transparent(static_cast<int>(random() % NUM_CTRL),
                                      static_cast<int>(random() % 16), members, correct);
    for (int shape = 0; shape < 2; ++shape) plan.topo[shape].row_bits = 1 + static_cast<int>(random() % 3);
    std::vector<int> list;
    const int count = 1 + static_cast<int>(random() % 3);
    for (int k = 0; k < count; ++k) list.push_back(kinds[random() % kinds.size()]);
    transparent_set_backgrounds(plan, list, static_cast<uint32_t>(random()));

    // random layout flags, which move the checkerboard and stripe patterns
    for (Shape shape : {Shape::A, Shape::B}) {
      Topo& topo = plan.topo[static_cast<int>(shape)];
      topo.twist = random() & 1u;
      topo.mirror = random() & 1u;
      topo.scr_row = random() & 1u;
      topo.scr_col = random() & 1u;
      Topo layout = topo;
      layout.row_bits = shape_full_row_bits(shape);
      for (int inst : march_members_of(tb, shape)) tb.mem(inst) = MacroModel(shape, layout, 1);
    }
    fresh(tb, members, random());

    bool uncorrectable = false;
    bool correctable = false;
    for (int inst : members) {
      const Shape shape = tb.shape_of(inst);
      const uint32_t words = tested_words(plan, shape);
      const int flips = static_cast<int>(random() % 4);
      for (int k = 0; k < flips; ++k) {
        const uint32_t addr = static_cast<uint32_t>(random() % words);
        const int w = static_cast<int>(random() % ecc_ref_code_words(shape));
        std::vector<int> bits;
        const int weight = 1 + static_cast<int>(random() % 3);
        while (static_cast<int>(bits.size()) < weight) {
          const int bit = 72 * w + static_cast<int>(random() % 72);
          if (std::find(bits.begin(), bits.end(), bit) == bits.end()) bits.push_back(bit);
        }
        ecc_flip_bits(tb, inst, addr, bits);
      }
      const MacroModel& mem = tb.mem(inst);
      for (uint32_t addr : ecc_bad_words(mem, words))
        for (int w = 0; w < ecc_ref_code_words(shape); ++w) {
          const int cls = ecc_ref_class(ecc_ref_syndrome(mem.peek(addr, false), w));
          uncorrectable |= cls == 2;
          correctable |= cls == 1;
        }
    }
    const int failures = ctx.failures();
    run_and_check(tb, ctx, plan, uncorrectable || (correctable && !correct));
    if (ctx.failures() != failures) {
      ctx.note("trial %d: ECC_CORRECT %d, %d backgrounds from kind %d, seed 0x%08x, TOPO A 0x%03x "
               "B 0x%03x", trial, correct, plan.bg_count, plan.bg_kind[0], plan.seed,
               reg::topo_value(plan.topo[0]), reg::topo_value(plan.topo[1]));
      return;
    }
  }
}

// ============================================================================
// Other programs
// ============================================================================
// A user program with every order, two writes in a row and a pause, and the
// ROM read program, which reads each word once per pass
SMB_TEST(ecc_tp_programs, CFG_REDUCED) {
  const std::vector<int> members = shapes_ab(tb);
  for (int trial = 0; trial < 4; ++trial) {
    const bool user = trial < 2;
    const bool correct = trial & 1;
    MarchGroup plan = ecc_transparent(3 - trial, 2 * trial + 1, members, correct);
    plan.prog = user ? reg::PROG_USER : reg::PROG_ROM_READ;
    if (user) plan.ucode = transparent_orders_program();
    transparent_set_backgrounds(plan, {kBgColStripe, kBgLfsr}, 0x31415926u + static_cast<uint32_t>(trial));
    fresh(tb, members, ctx.seed * 43 + static_cast<uint64_t>(trial));
    place_correctable(tb);
    if (trial >= 2) ecc_flip_bits(tb, tb.first_of(Shape::B), 14, {72 + 20, 72 + 21});
    const int failures = ctx.failures();
    run_and_check(tb, ctx, plan, trial >= 2 || !correct);
    if (ctx.failures() != failures) {
      ctx.note("%s program, ECC_CORRECT %d", user ? "user" : "ROM read", correct);
      return;
    }
  }
}

// ============================================================================
// Hold
// ============================================================================
// Software hold windows in both passes. No read is lost or classified twice.
SMB_TEST(ecc_tp_hold, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 0xD1B54A32D192ED03ull + 5);
  const std::vector<int> members = shapes_ab(tb);
  for (int trial = 0; trial < 2; ++trial) {
    const int ctrl = 2 * trial;
    MarchGroup plan = ecc_transparent(ctrl, 4 + trial, members, trial == 1);
    plan.topo[static_cast<int>(Shape::A)].row_bits = 3;
    transparent_set_backgrounds(plan, {kBgChecker, kBgLfsr}, static_cast<uint32_t>(random()));
    fresh(tb, members, random());
    place_correctable(tb);
    place_uncorrectable(tb);
    const std::map<int, SoftErrors> errors = collect_errors(tb, plan);

    MarchRun run;
    run.plan = plan;
    march_program(tb, ctx, plan);
    apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;

    // hold high in cycles [from, until) freezes the pins from from + 2 to until + 1
    uint64_t at = tb.cycle() + random() % 40;
    const uint64_t stop = run.s + run.cmax - 80;
    int windows = 0;
    while (at < stop && windows < 8) {
      const uint64_t length = 1 + random() % 25;
      tb.tick(static_cast<int>(at - tb.cycle()));
      tb.set_hold(ctrl, true);
      tb.tick(static_cast<int>(length));
      tb.set_hold(ctrl, false);
      for (uint64_t cycle = at + 2; cycle < at + length + 2; ++cycle) run.frozen.push_back(cycle - run.s);
      ++windows;
      at += length + 1 + random() % (run.cmax / 6);
    }
    if (!march_finish(tb, ctx, run, march_watchdog(run))) return;

    MarchChecks checks;
    checks.gaps = false;
    checks.march = false;
    ecc_check(tb, ctx, run, checks);
    march_check_contents(tb, ctx, run);
    check_soft_errors(tb, ctx, run, errors);
    if (ctx.failures()) {
      ctx.note("trial %d: %d hold windows, %zu frozen cycles", trial, windows, run.frozen.size());
      return;
    }
  }
}

// ============================================================================
// Groups on several controllers
// ============================================================================
// Three transparent groups run at once: ECC with ECC_CORRECT, ECC alone and
// no ECC, each over correctable words. Only the second fails, and only the
// first two count.
SMB_TEST(ecc_tp_three_groups, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  std::vector<MarchRun> runs(3);
  runs[0].plan = ecc_transparent(0, 2, {a, b}, true);
  runs[1].plan = ecc_transparent(1, 5, {a + 1, b + 1}, false);
  runs[2].plan = transparent_group(3, 9, {a + 2, a + 3}, kRows);
  transparent_set_backgrounds(runs[1].plan, {kBgLfsr, kBgSolid}, 0xABCDEF01u);
  transparent_set_backgrounds(runs[2].plan, {kBgChecker}, 1);

  std::vector<int> members;
  std::vector<MarchGroup> plans;
  for (const MarchRun& run : runs) {
    members.insert(members.end(), run.plan.members.begin(), run.plan.members.end());
    plans.push_back(run.plan);
  }
  fresh(tb, members, ctx.seed * 61 + 9);
  place_correctable(tb);
  ecc_flip_bits(tb, a + 3, 17, {4});
  std::map<int, SoftErrors> errors;
  for (const MarchRun& run : runs) {
    const std::map<int, SoftErrors> own = collect_errors(tb, run.plan);
    errors.insert(own.begin(), own.end());
  }

  transparent_program_groups(tb, ctx, plans);
  for (const MarchGroup& plan : plans)
    apb_write_ok(tb, ctx, reg::group_cfg(plan.group), march_group_cfg(plan), "GROUP_CFG");
  uint64_t budget = 4000;
  for (MarchRun& run : runs) {
    for (int inst : run.plan.members) {
      run.before.emplace(inst, tb.mem(inst));
      run.ecc_before[inst] = tb.ecc_table(inst);
      const int shape = static_cast<int>(tb.shape_of(inst));
      if (!run.lane.count(shape)) run.lane[shape] = run_lane(march_lane_cfg(run.plan, tb.shape_of(inst)), nullptr);
      run.cmax = std::max(run.cmax, run.lane[shape].cost);
    }
    budget += run.cmax;
  }
  tb.clear_monitors();
  for (MarchRun& run : runs) run.invoke_cycle = tb.cycle();
  apb_write_ok(tb, ctx, reg::CMD, reg::CMD_INVOKE, "CMD");
  if (!ctx.check(tb.run_until_done(budget), "mbist_done did not rise within %llu cycles", ull(budget)))
    return;
  tb.tick(4);
  for (MarchRun& run : runs) transparent_model_run(tb, run);

  uint32_t group_fail = 0;
  uint64_t inst_fail = 0;
  for (const MarchRun& run : runs) {
    if (!ctx.check(run.started, "group %d: no test op at the pins", run.plan.group)) return;
    for (int inst : run.plan.members) {
      march_check_pins(tb, ctx, run, inst);
      const LaneResult& lane = run.result.at(inst);
      std::vector<uint64_t> dyn;
      for (const ModelFail& fail : lane.fails) dyn.push_back(run.s + fail.dyn_offset());
      ctx.check(tb.dyn_fail_cycles(inst) == dyn, "inst %d: dyn_fail %s, model %s", inst,
                march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(), march_cycles_text(dyn).c_str());
      if (lane.inst_fail()) {
        inst_fail |= 1ull << inst;
        group_fail |= 1u << run.plan.group;
      }

      // counts against the model, and without ECC none at all
      const EccRegs seen = march_read_ecc(tb, ctx, inst);
      const EccRegs want = lane.ecc.active ? march_model_ecc(lane.ecc) : EccRegs();
      ctx.check(ecc_same_regs(seen, want), "inst %d (group %d): ECC block %s, model %s", inst,
                run.plan.group, ecc_regs_text(seen).c_str(), ecc_regs_text(want).c_str());
      if (run.plan.ecc) ecc_check_soft_errors(tb, ctx, run, inst, errors.at(inst));
    }
    march_check_contents(tb, ctx, run);
  }
  ctx.check(group_fail == (1u << runs[1].plan.group) && inst_fail == ((1ull << (a + 1)) | (1ull << (b + 1))),
            "model: groups 0x%04x and instances 0x%llx fail, only group %d expected", group_fail,
            ull(inst_fail), runs[1].plan.group);
  const uint32_t seen_group = apb_read_ok(tb, ctx, reg::GROUP_FAIL, "GROUP_FAIL");
  const uint32_t seen_inst = apb_read_ok(tb, ctx, reg::INST_FAIL_LO, "INST_FAIL_LO");
  ctx.check(seen_group == group_fail && seen_inst == inst_fail,
            "GROUP_FAIL 0x%04x INST_FAIL 0x%08x, model 0x%04x 0x%08llx", seen_group, seen_inst,
            group_fail, ull(inst_fail));
  std::vector<const MarchRun*> all;
  for (const MarchRun& run : runs) all.push_back(&run);
  ecc_check_log(tb, ctx, all);
  transparent_check_active(tb, ctx, all);
}

// ============================================================================
// Hard cell in live data
// ============================================================================
// A cell stuck at the value it holds shows only while the test inverts its
// word. With ECC_CORRECT set the signature corrects it and the group
// passes; with it clear every read of the inverted word fails.
SMB_TEST(ecc_tp_hard_cell, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A) + 1;
  const int b = tb.first_of(Shape::B) + 1;
  const std::vector<int> members = {a, b};
  for (int trial = 0; trial < 2; ++trial) {
    const bool correct = trial == 0;
    MarchGroup plan = ecc_transparent(2, 9, members, correct);
    fresh(tb, members, ctx.seed * 13 + static_cast<uint64_t>(trial));
    tb.mem(a).add_fault(ecc_stuck_in_place(tb.mem(a), 6, 20));
    tb.mem(b).add_fault(ecc_stuck_in_place(tb.mem(b), 4, 72 + 58));

    MarchRun run;
    run.plan = plan;
    if (!ecc_run_checked(tb, ctx, run)) return;
    transparent_check_active(tb, ctx, {&run});
    march_check_contents(tb, ctx, run);

    for (int inst : members) {
      const LaneResult& lane = run.result.at(inst);
      const EccRegs regs = march_read_ecc(tb, ctx, inst);
      ctx.check(reg::ecc_correctable(regs.count) > 0 && reg::ecc_uncorrectable(regs.count) == 0,
                "inst %d: %s, the stuck cell gives correctable reads only", inst,
                ecc_regs_text(regs).c_str());
      const uint32_t addr = inst == a ? 6u : 4u;
      ctx.check(reg::ecc_capture_valid(regs.capture) && reg::ecc_capture_addr(regs.capture) == addr,
                "inst %d: capture 0x%08x, the stuck word is %u", inst, regs.capture, addr);
      const bool inst_fail = transparent_inst_fail(tb, ctx, inst);
      if (correct) {
        ctx.check(lane.signature == lane.predicted && !inst_fail && tb.dyn_fail_cycles(inst).empty(),
                  "inst %d: ECC_CORRECT set, INST_FAIL %d, dyn_fail %s, model signatures "
                  "0x%016llx 0x%016llx", inst, inst_fail,
                  march_cycles_text(tb.dyn_fail_cycles(inst)).c_str(), ull(lane.signature),
                  ull(lane.predicted));
        continue;
      }
      ctx.check(inst_fail && !tb.dyn_fail_cycles(inst).empty(),
                "inst %d: ECC_CORRECT clear, INST_FAIL %d and no dyn_fail", inst, inst_fail);
      // Every fail is a read of the stuck word, or the signature compare at
      // END, because the raw reads of the inverted word reach the signature.
      std::map<uint64_t, uint32_t> reads;
      for (const PinOp& op : march_test_ops(tb, inst))
        if (!op.we) reads[op.cycle] = op.addr;
      const uint64_t compare = run.s + lane.end_offset + kFailDelay;
      ctx.check(lane.signature != lane.predicted, "inst %d: model signatures equal with a raw "
                "stuck cell", inst);
      for (uint64_t cycle : tb.dyn_fail_cycles(inst)) {
        if (cycle == compare) continue;
        const auto found = reads.find(cycle - kFailDelay);
        if (!ctx.check(found != reads.end() && found->second == addr,
                       "inst %d: dyn_fail in cycle %llu is not a read of word %u", inst, ull(cycle),
                       addr))
          break;
      }
    }
    ctx.check(tb.fail() == !correct, "mbist_fail %d with ECC_CORRECT %d", tb.fail(), correct);
    if (ctx.failures()) {
      ctx.note("ECC_CORRECT %d", correct);
      return;
    }
  }
}

// ============================================================================
// Check cells
// ============================================================================
// The encoded pattern has check bits zero under the solid background, so a
// stuck check cell in live data is never inverted and stays hidden. Under
// the LFSR background check bit i flips with bit i of G_w(L), and the
// inverted word shows the stuck cell.
SMB_TEST(ecc_tp_check_cell, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A) + 3;
  const int b = tb.first_of(Shape::B);
  const std::vector<int> members = {a, b};
  const uint32_t seed = 0x0000A5A5u;
  const uint32_t lfsr = lfsr_seed_value(seed);
  const uint8_t g0 = ecc_lfsr_check(0, lfsr);
  const uint8_t g1 = ecc_lfsr_check(1, lfsr);
  if (!ctx.check(g0 != 0 && g1 != 0, "G_w(L) is zero for L 0x%08x", lfsr)) return;
  const int bit_a = 64 + __builtin_ctz(g0);
  const int bit_b = 72 + 64 + __builtin_ctz(g1);

  for (int trial = 0; trial < 2; ++trial) {
    const bool lfsr_bg = trial == 1;
    MarchGroup plan = ecc_transparent(0, 1, members, false);
    transparent_set_backgrounds(plan, {lfsr_bg ? kBgLfsr : kBgSolid}, seed);
    fresh(tb, members, ctx.seed * 59 + static_cast<uint64_t>(trial));
    tb.mem(a).add_fault(ecc_stuck_in_place(tb.mem(a), 10, bit_a));
    tb.mem(b).add_fault(ecc_stuck_in_place(tb.mem(b), 5, bit_b));

    MarchRun run;
    run.plan = plan;
    if (!ecc_run_checked(tb, ctx, run)) return;
    march_check_contents(tb, ctx, run);
    for (int inst : members) {
      const EccRegs regs = march_read_ecc(tb, ctx, inst);
      const bool inst_fail = transparent_inst_fail(tb, ctx, inst);
      if (!lfsr_bg) {
        ctx.check(regs.count == 0 && regs.capture == 0 && !inst_fail,
                  "inst %d, solid background: %s, INST_FAIL %d, the stuck check cell must stay "
                  "hidden", inst, ecc_regs_text(regs).c_str(), inst_fail);
        continue;
      }
      const uint32_t addr = inst == a ? 10u : 5u;
      ctx.check(reg::ecc_correctable(regs.count) > 0 && reg::ecc_uncorrectable(regs.count) == 0 &&
                    reg::ecc_capture_addr(regs.capture) == addr && inst_fail,
                "inst %d, LFSR background: %s, INST_FAIL %d, correctable reads of word %u expected",
                inst, ecc_regs_text(regs).c_str(), inst_fail, addr);
    }
    if (ctx.failures()) {
      ctx.note("%s background, L 0x%08x, G_0 0x%02x, G_1 0x%02x", lfsr_bg ? "LFSR" : "solid", lfsr,
               g0, g1);
      return;
    }
  }
}

// ============================================================================
// Stop mode
// ============================================================================
// The diagnosis instance holds an uncorrectable word, so every read of it
// fails. The log stops the controller every third fail and is drained at
// each stop. Another member fails too and is counted.
SMB_TEST(ecc_tp_stop_diag, CFG_REDUCED) {
  const int diag = tb.first_of(Shape::B);
  const int other = tb.first_of(Shape::A) + 3;
  const int ctrl = 1;
  const int stop_count = 3;
  MarchGroup plan = ecc_transparent(ctrl, 11, {other, diag}, true);
  fresh(tb, plan.members, ctx.seed * 7 + 1);
  ecc_flip_bits(tb, diag, 6, {72 + 9, 72 + 44});
  ecc_flip_bits(tb, diag, 13, {2, 3, 72 + 1});
  ecc_flip_bits(tb, other, 20, {5, 6});

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_STOP, "LOG_MODE");
  apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(diag), "DIAG_INST");
  apb_write_ok(tb, ctx, SMB_STOP_COUNT, static_cast<uint32_t>(stop_count), "STOP_COUNT");
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  // Every diagnosis read before a stop is logged by the time mbist_paused
  // rises, so each stop drains at least STOP_COUNT records and the records
  // after the last resume stay below it.
  std::vector<RecordBeats> drained;
  size_t stops = 0;
  const uint64_t watchdog = tb.cycle() + run.cmax + 200000;
  for (;;) {
    if (!ctx.check(tb.cycle() < watchdog, "no mbist_done within the watchdog, %zu stops", stops))
      return;
    if (!((tb.paused() >> ctrl) & 1u)) {
      if (tb.done()) break;
      tb.tick();
      continue;
    }
    ++stops;
    ctx.check((log_status(tb, ctx) & SMB_LST_STOPPED(ctrl)) != 0,
              "mbist_paused[%d] without LOG_STATUS.STOPPED", ctrl);
    const size_t before = drained.size();
    log_drain(tb, ctx, drained);
    ctx.check(drained.size() - before >= static_cast<size_t>(stop_count),
              "stop %zu after %zu records, STOP_COUNT %d", stops, drained.size() - before,
              stop_count);
    bool err = false;
    tb.apb_write(SMB_CMD, SMB_CMD_RESUME(ctrl), &err);
    if (!ctx.check(!err, "RESUME refused at stop %zu", stops)) return;
    for (int k = 0; k < 8 && ((tb.paused() >> ctrl) & 1u); ++k) tb.tick();
  }
  tb.tick(4);
  const size_t before_last = drained.size();
  log_drain(tb, ctx, drained);
  ctx.check(drained.size() - before_last < static_cast<size_t>(stop_count),
            "%zu records after the last resume and no stop, STOP_COUNT %d",
            drained.size() - before_last, stop_count);
  ctx.check(stops > 0, "no stop in the run");

  // the stops froze the group, so the model runs without them and only the
  // order of the ops is compared
  march_evaluate(tb, run);
  for (int inst : plan.members) {
    const std::vector<PinOp> pins = march_test_ops(tb, inst);
    std::vector<ModelOp> model;
    for (const ModelOp& op : run.result.at(inst).ops)
      if (op_visible(tb.shape_of(inst), op)) model.push_back(op);
    bool same = pins.size() == model.size();
    for (size_t k = 0; same && k < pins.size(); ++k)
      same = pins[k].we == model[k].we && pins[k].addr == model[k].addr && !pins[k].spare;
    ctx.check(same, "inst %d: %zu test ops at the pins do not follow the model's %zu", inst,
              pins.size(), model.size());
  }
  march_check_contents(tb, ctx, run);

  std::vector<LogRecord> fails;
  march_model_records(run, fails);
  LogConfig cfg;
  cfg.mode = LogMode::Stop;
  cfg.diag_inst = diag;
  const LogOutcome outcome = fail_tree(fails, cfg);
  log_check_records(ctx, "stop mode log", drained, outcome.logged);
  const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
  ctx.check(overflow == outcome.overflow, "OVERFLOW %u, model %llu", overflow, ull(outcome.overflow));

  // 18 reads of each bad word, every one a fail
  ctx.check(outcome.logged.size() == 36 && outcome.overflow == 18,
            "model: %zu diagnosis records and %llu counted fails, 36 and 18 worked out",
            outcome.logged.size(), ull(outcome.overflow));
  for (const LogRecord& record : outcome.logged) {
    const Bits word = record.addr == 6 ? run.before.at(diag).peek(6, false)
                                       : run.before.at(diag).peek(13, false);
    Bits syndromes;
    syndromes.set_field(0, 8, ecc_ref_syndrome(word, 0));
    syndromes.set_field(8, 8, ecc_ref_syndrome(word, 1));
    if (!ctx.check(record.bits == syndromes && record.pass == 1,
                   "model record %s, syndromes %s worked out", record_text(record).c_str(),
                   syndromes.to_hex(16).c_str()))
      break;
  }
  march_check_ecc(tb, ctx, run);
  ctx.check(tb.fail() && transparent_inst_fail(tb, ctx, diag) &&
                transparent_inst_fail(tb, ctx, other),
            "mbist_fail %d, both members hold an uncorrectable word", tb.fail());
}

// ============================================================================
// Log credits and stream
// ============================================================================
// With STOP_COUNT 0 the diagnosis instance fails more reads than the log
// holds, so its controller waits on the log credits until records are
// popped, or until the stream with random backpressure takes them. Every
// syndrome fail of the diagnosis instance arrives, none is counted.
SMB_TEST(ecc_tp_log_credits, CFG_REDUCED) {
  const int diag = tb.first_of(Shape::A) + 1;
  const int other = tb.first_of(Shape::B) + 1;
  const int ctrl = 3;
  for (int trial = 0; trial < 2; ++trial) {
    const bool stream = trial == 1;
    MarchGroup plan = ecc_transparent(ctrl, 13, {diag, other}, false);
    transparent_set_backgrounds(plan, {kBgSolid, kBgLfsr}, 0x7777u + static_cast<uint32_t>(trial));
    fresh(tb, plan.members, ctx.seed * 23 + static_cast<uint64_t>(trial));
    ecc_flip_bits(tb, diag, 4, {1});
    ecc_flip_bits(tb, diag, 17, {30, 31});
    ecc_flip_bits(tb, diag, 29, {68});
    ecc_flip_bits(tb, other, 8, {72 + 7});
    if (stream) tb.bitmap().random_ready(0.3, ctx.seed + 17, 0.05, 20, 300);

    MarchRun run;
    run.plan = plan;
    march_program(tb, ctx, plan);
    apb_write_ok(tb, ctx, SMB_LOG_MODE, stream ? SMB_LOG_MODE_STREAM : SMB_LOG_MODE_STOP, "LOG_MODE");
    apb_write_ok(tb, ctx, SMB_DIAG_INST, static_cast<uint32_t>(diag), "DIAG_INST");
    apb_write_ok(tb, ctx, SMB_STOP_COUNT, 0, "STOP_COUNT");
    if (stream) tb.bitmap().clear();
    march_invoke(tb, ctx, run);
    if (!march_wait_start(tb, ctx, run, 400)) return;

    std::vector<RecordBeats> drained;
    bool held = false;
    const uint64_t watchdog = tb.cycle() + run.cmax + 400000;
    while (!tb.done()) {
      if (!ctx.check(tb.cycle() < watchdog, "no mbist_done within the watchdog")) return;
      if (!stream && tb.cycle() % 200 == 0 && (log_status(tb, ctx) & SMB_LST_HOLD(ctrl)) != 0) {
        held = true;
        log_drain(tb, ctx, drained);
      }
      tb.tick();
    }
    for (int k = 0; k < 4000 && stream && (tb.bitmap().valid() || SMB_LST_COUNT(log_status(tb, ctx))); ++k)
      tb.tick(10);
    if (!stream) log_drain(tb, ctx, drained);
    const std::vector<RecordBeats> seen = stream ? sink_records(tb) : drained;

    march_evaluate(tb, run);
    march_check_contents(tb, ctx, run);
    std::vector<LogRecord> fails;
    march_model_records(run, fails);
    LogConfig cfg;
    cfg.mode = stream ? LogMode::Stream : LogMode::Stop;
    cfg.diag_inst = diag;
    const LogOutcome outcome = fail_tree(fails, cfg);
    log_check_records(ctx, stream ? "stream" : "log", seen, outcome.logged);
    const uint32_t overflow = apb_read_ok(tb, ctx, SMB_OVERFLOW, "OVERFLOW");
    ctx.check(overflow == outcome.overflow, "OVERFLOW %u, model %llu", overflow, ull(outcome.overflow));

    // three bad words, 18 reads each per background, all failing without ECC_CORRECT
    ctx.check(outcome.logged.size() == 108 && outcome.overflow == 36,
              "model: %zu diagnosis records and %llu counted, 108 and 36 worked out",
              outcome.logged.size(), ull(outcome.overflow));
    if (!stream)
      ctx.check(held, "the log never held controller %d with %zu records to take", ctrl,
                outcome.logged.size());
    march_check_ecc(tb, ctx, run);
    if (ctx.failures()) {
      ctx.note("%s mode", stream ? "stream" : "stop");
      return;
    }
  }
}

// ============================================================================
// After a standard ECC group
// ============================================================================
// A standard ECC group writes code words over random contents, and a
// transparent ECC group then finds every word a code word and passes.
SMB_TEST(ecc_tp_after_standard, CFG_REDUCED) {
  const std::vector<int> members = {tb.first_of(Shape::A) + 2, tb.first_of(Shape::B) + 1};
  for (int inst : members) transparent_fresh_macro(tb, inst, ctx.seed * 29 + static_cast<uint64_t>(inst));

  MarchRun standard;
  standard.plan = march_group(3, 1, members, kRows);
  standard.plan.ecc = true;
  transparent_set_backgrounds(standard.plan, {kBgLfsr, kBgChecker}, 0xC0FFEE11u);
  if (!ecc_run_checked(tb, ctx, standard)) return;
  ctx.check(!tb.fail(), "standard ECC group failed on good macros");

  for (int inst : members) {
    const std::vector<uint32_t> bad =
        ecc_bad_words(tb.mem(inst), tested_words(standard.plan, tb.shape_of(inst)));
    ctx.check(bad.empty(), "inst %d: %zu words are not code words after the standard group, first %u",
              inst, bad.size(), bad.empty() ? 0u : bad.front());
  }

  for (int trial = 0; trial < 2; ++trial) {
    MarchGroup plan = ecc_transparent(trial, 12 + trial, members, trial == 1);
    transparent_set_backgrounds(plan, {kBgSolid, kBgLfsr}, 0x0BADF00Du);
    run_and_check(tb, ctx, plan, false);
  }
}

// ============================================================================
// Mixed group of every shape
// ============================================================================
// The same plan with and without ECC: the count of section 10.3 (or 22.6)
// and the pins, fails and signatures of lanes C and D are unchanged.
void run_mixed(Tb& tb, TestCtx& ctx, bool transparent) {
  const std::vector<int> members = every_instance(tb);
  const int c = tb.first_of(Shape::C);
  std::map<int, MacroModel> contents;
  fresh(tb, members, ctx.seed * 41 + (transparent ? 1 : 0));
  if (!transparent) tb.mem(c).add_fault(stuck_at_fault(tb.mem(c), 3, false, 77, 1));
  for (int inst : members) contents.emplace(inst, tb.mem(inst));

  std::map<int, std::vector<RelOp>> ops[2];
  std::map<int, std::vector<uint64_t>> dyn[2];
  std::map<int, uint64_t> sig[2];
  uint64_t done[2] = {0, 0};
  uint64_t closed = 0;
  for (int trial = 0; trial < 2; ++trial) {
    const bool ecc = trial == 0;
    for (const auto& entry : contents) tb.mem(entry.first) = entry.second;
    MarchRun run;
    run.plan = march_group(2, 14, members, kRows);
    run.plan.topo[static_cast<int>(Shape::D)].row_bits = 3;
    run.plan.transparent = transparent;
    run.plan.ecc = ecc;
    run.plan.ecc_correct = ecc && transparent;
    transparent_set_backgrounds(run.plan, {kBgChecker, kBgLfsr}, 0x5EED0001u);
    if (!ecc_run_checked(tb, ctx, run)) return;
    if (transparent) march_check_contents(tb, ctx, run);

    closed = 0;
    for (int inst : members) {
      const Shape shape = tb.shape_of(inst);
      const Topo& topo = run.plan.topo[static_cast<int>(shape)];
      closed = std::max(closed, transparent ? transparent_lane_closed_form(shape, topo, 2)
                                            : march_cp_lane_closed_form(shape, topo, 2));
      ops[trial][inst] = relative_ops(tb, inst, run.s, shape == Shape::C || shape == Shape::D);
      dyn[trial][inst] = relative(tb.dyn_fail_cycles(inst), run.s);
      if (shape == Shape::D) sig[trial][inst] = march_read_sig(tb, ctx, inst);
    }
    done[trial] = tb.done_rise_cycle() - run.s;
    ctx.check(done[trial] == closed - 1 + kDoneDelay,
              "%s group %s ECC: mbist_done at s+%llu, closed form C %llu gives s+%llu",
              transparent ? "transparent" : "standard", ecc ? "with" : "without", ull(done[trial]),
              ull(closed), ull(closed - 1 + kDoneDelay));
    if (!transparent)
      ctx.check(!dyn[trial][c].empty(), "inst %d: the stuck cell never failed", c);
  }

  ctx.check(done[0] == done[1], "mbist_done at s+%llu with ECC, s+%llu without", ull(done[0]),
            ull(done[1]));
  for (int inst : members) {
    const Shape shape = tb.shape_of(inst);
    compare_ops(ctx, inst, ops[0][inst], ops[1][inst], shape_name(shape));
    if (shape == Shape::C || shape == Shape::D)
      ctx.check(dyn[0][inst] == dyn[1][inst], "inst %d: dyn_fail at s+%s with ECC, s+%s without",
                inst, march_cycles_text(dyn[0][inst]).c_str(),
                march_cycles_text(dyn[1][inst]).c_str());
    if (shape == Shape::D)
      ctx.check(sig[0][inst] == sig[1][inst], "inst %d: SIG 0x%016llx with ECC, 0x%016llx without",
                inst, ull(sig[0][inst]), ull(sig[1][inst]));
  }
}

SMB_TEST(ecc_tp_mixed_standard, CFG_REDUCED) { run_mixed(tb, ctx, false); }

SMB_TEST(ecc_tp_mixed_transparent, CFG_REDUCED) { run_mixed(tb, ctx, true); }

// ============================================================================
// Abort
// ============================================================================
// A standard ECC group with a stuck cell is aborted in its main pass. The
// pins, fails and status follow the group without ECC, and the counts and
// capture of the reads before the abort stay.
SMB_TEST(ecc_tp_abort_standard, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const std::vector<int> members = {a, b, c};
  fresh(tb, members, ctx.seed * 3 + 8);
  const uint32_t stuck_addr = 9;
  const int stuck_bit = 33;
  Fault fault = ecc_stuck_in_place(tb.mem(a), stuck_addr, stuck_bit);
  fault.value = 0;
  tb.mem(a).add_fault(fault);
  std::map<int, MacroModel> contents;
  for (int inst : members) contents.emplace(inst, tb.mem(inst));

  AbortRun runs[2];
  for (int trial = 0; trial < 2; ++trial) {
    runs[trial].run.plan = march_group(1, 5, members, kRows);
    runs[trial].run.plan.ecc = trial == 0;
    transparent_set_backgrounds(runs[trial].run.plan, {kBgSolid, kBgChecker}, 1);
    // a third of the way into the main pass of lane A
    const LaneResult lane = run_lane(march_lane_cfg(runs[trial].run.plan, Shape::A), nullptr);
    uint64_t main_start = 0;
    for (const ModelStep& step : lane.steps)
      if (step.pass == 1) {
        main_start = step.start;
        break;
      }
    const uint64_t offset = main_start + (lane.cost - main_start) / 3;
    if (!run_abort(tb, ctx, runs[trial], contents, offset)) return;
  }
  compare_aborts(ctx, runs[0], runs[1]);

  // every fail of the ECC run is a read with one failing bit, so a correctable read
  const AbortRun& ecc = runs[0];
  const size_t fails = ecc.dyn.at(a).size();
  ctx.check(fails > 0, "inst %d: the stuck cell failed no read before the abort", a);
  const EccRegs& regs = ecc.regs.at(a);
  ctx.check(reg::ecc_correctable(regs.count) == fails && reg::ecc_uncorrectable(regs.count) == 0,
            "inst %d: ECC_COUNT 0x%08x after the abort, %zu correctable reads failed before it",
            a, regs.count, fails);
  const uint8_t syndrome = ecc_ref_column(stuck_bit);
  const uint32_t capture = stuck_addr | (1u << 13) | (1u << 16) | (1u << 31);
  ctx.check(regs.capture == capture && regs.syndrome == syndrome && regs.tolerated == 0,
            "inst %d: %s after the abort, capture 0x%08x syndrome 0x%02x expected", a,
            ecc_regs_text(regs).c_str(), capture, syndrome);
  for (int inst : {b, c}) {
    const EccRegs& clean = ecc.regs.at(inst);
    ctx.check(clean.count == 0 && clean.capture == 0 && clean.syndrome == 0,
              "inst %d: %s after a clean aborted run", inst, ecc_regs_text(clean).c_str());
  }
  ctx.check(!ecc.ops.at(a).empty() && ecc.run.s + ecc.ops.at(a).back().offset < ecc.edge + kAbortQuiet,
            "inst %d: test op after the abort quiet time", a);
  ctx.check(ecc.done <= ecc.edge + kAbortMax, "mbist_done %llu cycles after the abort edge",
            ull(ecc.done - ecc.edge));
}

// A transparent ECC group with a correctable word is aborted in its
// prediction pass, and then in an element of its test pass. The lanes stop
// or restore the words as they would without ECC, and the counts of the
// reads before the stop stay.
SMB_TEST(ecc_tp_abort_transparent, CFG_REDUCED) {
  const int a = tb.first_of(Shape::A) + 2;
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C) + 1;
  const std::vector<int> members = {a, b, c};
  fresh(tb, members, ctx.seed * 19 + 2);
  ecc_flip_bits(tb, a, 11, {45});
  ecc_flip_bits(tb, b, 1, {72 + 64});
  std::map<int, MacroModel> contents;
  for (int inst : members) contents.emplace(inst, tb.mem(inst));

  for (int place = 0; place < 2; ++place) {
    AbortRun runs[2];
    for (int trial = 0; trial < 2; ++trial) {
      MarchGroup plan = transparent_group(0, 8, members, kRows);
      plan.ecc = trial == 0;
      plan.ecc_correct = trial == 0;
      transparent_set_backgrounds(plan, {kBgSolid, kBgLfsr}, 0x600DCAFEu);
      plan.topo[static_cast<int>(Shape::A)].row_bits = 3;
      runs[trial].run.plan = plan;
      // the prediction pass of lane A, or an element of its test pass
      const LaneResult lane = run_lane(march_lane_cfg(plan, Shape::A), nullptr);
      const uint64_t offset = place == 0 ? lane.test_start / 2 : test_pass_offset(ctx, lane, 8);
      if (!run_abort(tb, ctx, runs[trial], contents, offset)) return;

      // the words hold their contents again
      MarchRun view;
      view.plan = plan;
      for (int inst : members) view.before.emplace(inst, contents.at(inst));
      march_check_contents(tb, ctx, view);
    }
    compare_aborts(ctx, runs[0], runs[1]);

    // ECC_CORRECT set: no read fails, and each read of a bad word counts once
    const AbortRun& ecc = runs[0];
    const std::map<int, uint32_t> bad = {{a, 11u}, {b, 1u}};
    for (const auto& entry : bad) {
      const int inst = entry.first;
      uint32_t reads = 0;
      for (const RelOp& op : ecc.ops.at(inst)) reads += !op.we && op.addr == entry.second;
      const EccRegs& regs = ecc.regs.at(inst);
      ctx.check(reads > 0 && reg::ecc_correctable(regs.count) == reads &&
                    reg::ecc_uncorrectable(regs.count) == 0,
                "inst %d: ECC_COUNT 0x%08x after the abort, %u reads of word %u at the pins", inst,
                regs.count, reads, entry.second);
      const Bits word = contents.at(inst).peek(entry.second, false);
      uint32_t syndrome = 0;
      for (int w = 0; w < ecc_ref_code_words(tb.shape_of(inst)); ++w)
        syndrome |= static_cast<uint32_t>(ecc_ref_syndrome(word, w)) << (8 * w);
      ctx.check(reg::ecc_capture_valid(regs.capture) &&
                    reg::ecc_capture_addr(regs.capture) == entry.second &&
                    reg::ecc_capture_pass(regs.capture) == 1 && regs.syndrome == syndrome,
                "inst %d: %s after the abort, word %u syndromes 0x%04x expected", inst,
                ecc_regs_text(regs).c_str(), entry.second, syndrome);
      ctx.check(ecc.dyn.at(inst).empty(), "inst %d: dyn_fail with ECC_CORRECT set", inst);
    }
    ctx.check(!(ecc.status & reg::ST_FAIL), "STATUS 0x%08x, FAIL after an aborted run", ecc.status);
    if (ctx.failures()) {
      ctx.note("abort in the %s pass", place == 0 ? "prediction" : "test");
      return;
    }
  }
}
