// ============================================================================
// two_port_util.h : concurrent read runs and port-interaction faults
// ============================================================================
#ifndef TWO_PORT_UTIL_H
#define TWO_PORT_UTIL_H

#include <cstdint>
#include <string>
#include <vector>

#include "march_util.h"

// ----------------------------------------------------------------------------
// Port-interaction faults
// ----------------------------------------------------------------------------
struct PortFaultVariant {
  bool bit_line;                    // false: word-line neighbour
  bool aggressor_higher;
  int  value;                       // physical value written to the aggressor
};

// word line and bit line, aggressor higher and lower, value 0 and 1
std::vector<PortFaultVariant> two_port_variants();
std::string two_port_variant_text(const PortFaultVariant& variant);

struct PortFaultSite {
  PortFaultVariant variant;
  Fault    fault;
  uint32_t victim    = 0;           // main word holding the victim cell
  int      bit       = 0;           // data bit of the victim in that word
  uint32_t aggressor = 0;           // main word holding the aggressor cell
  std::string name;
};

// Looks for a data bit of `victim`, from `first_bit` on, whose neighbour cell
// in the variant's direction sits in a word that a column-fast or row-fast
// element writes while it reads `victim` concurrently. The fault comes from
// port_interaction_fault and must name the same aggressor cell.
bool two_port_site(TestCtx& ctx, const MacroModel& mem, const Topo& programmed, uint32_t victim,
                   const PortFaultVariant& variant, int first_bit, PortFaultSite* site);

// `read` follows `written` in a column-fast or row-fast pass, up or down
bool two_port_paired(const PassGeom& pass, uint32_t written, uint32_t read);

// main word holding physical cell (prow, pcol), or ~0u outside the pass
uint32_t two_port_word_of_cell(const MacroModel& mem, const PassGeom& pass, int prow, int pcol);

// ----------------------------------------------------------------------------
// Layouts
// ----------------------------------------------------------------------------
// shape C with SCR_ROW and SCR_COL set and MIRROR flipped from its reset value
Topo two_port_scrambled_topo(int row_bits);

// fresh macro models with the flags of `layout` at the full depth of the shape
void two_port_replace_macros(Tb& tb, const std::vector<int>& members, const Topo& layout,
                             uint64_t seed);

// ----------------------------------------------------------------------------
// Runs and checks
// ----------------------------------------------------------------------------
// built-in two-port program over every pass of the lane, 18N + 1 per pass
uint64_t two_port_lane_closed_form(Shape shape, const Topo& topo);

// programs the run with the log in count mode, invokes and finishes it
bool two_port_run(Tb& tb, TestCtx& ctx, MarchRun& run);

// Walks the writes at the pins of one member. On shape C a write of a
// concurrent element carries a same-cycle read of the next word of its order,
// except at the last step, and no other write carries a read. Returns the
// number of pairs seen.
uint64_t two_port_check_pairs(Tb& tb, TestCtx& ctx, const MarchRun& run, int inst);

// count-mode log and OVERFLOW against the model's fails
void two_port_check_log(Tb& tb, TestCtx& ctx, const MarchRun& run);

// march_check, the pairs of every register file member and the log
void two_port_check(Tb& tb, TestCtx& ctx, const MarchRun& run);

// fail bit of an instance in INST_FAIL
bool two_port_inst_fail(Tb& tb, TestCtx& ctx, int inst);

#endif
