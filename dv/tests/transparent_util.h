// ============================================================================
// transparent_util.h : transparent group runs and their checks
// ============================================================================
#ifndef TRANSPARENT_UTIL_H
#define TRANSPARENT_UTIL_H

#include <cstdint>
#include <string>
#include <vector>

#include "march_util.h"

// background kinds of BG_LIST
constexpr int kBgSolid     = 0;
constexpr int kBgChecker   = 1;
constexpr int kBgRowStripe = 2;
constexpr int kBgColStripe = 3;
constexpr int kBgLfsr      = 4;

// ----------------------------------------------------------------------------
// Plans and contents
// ----------------------------------------------------------------------------
// transparent group over `members` with TOPO cut to `row_bits` (0 keeps the depth)
MarchGroup transparent_group(int ctrl, int group, const std::vector<int>& members, int row_bits);

void transparent_set_backgrounds(MarchGroup& plan, const std::vector<int>& kinds, uint32_t seed);

// every instance of shapes A, B and C
std::vector<int> transparent_members(const Tb& tb);

// New random contents in every cell, spare rows and spare I/O included, and
// no fault. With `layout` the macro also takes its TOPO flags.
void transparent_fresh_macro(Tb& tb, int inst, uint64_t seed, const Topo* layout = nullptr);

// A valid program with every order and direction, two writes in a row, a
// read-only element and a PAUSE. An element follows LOOP, so no two
// consecutive instructions fall inside the fetch window in either pass.
std::vector<uint32_t> transparent_orders_program();

// ----------------------------------------------------------------------------
// Reference worked from the specification alone
// ----------------------------------------------------------------------------
// The prediction pass of a program over fault-free contents, the cost of
// both passes and the first rule break. It shares no code with the March model.
struct TransparentRef {
  bool     rule_error   = false;
  int      rule         = 0;
  int      error_instr  = -1;        // -1 when the pass ran past word 63
  uint64_t error_offset = 0;         // start of the breaking instruction, relative to s
  uint64_t predict_cost = 0;
  uint64_t cost         = 0;         // both passes, or up to the break
  uint64_t signature    = 0;         // over the prediction reads
  uint64_t reads        = 0;         // prediction reads at the pins
  uint64_t test_ops     = 0;         // test pass operations at the pins
};

TransparentRef transparent_reference(const std::vector<uint32_t>& program, int bg_count,
                                     Shape shape, const Topo& topo, const MacroModel* contents);

uint64_t transparent_reference_misr(uint64_t misr, const Bits& data, int width);

// B x (26N + 2) + 2 for shapes A, B and C over the main array. Shape D
// ignores TRANSPARENT and runs the standard March C+, B x (14N + 1) + 1.
uint64_t transparent_lane_closed_form(Shape shape, const Topo& topo, int backgrounds);

// address field of the signature record, all ones over the shape's address width
uint32_t transparent_sig_addr(Shape shape);

// ----------------------------------------------------------------------------
// Single group runs
// ----------------------------------------------------------------------------
// march_run with the log in count mode, for a standard group as well
bool transparent_run(Tb& tb, TestCtx& ctx, MarchRun& run);

// march_check, test active and restored, the whole log, and the model's
// signature fail against its fixed form. A fault-free run is also held to
// the reference and to unchanged contents.
void transparent_check(Tb& tb, TestCtx& ctx, const MarchRun& run, bool fault_free);

// models every member from the pins seen since the invoke, as march_finish
// does; a group whose lanes issued nothing keeps started false and s zero
void transparent_model_run(Tb& tb, MarchRun& run);

// A group that broke a rule: every lane stopped at the first break with no
// write and no fail, the contents are untouched, the group is done in error
// and, when its lanes reached the pins, done follows the break within 16 cycles.
void transparent_check_error(Tb& tb, TestCtx& ctx, const MarchRun& run);

// the model lane of one member against the reference, contents as at the invoke
void transparent_check_reference(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);

// the model's fail list of a transparent member: one signature compare at the
// test pass END exactly when the signatures differ
void transparent_check_model_fails(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);

// mbist_test_active and mbist_restored of every instance after the runs
void transparent_check_active(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs);

// every record of the log, popped in order, and OVERFLOW against the fail tree
void transparent_check_log(Tb& tb, TestCtx& ctx, const std::vector<const MarchRun*>& runs);

// INST_FAIL bit of one instance
bool transparent_inst_fail(Tb& tb, TestCtx& ctx, int inst);

// ----------------------------------------------------------------------------
// Several groups in one run
// ----------------------------------------------------------------------------
// Groups share TOPO, taken from the first plan. Groups on one controller
// share its backgrounds and microcode, taken from the last such plan.
void transparent_program_groups(Tb& tb, TestCtx& ctx, const std::vector<MarchGroup>& plans);

// programs, invokes and ends the run, then models every group from its pins
bool transparent_run_groups(Tb& tb, TestCtx& ctx, std::vector<MarchRun>& runs);

// pins, contents, fails, registers, done, log and test active of every group
void transparent_check_groups(Tb& tb, TestCtx& ctx, const std::vector<MarchRun>& runs);

// test ops of one member as (cycle - s, we, addr, data bits), for comparing runs
std::vector<std::string> transparent_relative_ops(const Tb& tb, const MarchRun& run, int inst);

#endif
