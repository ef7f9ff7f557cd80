// ============================================================================
// mem_model.h : macro pin models with physical fault injection
// ============================================================================
#ifndef SMB_MEM_MODEL_H
#define SMB_MEM_MODEL_H

#include <cstdint>
#include <unordered_map>
#include <vector>

#include "bits.h"

enum class Shape { A, B, C, D };

const char* shape_name(Shape s);

// ----------------------------------------------------------------------------
// Geometry
// ----------------------------------------------------------------------------
struct ShapeGeom {
    int data_w;      // functional data bits
    int macro_w;     // data bits plus spare I/O
    int addr_w;
    int row_bits;
    int col_bits;
    int spare_rows;
    int spare_io;
    int io_idx_w;    // width of a repaired I/O index (0 when not repairable)
};

const ShapeGeom& shape_geom(Shape s);

// Physical layout of one macro, in the fields of the TOPO register
struct Topo {
    int row_bits, col_bits;
    bool twist, mirror, scr_row, scr_col;
};

Topo default_topo(Shape s);

// ----------------------------------------------------------------------------
// Faults
// ----------------------------------------------------------------------------
// Cells are physical. prow runs over the main rows and then spare row k at
// ROWS+k. pcol is io * MUX + column position, so spare I/O column k holds
// pcol values from (DATA_W+k)*MUX upwards. Values are physical, i.e. what the
// cell stores before the scramble is applied on the way to the pins.
//
//   StuckAt     cell (prow, pcol) always holds `value`
//   StuckWord   main-array word `addr` reads `word` (pin value, all MACRO_W
//               bits); modelled as stuck cells at the word's physical site
//   BridgeAnd   both cells read the AND (BridgeOr: OR) of their stored values
//   CouplingId  a write transition of aggressor (prow2, pcol2) forces victim
//               (prow, pcol) to `value`; `transition` picks the aggressor
//               edge (1 rising, 0 falling, -1 either)
//   CouplingIn  a write transition of the aggressor inverts the victim;
//               `value` is the aggressor edge (1 rising, 0 falling)
//   RowDecode   main access to logical row `row` reaches logical row `row2`
//   ColDecode   column select `col` reaches column `col2` (main and spare rows)
//   Retention   a cell not written for `hold_cycles` reads `value` from then
//               on until its next write
//   DeadWrite   every write of the macro is lost (a dead write port); the
//               contents stay as they are
//   PortInteraction  a write-port write of physical `value` to aggressor
//               (prow2, pcol2), in the same cycle as a read-port read of the
//               word holding victim (prow, pcol), makes that victim bit read
//               `value`; the stored victim is unchanged, and a write of the
//               other value does nothing (register file only)
//   MarginRead  a read of cell (prow, pcol) returns the complement of its
//               value while the read level of the margin setting is at or
//               above `threshold`; the stored value is unchanged
//   MarginWrite a write of cell (prow, pcol) is lost, and the cell keeps its
//               value, while the write level is at or above `threshold`
//
// The margin setting is the 4-bit value at the margin pins. Bits 1:0 are the
// read level and bits 3:2 the write level, each from 0 (nominal) to 3 (most
// stressed). The macro decodes the pins, so this meaning is the testbench's.
struct Fault {
    enum Kind {
        StuckAt,
        StuckWord,
        BridgeAnd,
        BridgeOr,
        CouplingId,
        CouplingIn,
        RowDecode,
        ColDecode,
        Retention,
        PortInteraction,
        DeadWrite,
        MarginRead,
        MarginWrite
    } kind = StuckAt;
    int prow = 0, pcol = 0;
    int prow2 = 0, pcol2 = 0;
    int value = 0;
    uint32_t addr = 0;
    Bits word;
    int row = 0, row2 = 0;
    int col = 0, col2 = 0;
    uint64_t hold_cycles = 0;
    int transition = -1;
    int threshold = 0;
};

// ----------------------------------------------------------------------------
// Macro model
// ----------------------------------------------------------------------------
// Operations are called in pin order: an operation at the macro pins in cycle
// n is passed with cyc = n. For the register file, a read and a write in the
// same cycle must be applied read first, so the read returns the old word.
// Coupling acts after the whole word is written, so a victim in the written
// word ends up with the coupled value.
//
// Random contents: raw physical row words are drawn from a splitmix64 stream
// seeded with init_seed. ROM contents are fixed by rom_word(init_seed, addr)
// and stored through the scramble, so a fault-free ROM read of addr returns
// exactly rom_word(init_seed, addr).
class MacroModel {
 public:
    MacroModel(Shape shape, const Topo& topo, uint64_t init_seed);

    Shape shape() const { return shape_; }
    const Topo& topo() const { return topo_; }
    int data_w() const { return geom_.data_w; }
    int macro_w() const { return geom_.macro_w; }
    int rows() const { return rows_; }
    int mux() const { return mux_; }
    int spare_rows() const { return geom_.spare_rows; }
    int spare_io() const { return geom_.spare_io; }
    int phys_rows() const { return rows_ + geom_.spare_rows; }
    int phys_cols() const { return geom_.macro_w * mux_; }
    uint64_t init_seed() const { return seed_; }

    // faults
    void add_fault(const Fault& f);
    void clear_faults();
    const std::vector<Fault>& faults() const { return faults_; }

    // margin pins of the next operations
    void set_margin(int setting);
    int margin() const { return margin_; }
    int read_level() const { return margin_ & 3; }
    int write_level() const { return (margin_ >> 2) & 3; }

    // pin operations
    void write(uint64_t cyc, uint32_t addr, bool spare, const Bits& data, const Bits& mask);
    Bits read(uint64_t cyc, uint32_t addr, bool spare);
    // register file read with a write of another word in the same cycle; the
    // caller applies the write with write() afterwards
    Bits read_concurrent(uint64_t cyc, uint32_t raddr, uint32_t waddr, const Bits& wdata,
                         const Bits& wmask);

    // repair inputs
    void set_repair(int k_row, bool en, int row);
    void set_repair_col(int k_col, bool en, int io);
    bool repair_row_en(int k) const { return rep_row_en_[k]; }
    int repair_row(int k) const { return rep_row_[k]; }
    bool repair_col_en(int k) const { return rep_col_en_[k]; }
    int repair_col(int k) const { return rep_col_[k]; }

    // physical placement
    int prow_of(uint32_t addr, bool spare) const;      // fault-free decode, repair applied
    int pcol_of(uint32_t addr, int bit) const;          // pin bit, column repair not applied
    int pcol_of_io(int io, int column) const;
    bool inverted(int prow, int pcol) const;

    // raw physical cells (no fault effects)
    bool cell(int prow, int pcol) const;
    void set_cell(int prow, int pcol, bool v);

    // pin value of a word without faults or side effects
    Bits peek(uint32_t addr, bool spare) const;
    // store a pin value without faults or side effects
    void poke(uint32_t addr, bool spare, const Bits& data);

    Bits full_mask() const { return Bits::ones(geom_.macro_w); }

    static uint64_t rom_word(uint64_t seed, uint32_t addr);

 private:
    struct Site {
        int prow;
        int column;
    };

    Site decode(uint32_t addr, bool spare, bool with_faults) const;
    int phys_row(int row) const;
    int io_of_bit(int bit) const;
    size_t index(int prow, int pcol) const { return size_t(prow) * phys_cols() + pcol; }

    bool stored(int prow, int pcol, uint64_t cyc);
    bool effective(int prow, int pcol, uint64_t cyc);
    void store(int prow, int pcol, bool v, uint64_t cyc, bool from_write);

    Shape shape_;
    ShapeGeom geom_;
    Topo topo_;
    uint64_t seed_;
    int rows_, mux_;
    int margin_ = 0;

    std::vector<uint8_t> cells_;

    std::vector<bool> rep_row_en_;
    std::vector<int> rep_row_;
    std::vector<bool> rep_col_en_;
    std::vector<int> rep_col_;

    std::vector<Fault> faults_;
    bool dead_write_ = false;
    std::vector<uint64_t> last_write_;                      // per fault, retention only
    std::unordered_map<size_t, std::vector<int>> cell_faults_;  // cell -> fault indices
};

// Stuck-at fault on macro bit `bit` of word `addr` in the main array or a
// spare row. `value` is the physical cell value, so a scrambled site reads
// the other pin value.
Fault stuck_at_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int value);

// the same in the main array, stuck so that the pin reads `pin`
Fault stuck_pin_fault(const MacroModel& mem, uint32_t addr, int bit, int pin);

// Port-interaction fault on data bit `bit` of main word `victim_addr`. The
// aggressor is the physical neighbour cell: same row at pcol+1 or pcol-1
// (word line) or same column at prow+1 or prow-1 (bit line).
Fault port_interaction_fault(const MacroModel& mem, uint32_t victim_addr, int bit, bool bit_line,
                             bool aggressor_higher, int value);

// Margin faults on macro bit `bit` of word `addr`, placed like
// stuck_at_fault: `spare` selects the spare row of the address, and bit
// DATA_W+k is spare column k. `threshold` is the level (0 to 3) from which
// the fault acts.
Fault margin_read_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int threshold);
Fault margin_write_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int threshold);

#endif
