// ============================================================================
// tests_two_port.cpp : concurrent reads and the built-in two-port program
// ============================================================================
#include <algorithm>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "two_port_util.h"

namespace {

constexpr int kRowBits = 3;         // 32 words of shape C per pass

const int kShapeC = static_cast<int>(Shape::C);

std::vector<int> everyone(const Tb& tb) {
  std::vector<int> members;
  for (int inst = 0; inst < tb.num_inst(); ++inst) members.push_back(inst);
  return members;
}

void clear_faults(Tb& tb, const std::vector<int>& members) {
  for (int inst : members) tb.mem(inst).clear_faults();
}

void set_backgrounds(MarchGroup& plan, const std::vector<int>& kinds, uint32_t seed) {
  plan.bg_count = static_cast<int>(kinds.size());
  for (int k = 0; k < kMaxBg; ++k) plan.bg_kind[k] = k < plan.bg_count ? kinds[k] : 0;
  plan.seed = seed;
}

// a fail of a concurrent read names a write of a concurrent element
bool concurrent_fail(const MarchRun& run, const ModelFail& fail) {
  const std::vector<uint32_t> program = march_program_words(run.plan);
  if (fail.instr < 0 || fail.instr >= static_cast<int>(program.size())) return false;
  const Instr element = decode_instr(program[fail.instr]);
  return element.kind == InstrKind::Element && element.conc && fail.op < element.nops &&
         element.write[fail.op];
}

// ============================================================================
// Port-interaction fault cases
// ============================================================================
struct FaultCase {
  PortFaultSite site;
  std::string   position;
};

std::vector<FaultCase> build_cases(TestCtx& ctx, const MacroModel& mem, const Topo& programmed,
                                   std::mt19937_64& random) {
  const uint32_t words = lane_passes(Shape::C, programmed).back().words;
  const int data_w = mem.data_w();
  std::vector<FaultCase> cases;
  int edge_sites[2] = {0, 0};

  for (const PortFaultVariant& variant : two_port_variants()) {
    // word 0 and the last word, where a neighbour may not exist
    for (int edge = 0; edge < 2; ++edge) {
      PortFaultSite site;
      const uint32_t victim = edge ? words - 1 : 0;
      const int first_bit = static_cast<int>(random() % data_w);
      if (!two_port_site(ctx, mem, programmed, victim, variant, first_bit, &site)) continue;
      cases.push_back({site, edge ? "last word" : "word 0"});
      ++edge_sites[edge];
    }

    // mid-array
    bool found = false;
    for (int tries = 0; tries < 64 && !found; ++tries) {
      const uint32_t victim = 1 + static_cast<uint32_t>(random() % (words - 2));
      const int first_bit = static_cast<int>(random() % data_w);
      PortFaultSite site;
      if (!two_port_site(ctx, mem, programmed, victim, variant, first_bit, &site)) continue;
      cases.push_back({site, "mid-array"});
      found = true;
    }
    ctx.check(found, "no mid-array site for %s", two_port_variant_text(variant).c_str());
  }

  // word 0 has no lower bit-line neighbour and the last word no higher one
  ctx.check(edge_sites[0] >= 4 && edge_sites[1] >= 4,
            "only %d sites at word 0 and %d at the last word", edge_sites[0], edge_sites[1]);
  return cases;
}

// Same cases for the same seed whatever the program, so the March C+ run
// sees exactly the faults the two-port program caught.
void run_fault_cases(Tb& tb, TestCtx& ctx, int prog) {
  std::mt19937_64 random(ctx.seed * 6151 + 11);
  const std::vector<int> members = march_members_of(tb, Shape::C);
  const std::vector<int> bg_sets[3] = {{0}, {1, 4}, {3, 2, 4}};

  int run_index = 0;
  int cases_run = 0;
  int mid_cases = 0;
  int model_caught = 0;
  for (int layout = 0; layout < 2; ++layout) {
    MarchGroup plan = march_group(0, 0, members, kRowBits);
    plan.prog = prog;
    Topo& programmed = plan.topo[kShapeC];
    if (layout == 1) {
      programmed = two_port_scrambled_topo(kRowBits);
      two_port_replace_macros(tb, members, programmed, ctx.seed * 977 + 5);
    }
    const std::vector<FaultCase> cases = build_cases(ctx, tb.mem(members[0]), programmed, random);

    for (size_t first = 0; first < cases.size(); first += members.size(), ++run_index) {
      plan.ctrl = run_index % NUM_CTRL;
      plan.group = (run_index * 7 + 1) % 16;
      set_backgrounds(plan, bg_sets[run_index % 3], static_cast<uint32_t>(random()));

      std::vector<const FaultCase*> placed(members.size(), nullptr);
      for (size_t k = 0; k < members.size(); ++k) {
        tb.mem(members[k]).clear_faults();
        if (first + k >= cases.size()) continue;
        placed[k] = &cases[first + k];
        tb.mem(members[k]).add_fault(placed[k]->site.fault);
      }

      MarchRun run;
      run.plan = plan;
      const int failures_before = ctx.failures();
      if (!two_port_run(tb, ctx, run)) return;
      two_port_check(tb, ctx, run);

      for (size_t k = 0; k < members.size(); ++k) {
        if (!placed[k]) continue;
        const FaultCase& item = *placed[k];
        const int inst = members[k];
        const LaneResult& result = run.result.at(inst);
        const bool rtl_fail = two_port_inst_fail(tb, ctx, inst);
        ++cases_run;
        model_caught += result.inst_fail();
        ctx.check(rtl_fail == result.inst_fail(), "inst %d, %s at %s: INST_FAIL %d, model %d",
                  inst, item.site.name.c_str(), item.position.c_str(), rtl_fail,
                  result.inst_fail());

        if (prog == reg::PROG_TWO_PORT) {
          ctx.check(result.inst_fail(), "model misses %s at %s on inst %d",
                    item.site.name.c_str(), item.position.c_str(), inst);
          // only concurrent reads of the victim word fail, in the victim bit
          Bits victim_bit;
          victim_bit.set(item.site.bit, true);
          for (const ModelFail& fail : result.fails)
            ctx.check(fail.pass == 1 && fail.addr == item.site.victim &&
                          fail.failing_bits == victim_bit && concurrent_fail(run, fail),
                      "inst %d, %s: model fail at @%u instr %d op %d is not a concurrent read of "
                      "the victim bit",
                      inst, item.site.name.c_str(), fail.addr, fail.instr, fail.op);
        } else if (item.position == "mid-array") {
          ++mid_cases;
          ctx.check(result.fails.empty(), "March C+ catches %s at %s on inst %d in the model",
                    item.site.name.c_str(), item.position.c_str(), inst);
        }
      }

      if (ctx.failures() != failures_before) {
        std::string names;
        for (size_t k = 0; k < members.size(); ++k)
          if (placed[k])
            names += " [inst " + std::to_string(members[k]) + ": " + placed[k]->site.name + " at " +
                     placed[k]->position + "]";
        ctx.note("run %d (%s layout, ctrl %d, group %d):%s", run_index,
                 layout ? "scrambled" : "reset", plan.ctrl, plan.group, names.c_str());
        return;
      }
    }
  }

  ctx.check(cases_run >= 32, "only %d fault cases ran", cases_run);
  if (prog == reg::PROG_MARCH_CP) ctx.check(mid_cases == 16, "%d mid-array cases", mid_cases);
  ctx.note("%d fault cases, %d caught by the model", cases_run, model_caught);
}

// ============================================================================
// Solid background at the pins
// ============================================================================
// Every write, and every expected word that the pins show (shapes A and B),
// is the solid background or its inverse, whatever BG_LIST holds.
void check_solid_pins(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const Topo& topo = run.plan.topo[static_cast<int>(shape)];
  const std::vector<PassGeom> passes = lane_passes(shape, topo);
  const Bits mask = Bits::ones(shape_macro_width(shape));
  for (const PinOp& op : march_test_ops(tb, inst)) {
    if (!op.we && shape == Shape::C) continue;
    const PassGeom& pass = op.spare ? passes.front() : passes.back();
    const Bits data = op.wdata & mask;
    const bool solid = data == pin_word(shape, topo, pass, op.addr, 0, 0, false) ||
                       data == pin_word(shape, topo, pass, op.addr, 0, 0, true);
    if (!ctx.check(solid, "inst %d: %s @%u in cycle %llu with data %s, not the solid background",
                   inst, op.we ? "write" : "read", op.addr,
                   static_cast<unsigned long long>(op.cycle),
                   data.to_hex(shape_macro_width(shape)).c_str()))
      return;
  }
}

// Every word sees 9 writes and 9 plain reads at the pins. On the register
// file 8 (N - 1) of the writes also carry a concurrent read.
void check_slots(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst, uint64_t pairs) {
  const Shape shape = tb.shape_of(inst);
  if (shape == Shape::D) return;
  const std::vector<PinOp> pins = march_test_ops(tb, inst);
  std::map<std::pair<bool, uint32_t>, int> writes, plain_reads;
  for (size_t k = 0; k < pins.size(); ++k) {
    const PinOp& op = pins[k];
    const bool concurrent = !op.we && k + 1 < pins.size() && pins[k + 1].we &&
                            pins[k + 1].cycle == op.cycle;
    if (op.we)
      ++writes[{op.spare, op.addr}];
    else if (!concurrent)
      ++plain_reads[{op.spare, op.addr}];
  }

  uint64_t words = 0;
  for (const PassGeom& pass : lane_passes(shape, run.plan.topo[static_cast<int>(shape)]))
    words += pass.words;
  bool exact = writes.size() == words && plain_reads.size() == words;
  for (const auto& entry : writes) exact &= entry.second == 9;
  for (const auto& entry : plain_reads) exact &= entry.second == 9;
  ctx.check(exact, "inst %d: not 9 writes and 9 plain reads on each of %llu words", inst,
            static_cast<unsigned long long>(words));

  const uint64_t main_words = lane_passes(shape, run.plan.topo[static_cast<int>(shape)]).back().words;
  const uint64_t want_pairs = shape == Shape::C ? 8 * (main_words - 1) : 0;
  ctx.check(pairs == want_pairs, "inst %d: %llu concurrent reads, expected %llu", inst,
            static_cast<unsigned long long>(pairs), static_cast<unsigned long long>(want_pairs));
}

// ============================================================================
// User programs
// ============================================================================
// Every order in both directions, CPOL 0 and 1, an element that starts with a
// write and one with two writes. Each concurrent read expects what the next
// word holds, so a fault-free macro passes. PAUSE 7 keeps the program
// fetch-exact on the four-word spare pass of shape B.
std::vector<uint32_t> orders_program(bool loop) {
  std::vector<uint32_t> words = {
      encode_element(AddrOrder::ColumnFast,     false, parse_ops("w0"), true),
      encode_element(AddrOrder::ColumnFast,     false, parse_ops("r0,w1"),    false, true, false),
      encode_element(AddrOrder::ColumnFast,     true,  parse_ops("r1,w0"),    false, true, true),
      encode_element(AddrOrder::RowFast,        false, parse_ops("w1,r1"),    false, true, false),
      encode_element(AddrOrder::RowFast,        true,  parse_ops("r1,w0"),    false, true, true),
      encode_element(AddrOrder::AddrComplement, false, parse_ops("r0,w1"),    false, true, false),
      encode_element(AddrOrder::AddrComplement, true,  parse_ops("r1,w0"),    false, true, true),
      encode_element(AddrOrder::ColumnFast,     true,  parse_ops("r0,w1,w0"), false, true, false),
      encode_element(AddrOrder::RowFast,        false, parse_ops("r0"))};
  if (loop) words.push_back(encode_loop());
  words.push_back(encode_pause(7));
  words.push_back(encode_end());
  return words;
}

// CPOL opposite to what the next word holds, so every concurrent read fails
std::vector<uint32_t> wrong_polarity_program() {
  return {encode_element(AddrOrder::ColumnFast,     false, parse_ops("w0")),
          encode_element(AddrOrder::RowFast,        false, parse_ops("r0,w1"), false, true, true),
          encode_element(AddrOrder::AddrComplement, true,  parse_ops("w0"),    false, true, false),
          encode_element(AddrOrder::ColumnFast,     false, parse_ops("r0,r0")),
          encode_end()};
}

// word-line aggressor lower with value 1 on the first member and bit-line
// aggressor higher with value 0 on the second, both caught by orders_program
// under the solid background
void add_user_faults(Tb& tb, TestCtx& ctx, const MarchGroup& plan, std::mt19937_64& random,
                     std::vector<PortFaultSite>& sites) {
  const std::vector<int> members = march_members_of(tb, Shape::C);
  const PortFaultVariant variants[2] = {{false, false, 1}, {true, true, 0}};
  const Topo& programmed = plan.topo[kShapeC];
  const uint32_t words = lane_passes(Shape::C, programmed).back().words;
  sites.assign(members.size(), PortFaultSite());
  for (size_t k = 0; k < members.size(); ++k) {
    MacroModel& mem = tb.mem(members[k]);
    mem.clear_faults();
    bool found = false;
    for (int tries = 0; tries < 64 && !found; ++tries) {
      const uint32_t victim = 1 + static_cast<uint32_t>(random() % (words - 2));
      found = two_port_site(ctx, mem, programmed, victim, variants[k % 2],
                            static_cast<int>(random() % mem.data_w()), &sites[k]);
    }
    if (ctx.check(found, "no site for %s on inst %d", two_port_variant_text(variants[k % 2]).c_str(),
                  members[k]))
      mem.add_fault(sites[k].fault);
  }
}

// the model fails each victim on a concurrent read of the first background
// and the RTL's INST_FAIL agrees
void check_caught(Tb& tb, TestCtx& ctx, const MarchRun& run,
                  const std::vector<PortFaultSite>& sites) {
  const std::vector<int> members = march_members_of(tb, Shape::C);
  for (size_t k = 0; k < members.size() && k < sites.size(); ++k) {
    bool at_victim = false;
    for (const ModelFail& fail : run.result.at(members[k]).fails)
      at_victim |= fail.pass == 1 && fail.bg == 0 && fail.addr == sites[k].victim &&
                   concurrent_fail(run, fail);
    ctx.check(at_victim, "model has no concurrent-read fail at the victim of %s on inst %d",
              sites[k].name.c_str(), members[k]);
    ctx.check(two_port_inst_fail(tb, ctx, members[k]), "inst %d passes with %s", members[k],
              sites[k].name.c_str());
  }
}

uint64_t ops_per_word(const std::vector<uint32_t>& program, bool reads_only) {
  uint64_t ops = 0;
  for (uint32_t word : program) {
    const Instr instr = decode_instr(word);
    if (instr.kind != InstrKind::Element) continue;
    for (int k = 0; k < instr.nops; ++k) ops += !reads_only || !instr.write[k];
  }
  return ops;
}

}  // namespace

// ============================================================================
// Port-interaction faults
// ============================================================================
SMB_TEST(two_port_fault_variants, CFG_REDUCED) { run_fault_cases(tb, ctx, reg::PROG_TWO_PORT); }

SMB_TEST(two_port_fault_variants_march_cp, CFG_REDUCED) {
  run_fault_cases(tb, ctx, reg::PROG_MARCH_CP);
}

// ============================================================================
// Backgrounds
// ============================================================================
SMB_TEST(two_port_backgrounds, CFG_REDUCED) {
  struct BgList {
    std::vector<int> kinds;
    uint32_t seed;
  };
  const BgList lists[6] = {{{0}, 1},
                           {{1}, 0x1234567u},
                           {{4}, 0},
                           {{2, 4}, 0x9E3779B9u},
                           {{3, 1}, 7},
                           {{1, 2, 3, 4, 0, 4, 3, 2}, 0xC0FFEEu}};
  const std::vector<int> members = everyone(tb);
  clear_faults(tb, members);

  for (int k = 0; k < 6; ++k) {
    MarchGroup plan = march_group(k % NUM_CTRL, 15 - 2 * k, members, 2);
    plan.prog = reg::PROG_TWO_PORT;
    set_backgrounds(plan, lists[k].kinds, lists[k].seed);

    MarchRun run;
    run.plan = plan;
    const int failures_before = ctx.failures();
    if (!two_port_run(tb, ctx, run)) return;
    two_port_check(tb, ctx, run);

    ctx.check(!tb.fail(), "mbist_fail on a fault-free run");
    for (int inst : members) {
      const LaneResult& result = run.result.at(inst);
      ctx.check(result.fails.empty(), "model fails inst %d on a fault-free run", inst);
      bool solid_index = true;
      for (const ModelOp& op : result.ops) solid_index &= op.bg == 0;
      ctx.check(solid_index, "model runs inst %d with a background index other than 0", inst);
      check_solid_pins(tb, ctx, run, inst);
      check_slots(tb, ctx, run, inst, two_port_check_pairs(tb, ctx, run, inst));
    }
    if (ctx.failures() != failures_before) {
      ctx.note("BG_COUNT %zu, first kind %d, seed 0x%08x", lists[k].kinds.size(),
               lists[k].kinds[0], lists[k].seed);
      return;
    }
  }
}

SMB_TEST(two_port_program_table, CFG_REDUCED) {
  const std::vector<uint32_t> table = {0x00000001u, 0x0060000Cu, 0x00700006u, 0x0260000Cu,
                                       0x02700006u, 0x0460000Cu, 0x04700006u, 0x0660000Cu,
                                       0x06700006u, 0x02000000u, 0x80000000u};
  const std::vector<uint32_t> model = two_port_program();
  ctx.check(model == table, "model two-port program has %zu words and differs from the table",
            model.size());
  for (uint64_t words : {1ull, 4ull, 32ull, 512ull, 8192ull})
    ctx.check(two_port_closed_form(words) == 18 * words + 1, "closed form of %llu words is %llu",
              static_cast<unsigned long long>(words),
              static_cast<unsigned long long>(two_port_closed_form(words)));
}

// ============================================================================
// Cycle count
// ============================================================================
SMB_TEST(two_port_cycle_count_mixed, CFG_REDUCED) {
  // slowest lane: A, then C, then D
  const int rows[3][4] = {{3, 3, 3, 3}, {1, 1, 4, 2}, {1, 2, 2, 4}};
  const Shape slowest[3] = {Shape::A, Shape::C, Shape::D};
  const std::vector<int> members = everyone(tb);
  clear_faults(tb, members);

  for (int k = 0; k < 3; ++k) {
    MarchGroup plan = march_group(3 - k, 4 + k, members, 0);
    plan.prog = reg::PROG_TWO_PORT;
    set_backgrounds(plan, {1, 4}, 0x5EEDu + static_cast<uint32_t>(k));
    for (int shape = 0; shape < 4; ++shape) plan.topo[shape].row_bits = rows[k][shape];

    MarchRun run;
    run.plan = plan;
    if (!two_port_run(tb, ctx, run)) return;
    two_port_check(tb, ctx, run);

    uint64_t cmax = 0;
    Shape top = Shape::A;
    for (int shape = 0; shape < 4; ++shape) {
      const uint64_t closed = two_port_lane_closed_form(static_cast<Shape>(shape), plan.topo[shape]);
      const auto lane = run.lane.find(shape);
      if (ctx.check(lane != run.lane.end(), "no lane %s in the run", shape_name(static_cast<Shape>(shape))))
        ctx.check(lane->second.cost == closed, "lane %s costs %llu in the model, 18N + 1 per pass gives %llu",
                  shape_name(static_cast<Shape>(shape)),
                  static_cast<unsigned long long>(lane->second.cost),
                  static_cast<unsigned long long>(closed));
      if (closed > cmax) {
        cmax = closed;
        top = static_cast<Shape>(shape);
      }
    }
    ctx.check(top == slowest[k], "slowest lane %s, expected %s", shape_name(top),
              shape_name(slowest[k]));
    ctx.check(tb.done_rise_cycle() == run.s + cmax - 1 + kDoneDelay,
              "case %d: mbist_done in cycle %llu, s %llu + Cmax %llu - 1 + 8", k,
              static_cast<unsigned long long>(tb.done_rise_cycle()),
              static_cast<unsigned long long>(run.s), static_cast<unsigned long long>(cmax));
    for (int inst : members)
      check_slots(tb, ctx, run, inst, two_port_check_pairs(tb, ctx, run, inst));
  }
}

SMB_TEST(two_port_cycle_count_full_depth_c, CFG_FULL) {
  const std::vector<int> members = march_members_of(tb, Shape::C);
  clear_faults(tb, members);
  MarchGroup plan = march_group(2, 11, members, 0);
  plan.prog = reg::PROG_TWO_PORT;

  MarchRun run;
  run.plan = plan;
  if (!two_port_run(tb, ctx, run)) return;
  two_port_check(tb, ctx, run);

  const uint64_t closed = two_port_lane_closed_form(Shape::C, plan.topo[kShapeC]);
  ctx.check(closed == 9217, "closed form for shape C at full depth is %llu",
            static_cast<unsigned long long>(closed));
  ctx.check(run.cmax == 9217, "model Cmax %llu", static_cast<unsigned long long>(run.cmax));
  ctx.check(tb.done_rise_cycle() == run.s + 9217 - 1 + kDoneDelay,
            "mbist_done in cycle %llu, s %llu + 9217 - 1 + 8",
            static_cast<unsigned long long>(tb.done_rise_cycle()),
            static_cast<unsigned long long>(run.s));
  ctx.check(!tb.fail(), "mbist_fail on a fault-free run");
}

// ============================================================================
// User programs with concurrent elements
// ============================================================================
SMB_TEST(two_port_user_orders, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 8191 + 3);
  const std::vector<int> members = march_members_of(tb, Shape::C);

  // fault-free over three backgrounds, reset layout
  {
    clear_faults(tb, members);
    MarchGroup plan = march_group(1, 3, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = orders_program(true);
    set_backgrounds(plan, {1, 4, 2}, static_cast<uint32_t>(random()));

    MarchRun run;
    run.plan = plan;
    if (!two_port_run(tb, ctx, run)) return;
    two_port_check(tb, ctx, run);
    ctx.check(!tb.fail(), "mbist_fail on a fault-free run");
    for (int inst : members) {
      ctx.check(run.result.at(inst).fails.empty(), "model fails inst %d on a fault-free run", inst);
      const uint64_t pairs = two_port_check_pairs(tb, ctx, run, inst);
      // seven concurrent elements with eight writes, 31 pairs each, three backgrounds
      ctx.check(pairs == 3 * 8 * 31, "inst %d: %llu concurrent reads", inst,
                static_cast<unsigned long long>(pairs));
    }
  }

  // every concurrent read fails, on both polarities
  {
    clear_faults(tb, members);
    MarchGroup plan = march_group(0, 7, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = wrong_polarity_program();
    set_backgrounds(plan, {0}, 1);

    MarchRun run;
    run.plan = plan;
    if (!two_port_run(tb, ctx, run)) return;
    two_port_check(tb, ctx, run);
    const uint32_t words = 1u << (kRowBits + shape_full_col_bits(Shape::C));
    for (int inst : members) {
      const LaneResult& result = run.result.at(inst);
      int concurrent = 0;
      for (const ModelFail& fail : result.fails) concurrent += concurrent_fail(run, fail);
      ctx.check(result.fails.size() == 2 * (words - 1) &&
                    concurrent == static_cast<int>(result.fails.size()),
                "inst %d: model has %zu fails, %d of them concurrent reads, expected %u", inst,
                result.fails.size(), concurrent, 2 * (words - 1));
    }
  }

  // port-interaction faults, scrambled layout, solid then column stripes
  {
    MarchGroup plan = march_group(2, 12, members, kRowBits);
    plan.prog = reg::PROG_USER;
    plan.ucode = orders_program(true);
    plan.topo[kShapeC] = two_port_scrambled_topo(kRowBits);
    set_backgrounds(plan, {0, 3}, static_cast<uint32_t>(random()));
    two_port_replace_macros(tb, members, plan.topo[kShapeC], ctx.seed * 131 + 9);
    std::vector<PortFaultSite> sites;
    add_user_faults(tb, ctx, plan, random, sites);

    MarchRun run;
    run.plan = plan;
    if (!two_port_run(tb, ctx, run)) return;
    two_port_check(tb, ctx, run);
    check_caught(tb, ctx, run, sites);
  }
}

SMB_TEST(two_port_user_mixed_shapes, CFG_REDUCED) {
  // shapes A, B and D execute every write alone
  std::mt19937_64 random(ctx.seed * 4099 + 1);
  const std::vector<int> members = everyone(tb);
  clear_faults(tb, members);
  MarchGroup plan = march_group(3, 9, members, 2);
  plan.topo[kShapeC].row_bits = kRowBits;
  plan.prog = reg::PROG_USER;
  plan.ucode = orders_program(false);
  set_backgrounds(plan, {0}, 1);
  std::vector<PortFaultSite> sites;
  add_user_faults(tb, ctx, plan, random, sites);

  MarchRun run;
  run.plan = plan;
  if (!two_port_run(tb, ctx, run)) return;
  two_port_check(tb, ctx, run);
  check_caught(tb, ctx, run, sites);

  for (int inst : members) {
    const Shape shape = tb.shape_of(inst);
    if (shape == Shape::C) continue;
    const uint64_t per_word = ops_per_word(plan.ucode, shape == Shape::D);
    uint64_t words = 0;
    for (const PassGeom& pass : lane_passes(shape, plan.topo[static_cast<int>(shape)]))
      words += pass.words;
    const size_t ops = march_test_ops(tb, inst).size();
    ctx.check(ops == per_word * words, "inst %d: %zu test ops at the pins, expected %llu", inst,
              ops, static_cast<unsigned long long>(per_word * words));
  }
  for (int inst : march_members_of(tb, Shape::C)) {
    const uint64_t pairs = two_port_check_pairs(tb, ctx, run, inst);
    ctx.check(pairs == 8 * 31, "inst %d: %llu concurrent reads, expected %d", inst,
              static_cast<unsigned long long>(pairs), 8 * 31);
  }
}

// ============================================================================
// Register rules
// ============================================================================
SMB_TEST(two_port_group_cfg_accepted, CFG_REDUCED) {
  for (int group = 0; group < 16; ++group) {
    const uint32_t value = reg::group_cfg_value(group % NUM_CTRL, reg::PROG_TWO_PORT);
    apb_write_ok(tb, ctx, reg::group_cfg(group), value, "GROUP_CFG");
    const uint32_t back = apb_read_ok(tb, ctx, reg::group_cfg(group), "GROUP_CFG");
    ctx.check(back == value, "GROUP_CFG[%d] reads 0x%08x after writing 0x%08x", group, back, value);
  }
}

SMB_TEST(two_port_locked_during_run, CFG_REDUCED) {
  const std::vector<int> members = march_members_of(tb, Shape::C);
  clear_faults(tb, members);
  MarchGroup plan = march_group(1, 6, members, 5);
  plan.prog = reg::PROG_TWO_PORT;

  // known microcode, so a refused write is seen to change nothing
  const uint32_t ucode_words[2] = {0x0060000Cu, 0x80000000u};
  for (int ctrl = 0; ctrl < NUM_CTRL; ++ctrl)
    for (int k = 0; k < 2; ++k) apb_write_ok(tb, ctx, reg::ucode(ctrl, 5 + k), ucode_words[k], "UCODE");

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  const uint32_t running_cfg = apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG");
  const uint32_t other_cfg = apb_read_ok(tb, ctx, reg::group_cfg(9), "GROUP_CFG");
  ctx.check(running_cfg == reg::group_cfg_value(plan.ctrl, reg::PROG_TWO_PORT),
            "GROUP_CFG[%d] reads 0x%08x before the run", plan.group, running_cfg);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  struct Probe {
    uint16_t    addr;
    uint32_t    value;
    const char* name;
  };
  const Probe probes[6] = {
      {reg::group_cfg(plan.group), reg::group_cfg_value(plan.ctrl, reg::PROG_MARCH_CP), "running GROUP_CFG"},
      {reg::group_cfg(plan.group), reg::group_cfg_value(0, reg::PROG_TWO_PORT),         "running GROUP_CFG"},
      {reg::group_cfg(9),          reg::group_cfg_value(2, reg::PROG_TWO_PORT),         "idle GROUP_CFG"},
      {reg::ucode(plan.ctrl, 0),   0x0070000Cu,                                         "running UCODE"},
      {reg::ucode(plan.ctrl, 5),   0x0270000Cu,                                         "running UCODE"},
      {reg::ucode(3, 6),           0x00000001u,                                         "idle UCODE"}};
  for (const Probe& probe : probes) {
    bool err = false;
    tb.apb_write(probe.addr, probe.value, &err);
    ctx.check(err, "write of %s (0x%04x = 0x%08x) during a two-port run accepted", probe.name,
              probe.addr, probe.value);
  }
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG") == running_cfg,
            "running GROUP_CFG changed during the run");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(9), "GROUP_CFG") == other_cfg,
            "idle GROUP_CFG changed during the run");
  ctx.check(tb.busy() && tb.done_rise_cycle() == 0,
            "run ended before the probes finished, the lock was not exercised");

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  two_port_check(tb, ctx, run);

  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG") == running_cfg,
            "running GROUP_CFG changed by a locked write");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(9), "GROUP_CFG") == other_cfg,
            "idle GROUP_CFG changed by a locked write");
  ctx.check(apb_read_ok(tb, ctx, reg::ucode(plan.ctrl, 0), "UCODE") == 0,
            "UCODE[%d][0] changed by a locked write", plan.ctrl);
  for (int ctrl = 0; ctrl < NUM_CTRL; ++ctrl)
    for (int k = 0; k < 2; ++k)
      ctx.check(apb_read_ok(tb, ctx, reg::ucode(ctrl, 5 + k), "UCODE") == ucode_words[k],
                "UCODE[%d][%d] changed by a locked write", ctrl, 5 + k);

  // the lock drops with done
  apb_write_ok(tb, ctx, reg::group_cfg(9), reg::group_cfg_value(2, reg::PROG_TWO_PORT), "GROUP_CFG");
  apb_write_ok(tb, ctx, reg::ucode(3, 6), 0x00000001u, "UCODE");
}
