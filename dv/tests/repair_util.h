// ============================================================================
// repair_util.h : RA expectations, repair pins and fuse checks
// ============================================================================
#ifndef REPAIR_UTIL_H
#define REPAIR_UTIL_H

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "../../sw/smb_regs.h"
#include "../model/fuse_image.h"
#include "../model/repair_model.h"
#include "march_util.h"

// ----------------------------------------------------------------------------
// Conversions
// ----------------------------------------------------------------------------
FuseLayout fuse_layout_of(const Tb& tb);
int num_repairable(const Tb& tb);
ra::RaShape ra_shape_of(Shape shape);
RepairFields fields_of(const ra::RaResult& result);
RepairFields fields_of(const ra::RepairRegister& rep);
ra::RepairRegister register_of(const RepairFields& fields);

// repair inputs of the instance's macro, as driven on m_mem_*_rep_*
RepairFields pin_fields(Tb& tb, int inst);
std::vector<RepairFields> all_pin_fields(Tb& tb);

// ----------------------------------------------------------------------------
// Faults
// ----------------------------------------------------------------------------
// main-array cell of data bit `bit` at logical address `addr`
Fault stuck_main(const MacroModel& mem, uint32_t addr, int bit, int value);
// cell of data bit `bit` in spare row k at column `column`
Fault stuck_spare_row(const MacroModel& mem, int k, int column, int bit, int value);
// every cell of one logical row at data bits `bits`, column 0
void fault_row(MacroModel& mem, int row, const std::vector<int>& bits);
// one data bit stuck in logical rows `rows`, column `column`
void fault_column(MacroModel& mem, int bit, const std::vector<int>& rows, int column);

// ----------------------------------------------------------------------------
// Expected RA state
// ----------------------------------------------------------------------------
// Fails of a read as the comparator passes them on: spare I/O bits of spare
// columns enabled in the repair register are not compared.
std::vector<ModelFail> compared_fails(const LaneResult& lane, const RepairFields& rep, int data_w);

class RaExpect {
 public:
    explicit RaExpect(const Tb& tb);

    // every slice, from the repair register on the pins
    void clear_all(Tb& tb);
    // the members' fails in pin order, then the final allocation
    void feed_run(Tb& tb, const MarchRun& run);
    void abort_run(const MarchRun& run);

    const ra::RaModel& model(int inst) const { return models_.at(size_t(inst)); }
    const ra::RaResult& result(int inst) const { return model(inst).result(); }
    const RepairFields& used(int inst) const { return used_.at(size_t(inst)); }
    std::vector<RepairFields> fields() const;
    int repairable() const { return int(models_.size()); }
    // a member slice held a fail cell or a committed line at the lanes' end
    bool work_at_end() const { return work_; }

 private:
    std::vector<ra::RaModel> models_;
    std::vector<RepairFields> used_;
    bool work_ = false;
};

// ----------------------------------------------------------------------------
// Register checks
// ----------------------------------------------------------------------------
struct RaRegs {
    uint32_t result = 0, rows = 0, cols = 0;
    RepairFields fields() const { return fields_from_registers(result, rows, cols); }
};

RaRegs read_ra(Tb& tb, TestCtx& ctx, int inst);
uint32_t expected_ra_result(const ra::RaResult& result, const RepairFields& used);

// RA_REPAIRED, RA_UNREP and every repairable instance's RA_RESULT, RA_ROWS
// and RA_COLS against the model; enabled entries only for rows and columns
void check_ra(Tb& tb, TestCtx& ctx, const RaExpect& expect, const char* when);

// repair pins of every repairable instance against `want`
void check_pins(Tb& tb, TestCtx& ctx, const std::vector<RepairFields>& want, const char* when);

// ----------------------------------------------------------------------------
// Runs
// ----------------------------------------------------------------------------
// March C+ of every A and B instance on controller 0 with ROW_BITS cut
MarchGroup repair_group(const Tb& tb, int row_bits);

// Runs the group and reads RA_RESULT of `watch` from the first cycle after
// mbist_done, then evaluates the March model. The read is returned in
// *at_done when given.
bool repair_run(Tb& tb, TestCtx& ctx, MarchRun& run, int watch = -1, uint32_t* at_done = nullptr);

// mbist_done at the fixed delay, or at most SMB_RA_FINAL_MAX later when a
// slice had work at the lanes' end
void check_done_cycle(Tb& tb, TestCtx& ctx, const MarchRun& run, bool work, const char* when);

// INST_FAIL of the members and the fails the comparator must report
void check_run_fails(Tb& tb, TestCtx& ctx, const MarchRun& run, bool expect_clean, const char* when);

// repair_run on run.plan, then the done cycle, the fails and the RA registers
// against the model. False when the run did not finish.
bool checked_repair_run(Tb& tb, TestCtx& ctx, RaExpect& expect, MarchRun& run, bool expect_clean, const char* when,
                        int watch = -1, uint32_t* at_done = nullptr);

// ----------------------------------------------------------------------------
// Shared set-up of the RA and programming tests
// ----------------------------------------------------------------------------
struct RepairSetupOptions {
    std::function<void(Tb&)> faults;
    MarchGroup plan;                // group of the first run
    uint64_t   ready_wait = 0;
    bool       run        = true;   // false leaves the first run to the test
    int        watch      = -1;     // RA_RESULT read right after mbist_done
};

struct RepairSetup {
    explicit RepairSetup(const Tb& tb) : expect(tb) {}

    RaExpect              expect;
    MarchRun              run;
    bool                  ran     = false;
    uint32_t              at_done = 0;
    std::vector<uint32_t> image;    // encoded from the model after the first run
};

// Waits for repair_ready, injects the faults, clears the RA model from the
// pins and runs the first group with checked_repair_run. The fuse activity
// record is cleared last, so the reads and strobes a test checks start at
// its own PROGRAM.
RepairSetup repair_setup(Tb& tb, TestCtx& ctx, const RepairSetupOptions& options);

// ----------------------------------------------------------------------------
// Fuse
// ----------------------------------------------------------------------------
bool wait_repair_ready(Tb& tb, uint64_t max_cycles);
void fuse_reset(Tb& tb);

std::string words_text(const std::vector<uint32_t>& words);

#endif
