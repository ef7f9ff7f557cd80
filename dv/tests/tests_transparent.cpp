// ============================================================================
// tests_transparent.cpp : transparent March runs against the model
// ============================================================================
#include <algorithm>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "log_util.h"
#include "transparent_util.h"

namespace {

const int kShapeA = static_cast<int>(Shape::A);
const int kShapeB = static_cast<int>(Shape::B);
const int kShapeC = static_cast<int>(Shape::C);
const int kShapeD = static_cast<int>(Shape::D);

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

void set_rows(MarchGroup& plan, int a, int b, int c, int d) {
  const int rows[4] = {a, b, c, d};
  for (int shape = 0; shape < 4; ++shape)
    plan.topo[shape].row_bits = rows[shape] > 0 ? rows[shape]
                                                : shape_full_row_bits(static_cast<Shape>(shape));
}

void fresh_contents(Tb& tb, const std::vector<int>& members, uint64_t seed,
                    const Topo* layouts = nullptr) {
  for (int inst : members) {
    const Shape shape = tb.shape_of(inst);
    if (shape == Shape::D) {
      tb.mem(inst).clear_faults();
      continue;
    }
    transparent_fresh_macro(tb, inst, seed * 1000003 + static_cast<uint64_t>(inst),
                            layouts ? &layouts[static_cast<int>(shape)] : nullptr);
  }
}

std::vector<int> with_roms(const Tb& tb, std::vector<int> members) {
  for (int inst : march_members_of(tb, Shape::D)) members.push_back(inst);
  return members;
}

// every cell of one macro against its content at the invoke
void check_unchanged(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst) {
  const MacroModel& seen = tb.mem(inst);
  const MacroModel& before = run.before.at(inst);
  uint64_t differ = 0;
  for (int row = 0; row < seen.phys_rows(); ++row)
    for (int col = 0; col < seen.phys_cols(); ++col)
      differ += seen.cell(row, col) != before.cell(row, col);
  ctx.check(differ == 0, "inst %d: %llu cells changed by a fault-free transparent run", inst,
            ull(differ));
}

// ============================================================================
// Programs
// ============================================================================
// no LOOP, so one background whatever BG_COUNT holds
std::vector<uint32_t> single_pass_program() {
  return {encode_element(AddrOrder::ColumnFast, true,  parse_ops("r0,w1,r1,r1")),
          encode_element(AddrOrder::RowFast,    false, parse_ops("r1,w0,w1,w0,r0")),
          encode_end()};
}

// The loop start is the second element, which expects the inverse. With one
// background the LOOP falls through and the program is valid; with two the
// taken LOOP starts that element on true data, which breaks R2.
std::vector<uint32_t> loop_start_program() {
  return {encode_element(AddrOrder::ColumnFast,     false, parse_ops("r0,w1,r1")),
          encode_element(AddrOrder::AddrComplement, false, parse_ops("r1,w0,r0"), true),
          encode_loop(),
          encode_element(AddrOrder::ColumnFast,     true,  parse_ops("r0")),
          encode_end()};
}

std::vector<uint32_t> lead_program() {
  return {encode_element(AddrOrder::ColumnFast, false, parse_ops("r0,r0")), encode_end()};
}

// ============================================================================
// Fault-free runs
// ============================================================================
struct CleanCase {
  int prog;
  std::vector<uint32_t> ucode;
  std::vector<int> kinds;
  uint32_t seed;
  int layout;                       // 0 reset, 1 twisted and scrambled, 2 mirror flipped
  int rows[4];
  bool roms;
};

void layouts_for(int layout, Topo out[4]) {
  for (int shape = 0; shape < 4; ++shape) {
    out[shape] = default_topo(static_cast<Shape>(shape));
    if (layout == 1) {
      out[shape].twist = true;
      out[shape].mirror = false;
      out[shape].scr_row = true;
      out[shape].scr_col = true;
    } else if (layout == 2) {
      out[shape].mirror = !out[shape].mirror;
      out[shape].scr_row = !out[shape].scr_row;
    }
  }
}

void run_clean(Tb& tb, TestCtx& ctx, const CleanCase& c, int index) {
  std::vector<int> members = transparent_members(tb);
  if (c.roms) members = with_roms(tb, members);
  MarchGroup plan = transparent_group(index % NUM_CTRL, (index * 5 + 2) % 16, members, 0);
  set_rows(plan, c.rows[0], c.rows[1], c.rows[2], c.rows[3]);
  plan.prog = c.prog;
  plan.ucode = c.ucode;
  transparent_set_backgrounds(plan, c.kinds, c.seed);

  Topo layouts[4];
  layouts_for(c.layout, layouts);
  for (int shape = 0; shape < 3; ++shape) {
    const int rows = plan.topo[shape].row_bits;
    plan.topo[shape] = layouts[shape];
    plan.topo[shape].row_bits = rows;
  }
  fresh_contents(tb, members, ctx.seed * 31 + static_cast<uint64_t>(index), layouts);

  MarchRun run;
  run.plan = plan;
  const int failures_before = ctx.failures();
  if (!transparent_run(tb, ctx, run)) return;
  transparent_check(tb, ctx, run, true);
  if (ctx.failures() != failures_before)
    ctx.note("case %d: program %d, BG_COUNT %d, first kind %d, seed 0x%08x, layout %d, ctrl %d, "
             "group %d", index, c.prog, plan.bg_count, plan.bg_kind[0], plan.seed, c.layout,
             plan.ctrl, plan.group);
}

// ============================================================================
// Faults
// ============================================================================
enum class FaultKind { StuckCell, StuckWord, DeadWrite, Coupling, Decode, Untested };
enum class Verdict { Fail, Pass, Model };

struct Placed {
  int         inst;
  Fault       fault;
  std::string name;
  Verdict     must;
};

struct Cell {
  int prow;
  int pcol;
};

Cell row_neighbour(const MacroModel& mem, const Cell& cell) {
  const int next = cell.pcol + 1;
  if (next % mem.mux() != 0) return {cell.prow, next};
  return {cell.prow, cell.pcol - 1};
}

std::string at_text(uint32_t addr, int bit) {
  return "word " + std::to_string(addr) + " bit " + std::to_string(bit);
}

Placed make_fault(FaultKind kind, int inst, const MacroModel& mem, const Topo& topo, int position,
                  std::mt19937_64& random) {
  const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
  const uint32_t addr = position == 0   ? 0u
                        : position == 1 ? words - 1
                                        : 1 + static_cast<uint32_t>(random() % (words - 2));
  const int bit = static_cast<int>(random() % mem.data_w());
  const Cell cell = {mem.prow_of(addr, false), mem.pcol_of(addr, bit)};
  Placed placed;
  placed.inst = inst;
  Fault& fault = placed.fault;

  switch (kind) {
    case FaultKind::StuckCell:
      fault.kind = Fault::StuckAt;
      fault.prow = cell.prow;
      fault.pcol = cell.pcol;
      fault.value = static_cast<int>(random() & 1);
      placed.name = "stuck-at-" + std::to_string(fault.value) + " " + at_text(addr, bit);
      placed.must = Verdict::Fail;
      break;
    case FaultKind::StuckWord:
      fault.kind = Fault::StuckWord;
      fault.addr = addr;
      for (int b = 0; b < mem.macro_w(); ++b) fault.word.set(b, random() & 1);
      placed.name = "stuck word " + std::to_string(addr);
      placed.must = Verdict::Fail;
      break;
    case FaultKind::DeadWrite:
      fault.kind = Fault::DeadWrite;
      placed.name = "dead write port";
      placed.must = Verdict::Fail;
      break;
    case FaultKind::Coupling: {
      const bool inversion = position != 1;
      const Cell aggressor = inversion ? Cell{cell.prow ^ 1, cell.pcol} : row_neighbour(mem, cell);
      fault.kind = inversion ? Fault::CouplingIn : Fault::CouplingId;
      fault.prow = cell.prow;
      fault.pcol = cell.pcol;
      fault.prow2 = aggressor.prow;
      fault.pcol2 = aggressor.pcol;
      fault.value = static_cast<int>(random() & 1);
      fault.transition = inversion ? -1 : static_cast<int>(random() % 3) - 1;
      placed.name = std::string(inversion ? "inversion coupling across rows, edge "
                                          : "idempotent coupling along the row, edge ") +
                    std::to_string(inversion ? fault.value : fault.transition) + ", " +
                    at_text(addr, bit);
      placed.must = Verdict::Model;
      break;
    }
    case FaultKind::Decode: {
      const int row = static_cast<int>(addr >> topo.col_bits);
      const int col = static_cast<int>(addr & ((1u << topo.col_bits) - 1));
      const int rows = 1 << topo.row_bits;
      if (position == 1) {
        fault.kind = Fault::ColDecode;
        fault.col = col;
        fault.col2 = col ^ 1;
        placed.name = "column decode " + std::to_string(col) + " to " + std::to_string(col ^ 1);
      } else {
        fault.kind = Fault::RowDecode;
        fault.row = row;
        fault.row2 = (row + 1 + static_cast<int>(random() % (rows - 1))) % rows;
        placed.name = "row decode " + std::to_string(row) + " to " + std::to_string(fault.row2);
      }
      placed.must = Verdict::Model;
      break;
    }
    case FaultKind::Untested: {
      // spare rows, spare I/O and rows past ROW_BITS are never accessed
      fault.kind = Fault::StuckAt;
      fault.value = static_cast<int>(random() & 1);
      if (mem.spare_rows() > 0 && position == 0) {
        const int spare = static_cast<int>(random() % mem.spare_rows());
        fault.prow = mem.rows() + spare;
        fault.pcol = static_cast<int>(random() % mem.phys_cols());
        placed.name = "stuck cell in spare row " + std::to_string(spare);
      } else if (mem.spare_io() > 0) {
        const int io = mem.data_w() + static_cast<int>(random() % mem.spare_io());
        fault.prow = cell.prow;
        fault.pcol = mem.pcol_of(addr, io);
        placed.name = "stuck spare I/O " + at_text(addr, io);
      } else {
        const uint32_t beyond = words + static_cast<uint32_t>(random() % words);
        fault.prow = mem.prow_of(beyond, false);
        fault.pcol = mem.pcol_of(beyond, bit);
        placed.name = "stuck cell past ROW_BITS, " + at_text(beyond, bit);
      }
      placed.must = Verdict::Pass;
      break;
    }
  }
  return placed;
}

void run_fault_kind(Tb& tb, TestCtx& ctx, FaultKind kind) {
  std::mt19937_64 random(ctx.seed * 0x9E3779B97F4A7C15ull + static_cast<uint64_t>(kind) * 977);
  const std::vector<int> members = transparent_members(tb);
  const std::vector<int> per_shape[3] = {march_members_of(tb, Shape::A),
                                         march_members_of(tb, Shape::B),
                                         march_members_of(tb, Shape::C)};
  // the solid background is in every list
  const std::vector<int> lists[3] = {{kBgSolid}, {kBgChecker, kBgSolid},
                                     {kBgSolid, kBgLfsr, kBgRowStripe}};
  int detected = 0;

  for (int position = 0; position < 3; ++position) {
    const int index = static_cast<int>(kind) * 3 + position;
    // distinct depths end the three lanes in different cycles, so every record is logged
    MarchGroup plan = transparent_group(index % NUM_CTRL, (index * 7 + 3) % 16, members, 0);
    set_rows(plan, 3, 2, 3, 3);
    transparent_set_backgrounds(plan, lists[position], static_cast<uint32_t>(random()));
    if (position == 2) {
      plan.prog = reg::PROG_USER;
      plan.ucode = transparent_orders_program();
    }
    fresh_contents(tb, members, random());

    std::vector<Placed> placed;
    for (int shape = 0; shape < 3; ++shape) {
      const std::vector<int>& group = per_shape[shape];
      const int inst = group[static_cast<size_t>(position) % group.size()];
      placed.push_back(make_fault(kind, inst, tb.mem(inst), plan.topo[shape], position, random));
      tb.mem(inst).add_fault(placed.back().fault);
    }

    MarchRun run;
    run.plan = plan;
    const int failures_before = ctx.failures();
    if (!transparent_run(tb, ctx, run)) return;
    transparent_check(tb, ctx, run, false);

    for (const Placed& item : placed) {
      const LaneResult& lane = run.result.at(item.inst);
      const Shape shape = tb.shape_of(item.inst);
      const bool model_fail = lane.inst_fail();
      detected += model_fail;
      if (item.must == Verdict::Fail)
        ctx.check(model_fail, "model passes inst %d with %s", item.inst, item.name.c_str());
      if (item.must == Verdict::Pass)
        ctx.check(!model_fail && !lane.spare_fail(), "model fails inst %d with %s", item.inst,
                  item.name.c_str());
      ctx.check(transparent_inst_fail(tb, ctx, item.inst) == model_fail,
                "inst %d with %s: INST_FAIL %d, model %d", item.inst, item.name.c_str(),
                !model_fail, model_fail);

      // the compare follows the test pass END, the lane's last cycle
      if (model_fail && plan.prog == reg::PROG_MARCH_CP) {
        const uint64_t cost =
            transparent_lane_closed_form(shape, plan.topo[static_cast<int>(shape)], plan.bg_count);
        const std::vector<uint64_t> expected = {run.s + cost - 1 + kFailDelay};
        ctx.check(tb.dyn_fail_cycles(item.inst) == expected,
                  "inst %d with %s: dyn_fail in %s, closed form gives %s", item.inst,
                  item.name.c_str(), march_cycles_text(tb.dyn_fail_cycles(item.inst)).c_str(),
                  march_cycles_text(expected).c_str());
      }
    }

    // the RA slices of the members take no input
    const uint32_t repaired = apb_read_ok(tb, ctx, SMB_RA_REPAIRED_LO, "RA_REPAIRED_LO");
    const uint32_t unrepairable = apb_read_ok(tb, ctx, SMB_RA_UNREP_LO, "RA_UNREP_LO");
    ctx.check(repaired == 0 && unrepairable == 0,
              "RA_REPAIRED_LO 0x%08x RA_UNREP_LO 0x%08x after a transparent run", repaired,
              unrepairable);
    for (const Placed& item : placed) {
      if (tb.shape_of(item.inst) == Shape::C) continue;
      apb_write_ok(tb, ctx, SMB_RA_SEL, static_cast<uint32_t>(item.inst), "RA_SEL");
      const uint32_t result = apb_read_ok(tb, ctx, SMB_RA_RESULT, "RA_RESULT");
      ctx.check((result & 3u) == 0, "inst %d with %s: RA_RESULT 0x%08x is not clean", item.inst,
                item.name.c_str(), result);
    }

    // the other members carry no fault
    for (int inst : members) {
      bool faulty = false;
      for (const Placed& item : placed) faulty |= item.inst == inst;
      if (faulty) continue;
      transparent_check_reference(tb, ctx, run, inst);
      check_unchanged(tb, ctx, run, inst);
    }

    if (ctx.failures() != failures_before) {
      std::string names;
      for (const Placed& item : placed)
        names += " [inst " + std::to_string(item.inst) + ": " + item.name + "]";
      ctx.note("position %d, program %d, BG_COUNT %d, ctrl %d, group %d:%s", position, plan.prog,
               plan.bg_count, plan.ctrl, plan.group, names.c_str());
      return;
    }
  }
  ctx.note("the model detects %d of 9 placed faults", detected);
}

// ============================================================================
// Rule breaks
// ============================================================================
struct RuleCase {
  const char* name;
  std::vector<uint32_t> program;
  int bg_count;
  int rule;
  int instr;                        // -1 past word 63
};

// cycles from the invoke's edge to s for a valid user program of the same group
uint64_t measure_lead(Tb& tb, TestCtx& ctx, const MarchGroup& base) {
  MarchRun run;
  run.plan = base;
  run.plan.ucode = lead_program();
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  march_invoke(tb, ctx, run);
  const uint64_t edge = tb.apb_last_ready_cycle() - 1;
  if (!march_finish(tb, ctx, run, march_watchdog(run))) return 0;
  transparent_check(tb, ctx, run, true);
  return run.s - edge;
}

void run_rule_case(Tb& tb, TestCtx& ctx, const RuleCase& c, int index, bool roms) {
  std::mt19937_64 random(ctx.seed * 7 + static_cast<uint64_t>(index) * 104729);
  std::vector<int> members = {tb.first_of(Shape::A), tb.first_of(Shape::A) + 1,
                              tb.first_of(Shape::B), tb.first_of(Shape::C)};
  if (roms) members.push_back(tb.first_of(Shape::D));
  MarchGroup plan = transparent_group(index % NUM_CTRL, (index * 3 + 1) % 16, members, 0);
  set_rows(plan, 2, 2, 3, 3);
  plan.prog = reg::PROG_USER;
  plan.ucode = c.program;
  const std::vector<int> kinds = {kBgSolid, kBgChecker, kBgLfsr, kBgColStripe,
                                  kBgRowStripe, kBgSolid, kBgLfsr, kBgChecker};
  transparent_set_backgrounds(plan, std::vector<int>(kinds.begin(), kinds.begin() + c.bg_count),
                              static_cast<uint32_t>(random()));

  // the break as the specification gives it
  uint64_t first_break = ~0ull;
  for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
    const TransparentRef ref = transparent_reference(c.program, c.bg_count, shape,
                                                     plan.topo[static_cast<int>(shape)], nullptr);
    ctx.check(ref.rule_error && ref.rule == c.rule && ref.error_instr == c.instr,
              "%s: reference on shape %s breaks R%d at instruction %d (error %d)", c.name,
              shape_name(shape), ref.rule, ref.error_instr, ref.rule_error);
    first_break = std::min(first_break, ref.error_offset);
  }
  const uint64_t lead = first_break == 0 ? measure_lead(tb, ctx, plan) : 0;

  fresh_contents(tb, members, random());
  std::map<int, uint64_t> sig_before;
  for (int inst : members)
    if (tb.shape_of(inst) == Shape::D) sig_before[inst] = march_read_sig(tb, ctx, inst);

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  march_invoke(tb, ctx, run);
  const uint64_t edge = tb.apb_last_ready_cycle() - 1;
  const int failures_before = ctx.failures();

  if (first_break > 0) {
    if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
    march_check(tb, ctx, run);
  } else {
    if (!ctx.check(tb.run_until_done(4000), "%s: mbist_done did not rise", c.name)) return;
    tb.tick(4);
    transparent_model_run(tb, run);
    ctx.check(!run.started, "%s: test ops at the pins of a program that breaks at once", c.name);
    const uint64_t done = tb.done_rise_cycle();
    ctx.check(done > edge + lead && done <= edge + lead + 16,
              "%s: mbist_done in cycle %llu, invoke edge %llu, s would be %llu", c.name, ull(done),
              ull(edge), ull(edge + lead));
  }
  transparent_check_error(tb, ctx, run);
  transparent_check_active(tb, ctx, {&run});
  transparent_check_log(tb, ctx, {&run});
  for (int inst : members) transparent_check_reference(tb, ctx, run, inst);
  for (const auto& entry : sig_before)
    ctx.check(march_read_sig(tb, ctx, entry.first) == entry.second,
              "%s: SIG of ROM inst %d changed by a group in error", c.name, entry.first);

  if (ctx.failures() != failures_before) {
    const LaneResult* broken = march_rule_error(run);
    ctx.note("%s: ctrl %d group %d BG_COUNT %d, model break R%d at instruction %d offset %llu",
             c.name, plan.ctrl, plan.group, plan.bg_count, broken ? broken->rule : 0,
             broken ? broken->error_instr : 0, ull(broken ? broken->error_offset : 0));
  }
}

// ============================================================================
// Several groups
// ============================================================================
MarchGroup standard_group(int ctrl, int group, const std::vector<int>& members, const Topo topo[4]) {
  MarchGroup plan = march_group(ctrl, group, members, 0);
  for (int shape = 0; shape < 4; ++shape) plan.topo[shape] = topo[shape];
  return plan;
}

void add_stuck(Tb& tb, int inst, const Topo& topo, std::mt19937_64& random) {
  MacroModel& mem = tb.mem(inst);
  const uint32_t words = 1u << (topo.row_bits + topo.col_bits);
  const uint32_t addr = static_cast<uint32_t>(random() % words);
  const int bit = static_cast<int>(random() % mem.data_w());
  mem.add_fault(stuck_at_fault(mem, addr, false, bit, static_cast<int>(random() & 1)));
}

// The standard groups run alone and then beside the transparent ones from
// the same contents. Each run is checked against the model, and every
// standard member must show the same ops and fails relative to its s.
void run_beside_standard(Tb& tb, TestCtx& ctx, const std::vector<MarchGroup>& transparent,
                         const std::vector<MarchGroup>& standard, uint64_t seed) {
  std::map<int, MacroModel> saved;
  for (const MarchGroup& plan : standard)
    for (int inst : plan.members) saved.emplace(inst, tb.mem(inst));

  std::vector<MarchRun> alone(standard.size());
  for (size_t k = 0; k < standard.size(); ++k) alone[k].plan = standard[k];
  if (!transparent_run_groups(tb, ctx, alone)) return;
  transparent_check_groups(tb, ctx, alone);

  std::map<int, std::vector<std::string>> ops_alone;
  std::map<int, std::vector<uint64_t>> fails_alone;
  for (const MarchRun& run : alone)
    for (int inst : run.plan.members) {
      ops_alone[inst] = transparent_relative_ops(tb, run, inst);
      for (uint64_t cycle : tb.dyn_fail_cycles(inst)) fails_alone[inst].push_back(cycle - run.s);
    }

  for (auto& entry : saved) tb.mem(entry.first) = entry.second;
  std::vector<int> fresh;
  for (const MarchGroup& plan : transparent)
    for (int inst : plan.members) fresh.push_back(inst);
  std::map<int, std::vector<Fault>> faults;
  for (int inst : fresh) faults[inst] = tb.mem(inst).faults();
  fresh_contents(tb, fresh, seed);
  for (const auto& entry : faults)
    for (const Fault& fault : entry.second) tb.mem(entry.first).add_fault(fault);

  std::vector<MarchRun> together;
  for (const MarchGroup& plan : transparent) {
    together.emplace_back();
    together.back().plan = plan;
  }
  for (const MarchGroup& plan : standard) {
    together.emplace_back();
    together.back().plan = plan;
  }
  if (!transparent_run_groups(tb, ctx, together)) return;
  transparent_check_groups(tb, ctx, together);

  for (const MarchRun& run : together) {
    if (run.plan.transparent) continue;
    for (int inst : run.plan.members) {
      const std::vector<std::string> ops = transparent_relative_ops(tb, run, inst);
      std::vector<uint64_t> fails;
      for (uint64_t cycle : tb.dyn_fail_cycles(inst)) fails.push_back(cycle - run.s);
      size_t first = 0;
      while (first < ops.size() && first < ops_alone[inst].size() && ops[first] == ops_alone[inst][first])
        ++first;
      ctx.check(ops == ops_alone[inst],
                "inst %d (group %d): %zu test ops beside the transparent group, %zu alone, first "
                "difference at op %zu", inst, run.plan.group, ops.size(), ops_alone[inst].size(),
                first);
      ctx.check(fails == fails_alone[inst],
                "inst %d (group %d): dyn_fail offsets %s beside the transparent group, %s alone",
                inst, run.plan.group, march_cycles_text(fails).c_str(),
                march_cycles_text(fails_alone[inst]).c_str());
    }
  }
}

// ============================================================================
// Register probes
// ============================================================================
// The microcode cannot be read during a run, so its probe is read back after it.
struct Probe {
  uint16_t    addr;
  uint32_t    value;
  const char* name;
  bool        readable;
};

void probe_locked(Tb& tb, TestCtx& ctx, const std::vector<Probe>& probes, const char* when) {
  for (const Probe& probe : probes) {
    const uint32_t before = probe.readable ? apb_read_ok(tb, ctx, probe.addr, probe.name) : 0;
    bool err = false;
    tb.apb_write(probe.addr, probe.value, &err);
    ctx.check(err, "write of %s (0x%04x = 0x%08x) %s accepted", probe.name, probe.addr,
              probe.value, when);
    if (!probe.readable) continue;
    const uint32_t after = apb_read_ok(tb, ctx, probe.addr, probe.name);
    ctx.check(after == before, "%s changed from 0x%08x to 0x%08x by a write %s", probe.name,
              before, after, when);
  }
}

}  // namespace

// ============================================================================
// Model and reference
// ============================================================================
SMB_TEST(transparent_model_reference, CFG_BOTH) {
  std::mt19937_64 random(ctx.seed * 613 + 1);

  // the table of section 8.2
  const std::vector<uint32_t> table = {0x1080002Cu, 0x00800006u, 0x0280002Cu, 0x02800006u,
                                       0x02000000u, 0x20000000u, 0x80000000u};
  ctx.check(transparent_march_cp_program() == table,
            "model transparent March C+ differs from the table of section 8.2");

  // closed form and the figures of section 22.6
  const uint64_t full[3] = {212996, 53252, 13316};
  for (int shape = 0; shape < 3; ++shape) {
    const Topo topo = default_topo(static_cast<Shape>(shape));
    const uint64_t words = 1ull << (topo.row_bits + topo.col_bits);
    ctx.check(transparent_lane_closed_form(static_cast<Shape>(shape), topo, 1) == full[shape] &&
                  transparent_march_cp_closed_form(words, 1) == full[shape],
              "shape %s at full depth: closed form %llu, model %llu, section 22.6 %llu",
              shape_name(static_cast<Shape>(shape)),
              ull(transparent_lane_closed_form(static_cast<Shape>(shape), topo, 1)),
              ull(transparent_march_cp_closed_form(words, 1)), ull(full[shape]));
  }
  for (uint64_t words : {4ull, 16ull, 512ull})
    for (int b : {1, 2, 8})
      ctx.check(transparent_march_cp_closed_form(words, b) == b * (26 * words + 2) + 2,
                "model closed form of %llu words and %d backgrounds", ull(words), b);

  // the signature step over random words of each width
  for (int width : {72, 144, 128, 64, 1}) {
    uint64_t mine = random();
    uint64_t model = mine;
    for (int k = 0; k < 50; ++k) {
      Bits data;
      for (int w = 0; w < Bits::kWords; ++w) data.w[w] = random();
      mine = transparent_reference_misr(mine, data, width);
      model = transparent_misr_step(model, data, width);
    }
    ctx.check(mine == model, "signature over %d-bit words: reference 0x%016llx, model 0x%016llx",
              width, ull(mine), ull(model));
  }

  // a word equal in both halves still moves the signature
  Bits halves;
  halves.w[0] = halves.w[1] = 0x0123456789ABCDEFull;
  ctx.check(transparent_reference_misr(0, halves, 128) != 0 &&
                transparent_misr_step(0, halves, 128) != 0,
            "a shape C word with equal halves cancels in the signature");

  // lanes over random contents
  const std::vector<std::vector<uint32_t>> programs = {
      transparent_march_cp_program(), transparent_orders_program(), single_pass_program(),
      loop_start_program(), rom_read_program()};
  for (size_t p = 0; p < programs.size(); ++p) {
    for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
      for (int b : {1, 2, 8}) {
        Topo topo = default_topo(shape);
        topo.row_bits = 1 + static_cast<int>(random() % 3);
        topo.twist = random() & 1;
        topo.scr_col = random() & 1;
        const MacroModel contents(shape, default_topo(shape), random());
        LaneCfg cfg;
        cfg.shape = shape;
        cfg.topo = topo;
        cfg.bg_count = b;
        for (int k = 0; k < kMaxBg; ++k) cfg.bg_kind[k] = static_cast<int>(random() % 5);
        cfg.seed = static_cast<uint32_t>(random());
        cfg.program = programs[p];
        cfg.transparent = true;
        MacroModel mem = contents;
        const LaneResult lane = run_lane(cfg, &mem);
        const TransparentRef ref = transparent_reference(programs[p], b, shape, topo, &contents);
        const bool agree = lane.transparent && lane.rule_error == ref.rule_error &&
                           lane.cost == ref.cost && lane_cost(cfg) == ref.cost &&
                           (ref.rule_error ? lane.rule == ref.rule && lane.error_instr == ref.error_instr
                                           : lane.predicted == ref.signature &&
                                                 lane.signature == ref.signature && lane.fails.empty());
        ctx.check(agree, "program %zu on shape %s, %d backgrounds: model cost %llu error %d "
                  "predicted 0x%016llx, reference cost %llu error %d signature 0x%016llx", p,
                  shape_name(shape), b, ull(lane.cost), lane.rule_error, ull(lane.predicted),
                  ull(ref.cost), ref.rule_error, ull(ref.signature));
        uint64_t differ = 0;
        for (int row = 0; row < mem.phys_rows(); ++row)
          for (int col = 0; col < mem.phys_cols(); ++col)
            differ += mem.cell(row, col) != contents.cell(row, col);
        ctx.check(differ == 0, "program %zu on shape %s: model leaves %llu cells changed", p,
                  shape_name(shape), ull(differ));
        if (ctx.failures()) return;
      }
    }
  }
}

// ============================================================================
// Fault-free runs
// ============================================================================
SMB_TEST(transparent_clean_builtin, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 2654435761u + 17);
  const uint32_t seeds[2] = {static_cast<uint32_t>(random()), static_cast<uint32_t>(random())};
  const std::vector<int> eight_solid = {kBgSolid,   kBgChecker, kBgRowStripe, kBgColStripe,
                                        kBgLfsr,    kBgLfsr,    kBgChecker,   kBgSolid};
  const std::vector<int> eight_other = {kBgChecker, kBgRowStripe, kBgColStripe, kBgLfsr,
                                        kBgLfsr,    kBgColStripe, kBgRowStripe, kBgChecker};
  const int prog = reg::PROG_MARCH_CP;
  //                                            seed      layout  rows          ROMs
  const std::vector<CleanCase> cases = {
      {prog, {}, {kBgSolid},                      1,        0,      {2, 2, 3, 3}, false},
      {prog, {}, {kBgChecker},                    1,        1,      {3, 2, 2, 3}, false},
      {prog, {}, {kBgSolid, kBgLfsr},             seeds[0], 0,      {2, 3, 2, 3}, false},
      {prog, {}, {kBgRowStripe, kBgColStripe},    7,        2,      {2, 2, 3, 3}, false},
      {prog, {}, eight_solid,                     0,        1,      {2, 2, 2, 3}, false},
      {prog, {}, eight_other,                     seeds[1], 0,      {2, 2, 2, 3}, false}};
  for (size_t k = 0; k < cases.size(); ++k) run_clean(tb, ctx, cases[k], static_cast<int>(k));
}

SMB_TEST(transparent_clean_user, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 40503 + 29);
  const uint32_t seeds[2] = {static_cast<uint32_t>(random()), static_cast<uint32_t>(random())};
  const std::vector<int> eight = {kBgLfsr,      kBgSolid,   kBgColStripe, kBgRowStripe,
                                  kBgChecker,   kBgLfsr,    kBgSolid,     kBgChecker};
  const int user = reg::PROG_USER;
  const std::vector<uint32_t> orders = transparent_orders_program();
  //                                                         seed      layout  rows          ROMs
  const std::vector<CleanCase> cases = {
      {user, orders,                {kBgSolid},                1,        0,      {2, 2, 2, 3}, false},
      {user, orders,                {kBgChecker, kBgLfsr},     seeds[0], 1,      {2, 2, 3, 3}, true},
      {user, orders,                eight,                     seeds[1], 2,      {2, 2, 2, 3}, false},
      {user, single_pass_program(), {kBgSolid, kBgColStripe},  3,        0,      {3, 2, 2, 3}, false},
      {user, loop_start_program(),  {kBgRowStripe},            5,        1,      {2, 3, 2, 3}, false},
      {reg::PROG_ROM_READ, {},      {kBgSolid, kBgChecker},    1,        0,      {3, 3, 3, 3}, true}};
  for (size_t k = 0; k < cases.size(); ++k)
    run_clean(tb, ctx, cases[k], static_cast<int>(k) + 8);
}

// ============================================================================
// Faults
// ============================================================================
SMB_TEST(transparent_fault_stuck_cell, CFG_REDUCED) { run_fault_kind(tb, ctx, FaultKind::StuckCell); }

SMB_TEST(transparent_fault_stuck_word, CFG_REDUCED) { run_fault_kind(tb, ctx, FaultKind::StuckWord); }

SMB_TEST(transparent_fault_dead_write, CFG_REDUCED) { run_fault_kind(tb, ctx, FaultKind::DeadWrite); }

SMB_TEST(transparent_fault_coupling, CFG_REDUCED) { run_fault_kind(tb, ctx, FaultKind::Coupling); }

SMB_TEST(transparent_fault_decode, CFG_REDUCED) { run_fault_kind(tb, ctx, FaultKind::Decode); }

SMB_TEST(transparent_fault_untested_cells, CFG_REDUCED) {
  run_fault_kind(tb, ctx, FaultKind::Untested);
}

// ============================================================================
// Rule breaks
// ============================================================================
SMB_TEST(transparent_rule_r1, CFG_REDUCED) {
  const AddrOrder col = AddrOrder::ColumnFast;
  const AddrOrder row = AddrOrder::RowFast;
  // the standard March C+ opens with a write element
  run_rule_case(tb, ctx, {"standard March C+ as microcode", march_cp_program(), 2, 1, 0}, 0, true);
  run_rule_case(tb, ctx,
                {"write first in the second element",
                 {encode_element(col, false, parse_ops("r0,w1,r1"), true),
                  encode_element(row, true, parse_ops("w0,r0")), encode_loop(),
                  encode_element(col, false, parse_ops("r0")), encode_end()},
                 1, 1, 1},
                1, false);
}

SMB_TEST(transparent_rule_r2, CFG_REDUCED) {
  const AddrOrder col = AddrOrder::ColumnFast;
  const AddrOrder row = AddrOrder::RowFast;
  run_rule_case(tb, ctx,
                {"true read on inverted data",
                 {encode_element(col, false, parse_ops("r0,w1,r1")),
                  encode_element(col, false, parse_ops("r0,w0")), encode_end()},
                 1, 2, 1},
                2, false);
  // the lane refuses the element before its first read, which is valid
  run_rule_case(tb, ctx,
                {"wrong read late in an element",
                 {encode_element(col, false, parse_ops("r0,r0")),
                  encode_element(row, true, parse_ops("r0,w1,r1,w0,r1")), encode_end()},
                 1, 2, 1},
                3, true);
  run_rule_case(tb, ctx, {"loop start on inverted reads", loop_start_program(), 2, 2, 1}, 4, false);
}

SMB_TEST(transparent_rule_r3, CFG_REDUCED) {
  const AddrOrder col = AddrOrder::ColumnFast;
  const AddrOrder row = AddrOrder::RowFast;
  run_rule_case(tb, ctx,
                {"inverted at LOOP",
                 {encode_element(col, false, parse_ops("r0,w1"), true), encode_loop(),
                  encode_element(col, false, parse_ops("r1")), encode_end()},
                 2, 3, 1},
                5, false);
  // PAUSE and WAIT neither pause nor wait in the prediction pass
  run_rule_case(tb, ctx,
                {"inverted at END after PAUSE and WAIT",
                 {encode_element(col, false, parse_ops("r0,r0")), encode_pause(50),
                  encode_element(row, false, parse_ops("r0")), encode_wait(),
                  encode_element(row, true, parse_ops("r0,w1,r1")), encode_end()},
                 1, 3, 5},
                6, true);
  // running past word 63 acts as END
  std::vector<uint32_t> past_end = {encode_element(col, false, parse_ops("r0,w1"))};
  while (past_end.size() < kUcodeDepth)
    past_end.push_back(encode_element(past_end.size() % 2 ? row : col, past_end.size() % 3 == 0,
                                      parse_ops("r1")));
  run_rule_case(tb, ctx, {"inverted past word 63", past_end, 1, 3, -1}, 7, false);
}

// The same microcode runs in a transparent group, which breaks R1 at once,
// and then in a standard group on the same controller, while a transparent
// group runs on another controller.
SMB_TEST(transparent_rule_then_standard, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 8191 + 5);
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  Topo topo[4];
  for (int shape = 0; shape < 4; ++shape) topo[shape] = default_topo(static_cast<Shape>(shape));
  topo[kShapeA].row_bits = 2;
  topo[kShapeB].row_bits = 2;
  topo[kShapeC].row_bits = 3;

  MarchGroup broken = standard_group(1, 2, {a, b, c}, topo);
  broken.transparent = true;
  broken.prog = reg::PROG_USER;
  broken.ucode = march_cp_program();
  transparent_set_backgrounds(broken, {kBgSolid, kBgChecker}, 3);
  MarchGroup after = broken;
  after.group = 6;
  after.transparent = false;
  after.members = {a + 1, b + 1, c + 1};
  MarchGroup beside = standard_group(3, 4, {a + 2, a + 3}, topo);
  beside.transparent = true;
  transparent_set_backgrounds(beside, {kBgSolid, kBgLfsr}, static_cast<uint32_t>(random()));

  std::vector<int> everyone = {a, b, c, a + 1, b + 1, c + 1, a + 2, a + 3};
  fresh_contents(tb, everyone, random());
  add_stuck(tb, a + 1, topo[kShapeA], random);
  add_stuck(tb, a + 3, topo[kShapeA], random);

  std::vector<MarchRun> runs(3);
  runs[0].plan = broken;
  runs[1].plan = after;
  runs[2].plan = beside;
  if (!transparent_run_groups(tb, ctx, runs)) return;
  transparent_check_groups(tb, ctx, runs);
  ctx.check(march_rule_error(runs[0]) && !runs[0].started,
            "the transparent group does not break R1 at once in the model");
  ctx.check(runs[1].started && runs[1].result.at(a + 1).inst_fail(),
            "the standard group after the break did not run or misses its stuck cell");
}

// ============================================================================
// Cycle count
// ============================================================================
SMB_TEST(transparent_cycle_count_shapes, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 92821 + 3);
  const std::vector<int> lists[3] = {{kBgSolid},
                                     {kBgLfsr, kBgSolid},
                                     {kBgSolid, kBgChecker, kBgRowStripe, kBgColStripe, kBgLfsr,
                                      kBgChecker, kBgLfsr, kBgSolid}};
  int index = 0;
  for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
    const std::vector<int> members = march_members_of(tb, shape);
    for (const std::vector<int>& kinds : lists) {
      MarchGroup plan = transparent_group(index % NUM_CTRL, (index * 11 + 5) % 16, members, 0);
      set_rows(plan, 3, 3, 4, 3);
      transparent_set_backgrounds(plan, kinds, static_cast<uint32_t>(random()));
      fresh_contents(tb, members, random());

      MarchRun run;
      run.plan = plan;
      if (!transparent_run(tb, ctx, run)) return;
      transparent_check(tb, ctx, run, true);
      const uint64_t closed =
          transparent_lane_closed_form(shape, plan.topo[static_cast<int>(shape)], plan.bg_count);
      ctx.check(run.cmax == closed, "shape %s, %d backgrounds: model Cmax %llu, closed form %llu",
                shape_name(shape), plan.bg_count, ull(run.cmax), ull(closed));
      ctx.check(tb.done_rise_cycle() == run.s + closed - 1 + kDoneDelay,
                "shape %s, %d backgrounds: mbist_done in cycle %llu, s %llu + %llu - 1 + 8",
                shape_name(shape), plan.bg_count, ull(tb.done_rise_cycle()), ull(run.s),
                ull(closed));
      ++index;
    }
  }
}

// The ROM members run the table as a standard lane and check their MISR.
SMB_TEST(transparent_cycle_count_rom_members, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 31337 + 9);
  const std::vector<int> members = with_roms(tb, transparent_members(tb));
  struct RomCase {
    int rows[4];
    std::vector<int> kinds;
    Shape slowest;
    bool bad_rom;
  };
  const RomCase cases[3] = {{{3, 2, 3, 3}, {kBgSolid, kBgChecker}, Shape::A, false},
                            {{1, 1, 1, 5}, {kBgLfsr}, Shape::D, false},
                            {{1, 2, 3, 2}, {kBgSolid, kBgRowStripe, kBgLfsr}, Shape::C, true}};
  for (int k = 0; k < 3; ++k) {
    const RomCase& c = cases[k];
    MarchGroup plan = transparent_group(3 - k, 13 - k, members, 0);
    set_rows(plan, c.rows[0], c.rows[1], c.rows[2], c.rows[3]);
    transparent_set_backgrounds(plan, c.kinds, static_cast<uint32_t>(random()));
    fresh_contents(tb, members, random());

    const int bad = tb.first_of(Shape::D) + 1;
    if (c.bad_rom) {
      MacroModel& rom = tb.mem(bad);
      const uint32_t words = 1u << (c.rows[3] + shape_full_col_bits(Shape::D));
      const uint32_t addr = static_cast<uint32_t>(random() % words);
      Fault fault = stuck_at_fault(rom, addr, false, static_cast<int>(random() % rom.data_w()), 0);
      fault.value = !rom.cell(fault.prow, fault.pcol);
      rom.add_fault(fault);
    }

    MarchRun run;
    run.plan = plan;
    if (!transparent_run(tb, ctx, run)) return;
    transparent_check(tb, ctx, run, !c.bad_rom);
    if (c.bad_rom)
      for (int inst : transparent_members(tb)) {
        transparent_check_reference(tb, ctx, run, inst);
        check_unchanged(tb, ctx, run, inst);
      }

    uint64_t cmax = 0;
    Shape top = Shape::A;
    for (int shape = 0; shape < 4; ++shape) {
      const uint64_t closed =
          transparent_lane_closed_form(static_cast<Shape>(shape), plan.topo[shape], plan.bg_count);
      const auto lane = run.lane.find(shape);
      if (ctx.check(lane != run.lane.end(), "no lane %s", shape_name(static_cast<Shape>(shape))))
        ctx.check(lane->second.cost == closed, "case %d lane %s: model cost %llu, closed form %llu",
                  k, shape_name(static_cast<Shape>(shape)), ull(lane->second.cost), ull(closed));
      if (closed > cmax) {
        cmax = closed;
        top = static_cast<Shape>(shape);
      }
    }
    ctx.check(top == c.slowest, "case %d: slowest lane %s, expected %s", k, shape_name(top),
              shape_name(c.slowest));
    ctx.check(tb.done_rise_cycle() == run.s + cmax - 1 + kDoneDelay,
              "case %d: mbist_done in cycle %llu, s %llu + Cmax %llu - 1 + 8", k,
              ull(tb.done_rise_cycle()), ull(run.s), ull(cmax));
    for (int inst : march_members_of(tb, Shape::D)) {
      const bool mismatch = run.signature.at(inst) != run.exp_sig.at(inst);
      ctx.check(mismatch == (c.bad_rom && inst == bad), "case %d: ROM inst %d signature %s", k,
                inst, mismatch ? "mismatches" : "matches");
      ctx.check(transparent_inst_fail(tb, ctx, inst) == mismatch, "case %d: ROM inst %d INST_FAIL",
                k, inst);
    }
    if (c.bad_rom) tb.mem(bad).clear_faults();
  }
}

SMB_TEST(transparent_cycle_count_full_depth_bc, CFG_REDUCED) {
  const Shape shapes[2] = {Shape::B, Shape::C};
  const uint64_t figures[2] = {53252, 13316};
  for (int k = 0; k < 2; ++k) {
    const std::vector<int> members = march_members_of(tb, shapes[k]);
    MarchGroup plan = transparent_group(k + 1, 4 + k, members, 0);
    fresh_contents(tb, members, ctx.seed + 11 * static_cast<uint64_t>(k));

    MarchRun run;
    run.plan = plan;
    if (!transparent_run(tb, ctx, run)) return;
    transparent_check(tb, ctx, run, true);
    ctx.check(run.cmax == figures[k], "shape %s at full depth: model Cmax %llu, section 22.6 %llu",
              shape_name(shapes[k]), ull(run.cmax), ull(figures[k]));
    ctx.check(tb.done_rise_cycle() == run.s + figures[k] - 1 + kDoneDelay,
              "shape %s at full depth: mbist_done in cycle %llu, s %llu + %llu - 1 + 8",
              shape_name(shapes[k]), ull(tb.done_rise_cycle()), ull(run.s), ull(figures[k]));
  }
}

// Shape A at full depth takes about three minutes on the full tile, so the
// tile runs shape B on an instance above 31.
SMB_TEST(transparent_cycle_count_full_depth_tile, CFG_FULL) {
  const std::vector<int> members = {tb.first_of(Shape::B) + tb.num_of(Shape::B) - 3};
  MarchGroup plan = transparent_group(2, 9, members, 0);
  transparent_set_backgrounds(plan, {kBgChecker}, 1);
  fresh_contents(tb, members, ctx.seed + 5);

  MarchRun run;
  run.plan = plan;
  if (!transparent_run(tb, ctx, run)) return;
  transparent_check(tb, ctx, run, true);
  ctx.check(run.cmax == 53252, "model Cmax %llu, section 22.6 gives 53252", ull(run.cmax));
  ctx.check(tb.done_rise_cycle() == run.s + 53252 - 1 + kDoneDelay,
            "mbist_done in cycle %llu, s %llu + 53252 - 1 + 8", ull(tb.done_rise_cycle()),
            ull(run.s));
}

// ============================================================================
// Beside standard groups
// ============================================================================
SMB_TEST(transparent_concurrent_standard, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 5381 + 77);
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);
  Topo topo[4];
  for (int shape = 0; shape < 4; ++shape) topo[shape] = default_topo(static_cast<Shape>(shape));
  topo[kShapeA].row_bits = 3;
  topo[kShapeB].row_bits = 2;
  topo[kShapeC].row_bits = 3;
  topo[kShapeD].row_bits = 3;

  MarchGroup live = standard_group(0, 2, {a, a + 1, b, c}, topo);
  live.transparent = true;
  transparent_set_backgrounds(live, {kBgSolid, kBgLfsr}, static_cast<uint32_t>(random()));

  MarchGroup march = standard_group(1, 5, {a + 2, b + 1, d}, topo);
  transparent_set_backgrounds(march, {kBgChecker}, 1);
  MarchGroup user = standard_group(2, 9, {a + 3, c + 1}, topo);
  user.prog = reg::PROG_USER;
  user.ucode = {encode_element(AddrOrder::ColumnFast, false, parse_ops("w0")),
                encode_element(AddrOrder::RowFast, false, parse_ops("r0,w1"), true),
                encode_element(AddrOrder::AddrComplement, true, parse_ops("r1,w0,r0")),
                encode_loop(),
                encode_pause(7),
                encode_end()};
  transparent_set_backgrounds(user, {kBgRowStripe, kBgColStripe}, static_cast<uint32_t>(random()));
  MarchGroup rom = standard_group(3, 12, {d + 1}, topo);
  rom.prog = reg::PROG_ROM_READ;

  const std::vector<int> everyone = transparent_members(tb);
  fresh_contents(tb, with_roms(tb, everyone), random());
  add_stuck(tb, a + 1, topo[kShapeA], random);
  add_stuck(tb, a + 2, topo[kShapeA], random);
  add_stuck(tb, c + 1, topo[kShapeC], random);
  run_beside_standard(tb, ctx, {live}, {march, user, rom}, random());
}

SMB_TEST(transparent_concurrent_two_port, CFG_REDUCED) {
  std::mt19937_64 random(ctx.seed * 3571 + 13);
  const int a = tb.first_of(Shape::A);
  const int b = tb.first_of(Shape::B);
  const int c = tb.first_of(Shape::C);
  const int d = tb.first_of(Shape::D);
  Topo topo[4];
  for (int shape = 0; shape < 4; ++shape) topo[shape] = default_topo(static_cast<Shape>(shape));
  topo[kShapeA].row_bits = 2;
  topo[kShapeB].row_bits = 3;
  topo[kShapeC].row_bits = 3;
  topo[kShapeD].row_bits = 2;

  // a transparent user program and then a ROM read on controller 3
  MarchGroup live = standard_group(3, 1, {a, b, c}, topo);
  live.transparent = true;
  live.prog = reg::PROG_USER;
  live.ucode = transparent_orders_program();
  transparent_set_backgrounds(live, {kBgSolid, kBgChecker}, static_cast<uint32_t>(random()));
  MarchGroup rom = standard_group(3, 11, {d, d + 1}, topo);
  rom.prog = reg::PROG_ROM_READ;
  transparent_set_backgrounds(rom, {kBgSolid, kBgChecker}, live.seed);

  MarchGroup two_port = standard_group(1, 8, {c + 1, a + 1, b + 1}, topo);
  two_port.prog = reg::PROG_TWO_PORT;
  MarchGroup march = standard_group(0, 3, {a + 2, a + 3}, topo);
  transparent_set_backgrounds(march, {kBgSolid, kBgLfsr}, static_cast<uint32_t>(random()));

  const std::vector<int> everyone = transparent_members(tb);
  fresh_contents(tb, with_roms(tb, everyone), random());
  add_stuck(tb, c, topo[kShapeC], random);
  add_stuck(tb, c + 1, topo[kShapeC], random);
  run_beside_standard(tb, ctx, {live}, {rom, two_port, march}, random());
}

// ============================================================================
// Registers
// ============================================================================
SMB_TEST(transparent_group_cfg_rules, CFG_REDUCED) {
  const uint32_t transparent = SMB_GCFG_TRANSPARENT;
  ctx.check(transparent == 1u << 8, "SMB_GCFG_TRANSPARENT is 0x%x, not bit 8", transparent);

  // PROG 0, 1 and 2 with TRANSPARENT on every group and controller
  for (int group = 0; group < 16; ++group) {
    for (int prog = 0; prog < 3; ++prog) {
      const uint32_t value = reg::group_cfg_value((group + prog) % NUM_CTRL, prog) | transparent;
      apb_write_ok(tb, ctx, reg::group_cfg(group), value, "GROUP_CFG");
      const uint32_t back = apb_read_ok(tb, ctx, reg::group_cfg(group), "GROUP_CFG");
      ctx.check(back == value, "GROUP_CFG[%d] reads 0x%08x after writing 0x%08x", group, back, value);
    }
  }

  // TRANSPARENT with PROG 3, whole word and merged from strobes
  struct Refusal {
    uint32_t    before;
    uint32_t    data;
    uint8_t     strobes;
    const char* what;
  };
  const Refusal refusals[4] = {
      {reg::group_cfg_value(1, reg::PROG_USER) | transparent,
       reg::group_cfg_value(2, reg::PROG_TWO_PORT) | transparent, 0xF, "whole word"},
      {reg::group_cfg_value(0, reg::PROG_MARCH_CP),
       reg::group_cfg_value(3, reg::PROG_TWO_PORT) | transparent, 0xF, "whole word"},
      {reg::group_cfg_value(1, reg::PROG_MARCH_CP) | transparent,
       reg::group_cfg_value(1, reg::PROG_TWO_PORT), 0x1, "PROG byte under TRANSPARENT"},
      {reg::group_cfg_value(2, reg::PROG_TWO_PORT), transparent, 0x2,
       "TRANSPARENT byte over PROG 3"}};
  for (int k = 0; k < 4; ++k) {
    const Refusal& r = refusals[k];
    const int group = 3 + 4 * k;
    apb_write_ok(tb, ctx, reg::group_cfg(group), r.before, "GROUP_CFG");
    bool err = false;
    tb.apb_write(reg::group_cfg(group), r.data, &err, r.strobes);
    ctx.check(err, "GROUP_CFG[%d] write 0x%08x strobes 0x%x over 0x%08x (%s) accepted", group,
              r.data, r.strobes, r.before, r.what);
    const uint32_t back = apb_read_ok(tb, ctx, reg::group_cfg(group), "GROUP_CFG");
    ctx.check(back == r.before, "GROUP_CFG[%d] reads 0x%08x after a refused write, was 0x%08x",
              group, back, r.before);
  }

  // the same strobes are accepted where the merged value is legal
  apb_write_ok(tb, ctx, reg::group_cfg(5), reg::group_cfg_value(3, reg::PROG_ROM_READ), "GROUP_CFG");
  bool err = false;
  tb.apb_write(reg::group_cfg(5), transparent, &err, 0x2);
  ctx.check(!err, "TRANSPARENT byte over PROG 1 refused");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(5), "GROUP_CFG") ==
                (reg::group_cfg_value(3, reg::PROG_ROM_READ) | transparent),
            "GROUP_CFG[5] after the TRANSPARENT byte write");
  apb_write_ok(tb, ctx, reg::group_cfg(6), reg::group_cfg_value(1, reg::PROG_TWO_PORT), "GROUP_CFG");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(6), "GROUP_CFG") ==
                reg::group_cfg_value(1, reg::PROG_TWO_PORT),
            "GROUP_CFG[6] with PROG 3 and no TRANSPARENT");
}

SMB_TEST(transparent_locked_during_run, CFG_REDUCED) {
  const std::vector<int> members = {tb.first_of(Shape::A) + 2, tb.first_of(Shape::B)};
  MarchGroup plan = transparent_group(2, 10, members, 0);
  set_rows(plan, 4, 3, 3, 3);
  transparent_set_backgrounds(plan, {kBgSolid, kBgChecker}, 0x1234567u);
  fresh_contents(tb, members, ctx.seed + 41);

  const uint32_t idle_cfg = reg::group_cfg_value(1, reg::PROG_USER) | SMB_GCFG_TRANSPARENT;
  apb_write_ok(tb, ctx, reg::group_cfg(9), idle_cfg, "GROUP_CFG");
  apb_write_ok(tb, ctx, reg::ucode(2, 4), 0x0280002Cu, "UCODE");

  MarchRun run;
  run.plan = plan;
  march_program(tb, ctx, run.plan);
  apb_write_ok(tb, ctx, SMB_LOG_MODE, SMB_LOG_MODE_COUNT, "LOG_MODE");
  const uint32_t running_cfg = apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG");
  ctx.check(running_cfg == (reg::group_cfg_value(2, reg::PROG_MARCH_CP) | SMB_GCFG_TRANSPARENT),
            "GROUP_CFG[%d] reads 0x%08x before the run", plan.group, running_cfg);
  march_invoke(tb, ctx, run);
  if (!march_wait_start(tb, ctx, run, 400)) return;

  const std::vector<Probe> probes = {
      {reg::group_cfg(plan.group), reg::group_cfg_value(2, reg::PROG_MARCH_CP), "running GROUP_CFG",
       true},
      {reg::group_cfg(plan.group), reg::group_cfg_value(2, reg::PROG_USER) | SMB_GCFG_TRANSPARENT,
       "running GROUP_CFG", true},
      {reg::group_cfg(9), reg::group_cfg_value(0, reg::PROG_MARCH_CP) | SMB_GCFG_TRANSPARENT,
       "idle GROUP_CFG", true},
      {reg::ucode(2, 4), 0x0080002Cu, "UCODE", false},
      {reg::bg_list(2), 0x4u, "BG_LIST", true},
      {reg::inst_cfg(members[0]), 0u, "INST_CFG", true}};

  // prediction pass, then test pass of the slower lane
  const LaneResult& lane = run.lane.at(kShapeA);
  ctx.check(tb.cycle() < run.s + lane.test_start, "the prediction pass ended before the probes");
  probe_locked(tb, ctx, probes, "in the prediction pass");
  while (tb.cycle() < run.s + lane.test_start + 20 && !tb.done()) tb.tick();
  probe_locked(tb, ctx, probes, "in the test pass");
  ctx.check(tb.busy() && tb.done_rise_cycle() == 0,
            "run ended before the probes finished, the lock was not exercised");

  if (!march_finish(tb, ctx, run, march_watchdog(run))) return;
  transparent_check(tb, ctx, run, true);

  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG") == running_cfg,
            "running GROUP_CFG changed by a locked write");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(9), "GROUP_CFG") == idle_cfg,
            "idle GROUP_CFG changed by a locked write");
  ctx.check(apb_read_ok(tb, ctx, reg::ucode(2, 4), "UCODE") == 0x0280002Cu,
            "UCODE[2][4] changed by a locked write");

  // the lock drops with done
  apb_write_ok(tb, ctx, reg::group_cfg(9), reg::group_cfg_value(3, reg::PROG_ROM_READ) |
                                               SMB_GCFG_TRANSPARENT, "GROUP_CFG");
  apb_write_ok(tb, ctx, reg::group_cfg(plan.group), reg::group_cfg_value(0, reg::PROG_USER) |
                                                        SMB_GCFG_TRANSPARENT, "GROUP_CFG");
  ctx.check(apb_read_ok(tb, ctx, reg::group_cfg(plan.group), "GROUP_CFG") ==
                (reg::group_cfg_value(0, reg::PROG_USER) | SMB_GCFG_TRANSPARENT),
            "GROUP_CFG[%d] after the run", plan.group);
}
