// ============================================================================
// tests_ecc_random.cpp : random faults and invoke runs of ECC groups
// ============================================================================
#include <algorithm>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "ecc_util.h"
#include "random_util.h"

namespace {

constexpr uint64_t kFaultSalt   = 0xECC0F;
constexpr uint64_t kInvokeSalt  = 0xECC1A;
constexpr int      kFaultTrials = 32;
constexpr int      kInvokeRuns  = 12;
constexpr uint64_t kMaxCost     = 9000;

const Shape kShapes[4] = {Shape::A, Shape::B, Shape::C, Shape::D};

// ----------------------------------------------------------------------------
// Draws
// ----------------------------------------------------------------------------
uint64_t pick(std::mt19937_64& random, uint64_t low, uint64_t high) {
  return low + random() % (high - low + 1);
}

bool chance(std::mt19937_64& random, double p) {
  return static_cast<double>(random() % 1000000) < p * 1000000.0;
}

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

std::vector<int> coded_instances(const Tb& tb) {
  std::vector<int> list = march_members_of(tb, Shape::A);
  for (int inst : march_members_of(tb, Shape::B)) list.push_back(inst);
  return list;
}

bool is_coded(const Tb& tb, int inst) { return ecc_code_words(tb.shape_of(inst)) > 0; }

uint32_t tested_words(const MarchGroup& plan, Shape shape) {
  return 1u << (plan.topo[static_cast<int>(shape)].row_bits + shape_full_col_bits(shape));
}

// ----------------------------------------------------------------------------
// Fault kinds
// ----------------------------------------------------------------------------
enum class Kind {
  DataCell,
  CheckCell,
  SpareRowCell,
  SpareColumnCell,
  StuckWord,
  CellsInWord,
  CellPerCodeWord,
  TableOverflow,
  ModelFault,
  Count
};

constexpr int kKinds = static_cast<int>(Kind::Count);

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::DataCell:        return "data cell";
    case Kind::CheckCell:       return "check cell";
    case Kind::SpareRowCell:    return "spare row cell";
    case Kind::SpareColumnCell: return "spare column cell";
    case Kind::StuckWord:       return "stuck word";
    case Kind::CellsInWord:     return "cells in one code word";
    case Kind::CellPerCodeWord: return "cell per code word";
    case Kind::TableOverflow:   return "table overflow";
    default:                    return "macro model fault";
  }
}

struct FaultDraw {
  Tb&              tb;
  std::mt19937_64& random;
  const MarchGroup& plan;
  std::vector<std::string> text;

  void place(int inst, const Fault& fault, const std::string& what) {
    tb.mem(inst).add_fault(fault);
    text.push_back(std::to_string(inst) + shape_name(tb.shape_of(inst)) + " " + what);
  }

  uint32_t address(int inst) {
    return static_cast<uint32_t>(random() % tested_words(plan, tb.shape_of(inst)));
  }

  void cell(int inst, uint32_t addr, int bit, const char* what) {
    const int value = static_cast<int>(random() & 1);
    place(inst, ecc_stuck_pin(tb.mem(inst), addr, bit, value),
          std::string(what) + " @" + std::to_string(addr) + " bit " + std::to_string(bit) +
              " pin " + std::to_string(value));
  }

  int code_word(int inst) {
    return static_cast<int>(random() % ecc_code_words(tb.shape_of(inst)));
  }

  void add(int inst, Kind kind) {
    const Shape shape = tb.shape_of(inst);
    MacroModel& mem = tb.mem(inst);
    switch (kind) {
      case Kind::DataCell:
        cell(inst, address(inst), kEccWordBits * code_word(inst) + static_cast<int>(random() % 64),
             "data cell");
        break;

      case Kind::CheckCell:
        cell(inst, address(inst),
             kEccWordBits * code_word(inst) + kEccDataBits + static_cast<int>(random() % 8),
             "check cell");
        break;

      case Kind::SpareRowCell: {
        const int row = static_cast<int>(random() % mem.spare_rows());
        const int column = static_cast<int>(random() % mem.mux());
        const int bit = static_cast<int>(random() % mem.macro_w());
        const int value = static_cast<int>(random() & 1);
        place(inst, ecc_stuck_spare_pin(mem, row, column, bit, value),
              "spare row " + std::to_string(row) + " column " + std::to_string(column) + " bit " +
                  std::to_string(bit) + " pin " + std::to_string(value));
        break;
      }

      case Kind::SpareColumnCell:
        cell(inst, address(inst), mem.data_w() + static_cast<int>(random() % mem.spare_io()),
             "spare I/O cell");
        break;

      case Kind::StuckWord: {
        Fault fault;
        fault.kind = Fault::StuckWord;
        fault.addr = address(inst);
        const uint64_t style = random() % 3;
        if (style > 0)
          for (int bit = 0; bit < mem.macro_w(); ++bit) fault.word.set(bit, random() & 1);
        if (style == 2) fault.word = ecc_encoded(fault.word, ecc_code_words(shape));
        const char* names[3] = {"zero", "random", "code word"};
        place(inst, fault,
              std::string("stuck word @") + std::to_string(fault.addr) + " " + names[style] + " " +
                  fault.word.to_hex(mem.macro_w()));
        break;
      }

      case Kind::CellsInWord: {
        const uint32_t addr = address(inst);
        const int word = code_word(inst);
        std::vector<int> bits(kEccWordBits);
        for (int k = 0; k < kEccWordBits; ++k) bits[k] = k;
        std::shuffle(bits.begin(), bits.end(), random);
        const int count = static_cast<int>(pick(random, 2, 3));
        for (int k = 0; k < count; ++k)
          cell(inst, addr, kEccWordBits * word + bits[k], "cell of one code word");
        break;
      }

      case Kind::CellPerCodeWord: {
        const uint32_t addr = address(inst);
        for (int word = 0; word < ecc_code_words(shape); ++word)
          cell(inst, addr, kEccWordBits * word + static_cast<int>(random() % kEccWordBits),
               "cell per code word");
        break;
      }

      case Kind::TableOverflow: {
        std::vector<uint32_t> words(tested_words(plan, shape));
        for (uint32_t k = 0; k < words.size(); ++k) words[k] = k;
        std::shuffle(words.begin(), words.end(), random);
        const size_t count = std::min<size_t>(words.size(), pick(random, kEccTableSize + 1, 7));
        for (size_t k = 0; k < count; ++k)
          cell(inst, words[k], kEccWordBits * code_word(inst) + static_cast<int>(random() % 64),
               "single-cell word");
        break;
      }

      default: {
        std::string what;
        const Fault fault = random_fault(random, mem, plan.topo[static_cast<int>(shape)], &what);
        place(inst, fault, what);
        break;
      }
    }
  }
};

// ----------------------------------------------------------------------------
// Groups
// ----------------------------------------------------------------------------
uint64_t group_cost(const Tb& tb, const MarchGroup& plan) {
  uint64_t cost = 0;
  for (Shape shape : kShapes)
    for (int inst : plan.members)
      if (tb.shape_of(inst) == shape) {
        cost = std::max(cost, lane_cost(march_lane_cfg(plan, shape)));
        break;
      }
  return cost;
}

bool program_exact(const Tb& tb, const MarchGroup& plan) {
  for (int inst : plan.members)
    if (!fetch_exact(march_lane_cfg(plan, tb.shape_of(inst)))) return false;
  return true;
}

void draw_program(const Tb& tb, std::mt19937_64& random, MarchGroup& plan) {
  const uint64_t roll = random() % 100;
  if (roll < 55) return;
  if (roll < 80) {
    RandomConfig config;
    for (int s = 0; s < 4; ++s) config.topo[s] = plan.topo[s];
    RandomGroup group;
    group.members = plan.members;
    group.bg_count = plan.bg_count;
    for (int k = 0; k < kMaxBg; ++k) group.bg_kind[k] = plan.bg_kind[k];
    group.seed = plan.seed;
    RandomProgramRules rules;
    rules.want_exact = true;
    rules.max_cost = kMaxCost;
    random_pick_program(tb, random, config, group, rules);
    plan.prog = reg::PROG_USER;
    plan.ucode = group.ucode;
    // march_invoke fails a user program that stalls on fetch
    if (!program_exact(tb, plan)) {
      plan.prog = reg::PROG_MARCH_CP;
      plan.ucode.clear();
    }
    return;
  }
  plan.prog = roll < 92 ? reg::PROG_TWO_PORT : reg::PROG_ROM_READ;
}

// Members are drawn from A and B, with C and D now and then. `need_b`
// keeps a shape B member for a fault that needs two code words.
MarchGroup draw_group(const Tb& tb, std::mt19937_64& random, bool need_b, double member_share,
                      double correct_share) {
  std::vector<int> members;
  for (int inst : coded_instances(tb))
    if (chance(random, member_share)) members.push_back(inst);
  const std::vector<int> shape_b = march_members_of(tb, Shape::B);
  bool has_b = false;
  for (int inst : members) has_b |= tb.shape_of(inst) == Shape::B;
  if (need_b && !has_b) members.push_back(shape_b[random() % shape_b.size()]);
  if (members.empty()) {
    const std::vector<int> coded = coded_instances(tb);
    members.push_back(coded[random() % coded.size()]);
  }
  for (Shape other : {Shape::C, Shape::D}) {
    if (!chance(random, 0.3)) continue;
    for (int inst : march_members_of(tb, other))
      if (chance(random, 0.6)) members.push_back(inst);
  }
  std::sort(members.begin(), members.end());
  members.erase(std::unique(members.begin(), members.end()), members.end());

  MarchGroup plan = ecc_group(members, 0, chance(random, correct_share));
  for (Shape shape : kShapes) {
    const int deepest = chance(random, 0.15) ? 5 : 4;
    plan.topo[static_cast<int>(shape)].row_bits =
        static_cast<int>(pick(random, 1, std::min(deepest, shape_full_row_bits(shape))));
  }

  RandomGroup backgrounds;
  random_backgrounds(random, backgrounds);
  plan.bg_count = backgrounds.bg_count;
  for (int k = 0; k < kMaxBg; ++k) plan.bg_kind[k] = backgrounds.bg_kind[k];
  plan.seed = backgrounds.seed;
  while (plan.bg_count > 1 && group_cost(tb, plan) > kMaxCost) --plan.bg_count;

  draw_program(tb, random, plan);
  return plan;
}

std::string group_text(const Tb& tb, const MarchGroup& plan) {
  std::ostringstream text;
  text << (plan.ecc ? (plan.ecc_correct ? "ECC_CORRECT" : "ECC") : "no ECC") << " members";
  for (int inst : plan.members) text << " " << inst << shape_name(tb.shape_of(inst));
  text << " ROW_BITS";
  for (Shape shape : kShapes)
    text << " " << shape_name(shape) << plan.topo[static_cast<int>(shape)].row_bits;
  const char* programs[4] = {"March C+", "ROM read", "user", "two-port"};
  text << " prog " << programs[plan.prog & 3] << " bg " << plan.bg_count << " [";
  for (int k = 0; k < plan.bg_count; ++k) text << plan.bg_kind[k];
  text << "] seed 0x" << std::hex << plan.seed << std::dec;
  if (plan.prog == reg::PROG_USER) text << " program {" << random_program_text(plan.ucode) << "}";
  return text.str();
}

std::string list_text(const std::vector<std::string>& items) {
  std::string text;
  for (const std::string& item : items) text += " [" + item + "]";
  return text.empty() ? " none" : text;
}

// ----------------------------------------------------------------------------
// Bench state
// ----------------------------------------------------------------------------
// Every macro loses its faults, the coded ones get fresh code words, and
// RA_CMD.CLEAR empties the RA slices and the tolerated-cell tables.
void fresh_bench(Tb& tb, TestCtx& ctx, EccBench& bench, std::mt19937_64& random) {
  for (int inst = 0; inst < tb.num_inst(); ++inst) tb.mem(inst).clear_faults();
  for (int inst : coded_instances(tb)) ecc_fill_random(tb.mem(inst), random());
  ecc_clear(tb, ctx, bench);
}

// ECC_TOLERATED of every coded instance against the table the model carries
void check_carried_tables(Tb& tb, TestCtx& ctx, const char* when) {
  for (int inst : coded_instances(tb)) {
    const uint32_t held = apb_read_ok(tb, ctx, reg::ecc_tolerated(inst), "ECC_TOLERATED");
    ctx.check(held == static_cast<uint32_t>(tb.ecc_table(inst).count()),
              "%s: inst %d ECC_TOLERATED %u before the invoke, model table %s", when, inst, held,
              ecc_table_text(tb.ecc_table(inst)).c_str());
  }
}

// The model's tables against the rules of the table: never more than four
// entries, one per address and code word, entries only added and only with
// ECC_CORRECT set.
void check_table_rules(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when) {
  for (int inst : run.plan.members) {
    if (!is_coded(tb, inst)) continue;
    const EccTable& before = run.ecc_before.at(inst);
    const EccTable& after = run.result.at(inst).ecc.table;
    ctx.check(after.count() <= kEccTableSize, "%s: inst %d model table %s", when, inst,
              ecc_table_text(after).c_str());
    for (int k = 0; k < after.count(); ++k)
      for (int j = 0; j < k; ++j)
        ctx.check(after.entries[k].addr != after.entries[j].addr ||
                      after.entries[k].code_word != after.entries[j].code_word,
                  "%s: inst %d model table %s holds one code word twice", when, inst,
                  ecc_table_text(after).c_str());

    const bool grows = run.plan.ecc && run.plan.ecc_correct;
    bool prefix = before.count() <= after.count();
    for (int k = 0; prefix && k < before.count(); ++k)
      prefix = before.entries[k] == after.entries[k];
    ctx.check(prefix && (grows || before == after),
              "%s: inst %d model table %s after %s, %s at the invoke", when, inst,
              ecc_table_text(after).c_str(), grows ? "ECC_CORRECT" : "a run without ECC_CORRECT",
              ecc_table_text(before).c_str());
  }
}

// a fault-free ROM member ends with its golden signature
void check_rom_members(Tb& tb, TestCtx& ctx, const MarchRun& run, const char* when) {
  for (int inst : run.plan.members) {
    if (tb.shape_of(inst) != Shape::D) continue;
    const uint64_t sig = march_read_sig(tb, ctx, inst);
    ctx.check(sig == run.exp_sig.at(inst) && sig == run.signature.at(inst),
              "%s: inst %d SIG 0x%016llx, EXP_SIG 0x%016llx, model 0x%016llx", when, inst, ull(sig),
              ull(run.exp_sig.at(inst)), ull(run.signature.at(inst)));
  }
}

// ----------------------------------------------------------------------------
// Outcome tally
// ----------------------------------------------------------------------------
struct Tally {
  int runs = 0;
  int tolerated = 0;        // a run added an entry
  int full = 0;             // a table full with a member still failing
  int uncorrectable = 0;
  int inst_fail = 0;
  int spare_fail = 0;
  int carried = 0;          // a member started with entries left by an earlier run
  int carried_correct = 0;  // the same under ECC_CORRECT

  void add(const Tb& tb, const MarchRun& run) {
    ++runs;
    bool grew = false, filled = false, double_error = false, failed = false, spare = false;
    bool held = false;
    for (int inst : run.plan.members) {
      const LaneResult& result = run.result.at(inst);
      failed |= result.inst_fail();
      spare |= result.spare_fail();
      if (!is_coded(tb, inst)) continue;
      const EccTable& before = run.ecc_before.at(inst);
      held |= before.count() > 0;
      if (!result.ecc.active) continue;
      grew |= result.ecc.table.count() > before.count();
      filled |= result.ecc.table.full() && run.plan.ecc_correct && result.inst_fail();
      double_error |= result.ecc.uncorrectable > 0;
    }
    tolerated += grew;
    full += filled;
    uncorrectable += double_error;
    inst_fail += failed;
    spare_fail += spare;
    carried += held;
    carried_correct += held && run.plan.ecc_correct;
  }

  std::string text() const {
    std::ostringstream out;
    out << runs << " runs: " << tolerated << " tolerated a cell, " << full
        << " failed beside a full table, " << uncorrectable << " uncorrectable, " << inst_fail
        << " INST_FAIL, " << spare_fail << " SPARE_FAIL, " << carried
        << " started with a carried table, " << carried_correct << " of them with ECC_CORRECT";
    return out.str();
  }
};

}  // namespace

// ============================================================================
// Random faults
// ============================================================================
SMB_TEST(ecc_random_faults, CFG_REDUCED) {
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);

  Tally tally;
  std::vector<Kind> deck;
  for (int trial = 0; trial < kFaultTrials; ++trial) {
    std::mt19937_64 random = random_trial_random(ctx, kFaultSalt, trial);

    // every kind leads once in each round of trials
    if (deck.empty()) {
      for (int k = 0; k < kKinds; ++k) deck.push_back(static_cast<Kind>(k));
      std::mt19937_64 order = random_trial_random(ctx, kFaultSalt + 1, trial / kKinds);
      std::shuffle(deck.begin(), deck.end(), order);
    }
    const Kind lead = deck.back();
    deck.pop_back();

    fresh_bench(tb, ctx, bench, random);
    const double correct_share = lead == Kind::TableOverflow ? 0.75 : 0.5;
    MarchRun run;
    run.plan = draw_group(tb, random, lead == Kind::CellPerCodeWord, 0.55, correct_share);

    std::vector<int> coded;
    for (int inst : run.plan.members)
      if (is_coded(tb, inst)) coded.push_back(inst);
    std::vector<int> lead_pool = coded;
    if (lead == Kind::CellPerCodeWord) {
      lead_pool.clear();
      for (int inst : coded)
        if (tb.shape_of(inst) == Shape::B) lead_pool.push_back(inst);
    }

    FaultDraw draw{tb, random, run.plan, {}};
    draw.add(lead_pool[random() % lead_pool.size()], lead);
    for (int inst : coded) {
      const int extra = static_cast<int>(random() % 3);
      for (int k = 0; k < extra; ++k) draw.add(inst, static_cast<Kind>(random() % kKinds));
    }
    for (int inst : run.plan.members)
      if (tb.shape_of(inst) == Shape::C && chance(random, 0.4)) {
        const int bit = static_cast<int>(random() % tb.mem(inst).data_w());
        const int value = static_cast<int>(random() & 1);
        const uint32_t addr = draw.address(inst);
        draw.place(inst, stuck_main(tb.mem(inst), addr, bit, value),
                   "stuck-at-" + std::to_string(value) + " @" + std::to_string(addr) + " bit " +
                       std::to_string(bit));
      }

    const std::string when = "trial " + std::to_string(trial);
    ctx.note("seed %llu %s, lead %s: %s | faults%s", ull(ctx.seed), when.c_str(), kind_name(lead),
             group_text(tb, run.plan).c_str(), list_text(draw.text).c_str());

    const int failures = ctx.failures();
    if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
    check_table_rules(tb, ctx, run, when.c_str());
    check_rom_members(tb, ctx, run, when.c_str());
    tally.add(tb, run);
    if (ctx.failures() != failures) {
      ctx.note("seed %llu %s failed, later trials skipped", ull(ctx.seed), when.c_str());
      return;
    }
  }

  ctx.note("%s", tally.text().c_str());
  ctx.check(tally.tolerated > 0 && tally.full > 0 && tally.uncorrectable > 0 && tally.inst_fail > 0,
            "the draws missed a case: %s", tally.text().c_str());
}

// ============================================================================
// Invokes with and without RA_CMD.CLEAR
// ============================================================================
SMB_TEST(ecc_random_invokes, CFG_REDUCED) {
  EccBench bench(tb);
  ecc_start(tb, ctx, bench);

  Tally tally;
  int clears = 0;
  for (int sequence = 0; sequence < kInvokeRuns; ++sequence) {
    std::mt19937_64 random = random_trial_random(ctx, kInvokeSalt, sequence);
    fresh_bench(tb, ctx, bench, random);

    // Faults are placed within two rows of every shape, so every draw of
    // ROW_BITS tests them. Single data cells dominate to fill the tables.
    MarchGroup span = ecc_group(coded_instances(tb), 1, false);
    FaultDraw draw{tb, random, span, {}};
    for (int inst : coded_instances(tb)) {
      const int cells = static_cast<int>(random() % 6);
      for (int k = 0; k < cells; ++k) draw.add(inst, Kind::DataCell);
      if (chance(random, 0.4)) draw.add(inst, static_cast<Kind>(random() % kKinds));
    }
    ctx.note("seed %llu sequence %d: faults%s", ull(ctx.seed), sequence,
             list_text(draw.text).c_str());

    const int invokes = static_cast<int>(pick(random, 2, 4));
    for (int k = 0; k < invokes; ++k) {
      const std::string when =
          "sequence " + std::to_string(sequence) + " invoke " + std::to_string(k);
      std::vector<std::string> events;
      const int failures = ctx.failures();

      if (k > 0 && chance(random, 0.25)) {
        ecc_clear(tb, ctx, bench);
        ++clears;
        events.push_back("RA_CMD.CLEAR");
      }
      if (k > 0 && chance(random, 0.3)) {
        const std::vector<int> coded = coded_instances(tb);
        draw.add(coded[random() % coded.size()], Kind::DataCell);
        events.push_back("new fault " + draw.text.back());
      }
      check_carried_tables(tb, ctx, when.c_str());

      MarchRun run;
      run.plan = draw_group(tb, random, false, 0.75, 0.8);
      if (chance(random, 0.12)) {
        run.plan.ecc = false;
        run.plan.ecc_correct = false;
      }
      std::string tables;
      for (int inst : coded_instances(tb))
        tables += " " + std::to_string(inst) + ": " + ecc_table_text(tb.ecc_table(inst)) + ";";
      ctx.note("seed %llu %s:%s %s | tables%s", ull(ctx.seed), when.c_str(),
               list_text(events).c_str(), group_text(tb, run.plan).c_str(), tables.c_str());

      if (!ecc_run(tb, ctx, bench, run, when.c_str())) return;
      check_table_rules(tb, ctx, run, when.c_str());
      check_rom_members(tb, ctx, run, when.c_str());
      tally.add(tb, run);
      if (ctx.failures() != failures) {
        ctx.note("seed %llu %s failed, later runs skipped", ull(ctx.seed), when.c_str());
        return;
      }
    }
  }

  ctx.note("%s, %d clears", tally.text().c_str(), clears);
  ctx.check(tally.carried_correct > 0 && tally.tolerated > 0 && clears > 0,
            "the draws missed a case: %s, %d clears", tally.text().c_str(), clears);
}
