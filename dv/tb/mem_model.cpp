// ============================================================================
// mem_model.cpp : macro pin models with physical fault injection
// ============================================================================
#include "mem_model.h"

#include <stdexcept>
#include <string>

namespace {

uint64_t splitmix64(uint64_t& state) {
    uint64_t z = (state += 0x9E3779B97F4A7C15ull);
    z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    return z ^ (z >> 31);
}

// ----------------------------------------------------------------------------
// Shape table
// ----------------------------------------------------------------------------
//                        data  macro  addr  rows  cols  sp.rows  sp.io  io idx
const ShapeGeom kGeomA = {72,   74,    13,   10,   3,    2,       2,     7};
const ShapeGeom kGeomB = {144,  146,   11,   9,    2,    1,       2,     8};
const ShapeGeom kGeomC = {128,  128,   9,    7,    2,    0,       0,     0};
const ShapeGeom kGeomD = {64,   64,    12,   9,    3,    0,       0,     0};

}  // namespace

const char* shape_name(Shape s) {
    switch (s) {
        case Shape::A: return "A";
        case Shape::B: return "B";
        case Shape::C: return "C";
        default: return "D";
    }
}

const ShapeGeom& shape_geom(Shape s) {
    switch (s) {
        case Shape::A: return kGeomA;
        case Shape::B: return kGeomB;
        case Shape::C: return kGeomC;
        default: return kGeomD;
    }
}

Topo default_topo(Shape s) {
    //                         rows  cols  twist  mirror  scr_row  scr_col
    switch (s) {
        case Shape::A: return {10,   3,    false, true,   true,    false};
        case Shape::B: return {9,    2,    true,  true,   false,   true};
        case Shape::C: return {7,    2,    false, true,   false,   false};
        default:       return {9,    3,    false, false,  false,   false};
    }
}

// ============================================================================
// Construction
// ============================================================================
MacroModel::MacroModel(Shape shape, const Topo& topo, uint64_t init_seed)
    : shape_(shape), geom_(shape_geom(shape)), topo_(topo), seed_(init_seed) {
    if (topo_.row_bits < 1 || topo_.row_bits > geom_.row_bits || topo_.col_bits != geom_.col_bits)
        throw std::invalid_argument("MacroModel: topology does not fit the shape");
    rows_ = 1 << topo_.row_bits;
    mux_ = 1 << topo_.col_bits;
    cells_.assign(size_t(phys_rows()) * phys_cols(), 0);

    rep_row_en_.assign(geom_.spare_rows, false);
    rep_row_.assign(geom_.spare_rows, 0);
    rep_col_en_.assign(geom_.spare_io, false);
    rep_col_.assign(geom_.spare_io, 0);

    // contents
    if (shape_ == Shape::D) {
        for (uint32_t a = 0; a < uint32_t(rows_ * mux_); ++a) poke(a, false, Bits(rom_word(seed_, a)));
    } else {
        uint64_t state = seed_;
        uint64_t chunk = 0;
        for (size_t i = 0; i < cells_.size(); ++i) {
            if ((i & 63) == 0) chunk = splitmix64(state);
            cells_[i] = (chunk >> (i & 63)) & 1u;
        }
    }
}

uint64_t MacroModel::rom_word(uint64_t seed, uint32_t addr) {
    uint64_t state = seed ^ (0xD1B54A32D192ED03ull * (uint64_t(addr) + 1));
    return splitmix64(state);
}

// ============================================================================
// Placement
// ============================================================================
int MacroModel::phys_row(int row) const {
    int r1 = topo_.row_bits > 1 ? (row >> 1) & 1 : 0;
    int bit0 = (row & 1) ^ (topo_.twist ? r1 : 0);
    return (row & ~1) | bit0;
}

int MacroModel::pcol_of_io(int io, int column) const {
    if (topo_.mirror && (io & 1)) return io * mux_ + (mux_ - 1 - column);
    return io * mux_ + column;
}

int MacroModel::pcol_of(uint32_t addr, int bit) const {
    return pcol_of_io(bit, int(addr) & (mux_ - 1));
}

bool MacroModel::inverted(int prow, int pcol) const {
    return ((topo_.scr_row && (prow & 1)) ^ (topo_.scr_col && (pcol & 1))) != 0;
}

int MacroModel::io_of_bit(int bit) const {
    if (bit < geom_.data_w)
        for (int k = 0; k < geom_.spare_io; ++k)
            if (rep_col_en_[k] && rep_col_[k] == bit) return geom_.data_w + k;
    return bit;
}

MacroModel::Site MacroModel::decode(uint32_t addr, bool spare, bool with_faults) const {
    Site s;
    s.column = int(addr) & (mux_ - 1);
    if (with_faults)
        for (const Fault& f : faults_)
            if (f.kind == Fault::ColDecode && f.col == s.column) {
                s.column = f.col2 & (mux_ - 1);
                break;
            }

    if (spare && geom_.spare_rows > 0) {
        int k = geom_.spare_rows > 1 ? int(addr >> topo_.col_bits) & 1 : 0;
        s.prow = rows_ + k;
        return s;
    }

    int row = int(addr >> topo_.col_bits) & (rows_ - 1);
    for (int k = 0; k < geom_.spare_rows; ++k)
        if (rep_row_en_[k] && rep_row_[k] == row) {
            s.prow = rows_ + k;
            return s;
        }
    if (with_faults)
        for (const Fault& f : faults_)
            if (f.kind == Fault::RowDecode && f.row == row) {
                row = f.row2 & (rows_ - 1);
                break;
            }
    s.prow = phys_row(row);
    return s;
}

int MacroModel::prow_of(uint32_t addr, bool spare) const { return decode(addr, spare, false).prow; }

// ============================================================================
// Repair inputs
// ============================================================================
void MacroModel::set_repair(int k_row, bool en, int row) {
    if (k_row < 0 || k_row >= geom_.spare_rows) throw std::out_of_range("set_repair: no such spare row");
    rep_row_en_[k_row] = en;
    rep_row_[k_row] = row;
}

void MacroModel::set_repair_col(int k_col, bool en, int io) {
    if (k_col < 0 || k_col >= geom_.spare_io) throw std::out_of_range("set_repair_col: no such spare column");
    rep_col_en_[k_col] = en;
    rep_col_[k_col] = io;
}

// ============================================================================
// Faults
// ============================================================================
void MacroModel::add_fault(const Fault& f) {
    auto check_cell = [&](int prow, int pcol) {
        if (prow < 0 || prow >= phys_rows() || pcol < 0 || pcol >= phys_cols())
            throw std::out_of_range("add_fault: cell (" + std::to_string(prow) + "," +
                                    std::to_string(pcol) + ") outside the macro");
    };

    // a stuck word is a set of stuck cells at the word's own site
    if (f.kind == Fault::StuckWord) {
        Site s = decode(f.addr, false, false);
        int row = int(f.addr >> topo_.col_bits) & (rows_ - 1);
        s.prow = phys_row(row);
        for (int b = 0; b < geom_.macro_w; ++b) {
            Fault cell_fault;
            cell_fault.kind = Fault::StuckAt;
            cell_fault.prow = s.prow;
            cell_fault.pcol = pcol_of_io(b, s.column);
            cell_fault.value = f.word.get(b) ^ inverted(cell_fault.prow, cell_fault.pcol);
            add_fault(cell_fault);
        }
        return;
    }

    int id = int(faults_.size());
    switch (f.kind) {
        case Fault::StuckAt:
        case Fault::Retention:
            check_cell(f.prow, f.pcol);
            cell_faults_[index(f.prow, f.pcol)].push_back(id);
            break;
        case Fault::MarginRead:
        case Fault::MarginWrite:
            check_cell(f.prow, f.pcol);
            if (f.threshold < 0 || f.threshold > 3)
                throw std::out_of_range("add_fault: margin threshold " + std::to_string(f.threshold) +
                                        " outside 0 to 3");
            cell_faults_[index(f.prow, f.pcol)].push_back(id);
            break;
        case Fault::BridgeAnd:
        case Fault::BridgeOr:
        case Fault::CouplingId:
        case Fault::CouplingIn:
            check_cell(f.prow, f.pcol);
            check_cell(f.prow2, f.pcol2);
            cell_faults_[index(f.prow, f.pcol)].push_back(id);
            if (index(f.prow2, f.pcol2) != index(f.prow, f.pcol))
                cell_faults_[index(f.prow2, f.pcol2)].push_back(id);
            break;
        case Fault::RowDecode:
            if (f.row < 0 || f.row >= rows_ || f.row2 < 0 || f.row2 >= rows_)
                throw std::out_of_range("add_fault: row decode outside the macro");
            break;
        case Fault::ColDecode:
            if (f.col < 0 || f.col >= mux_ || f.col2 < 0 || f.col2 >= mux_)
                throw std::out_of_range("add_fault: column decode outside the macro");
            break;
        case Fault::DeadWrite:
            dead_write_ = true;
            break;
        case Fault::PortInteraction:
            // acts only through read_concurrent, so it stays out of cell_faults_
            if (shape_ != Shape::C)
                throw std::invalid_argument("add_fault: a port-interaction fault needs the register file");
            check_cell(f.prow, f.pcol);
            check_cell(f.prow2, f.pcol2);
            break;
        default:
            break;
    }
    faults_.push_back(f);
    last_write_.push_back(0);

    if (f.kind == Fault::StuckAt) cells_[index(f.prow, f.pcol)] = uint8_t(f.value & 1);
}

void MacroModel::clear_faults() {
    faults_.clear();
    dead_write_ = false;
    last_write_.clear();
    cell_faults_.clear();
}

// ============================================================================
// Margin pins
// ============================================================================
void MacroModel::set_margin(int setting) {
    if (setting < 0 || setting > 15)
        throw std::out_of_range("set_margin: setting " + std::to_string(setting) + " is not 4 bits");
    margin_ = setting;
}

// ============================================================================
// Cell access
// ============================================================================
bool MacroModel::cell(int prow, int pcol) const { return cells_[index(prow, pcol)] != 0; }

void MacroModel::set_cell(int prow, int pcol, bool v) { cells_[index(prow, pcol)] = v; }

// Stored value after stuck-at and retention decay. A decayed cell keeps the
// decayed value, because the charge is gone until the next write.
bool MacroModel::stored(int prow, int pcol, uint64_t cyc) {
    size_t idx = index(prow, pcol);
    if (cell_faults_.empty()) return cells_[idx] != 0;
    auto it = cell_faults_.find(idx);
    if (it == cell_faults_.end()) return cells_[idx] != 0;
    for (int id : it->second) {
        const Fault& f = faults_[id];
        if (f.prow != prow || f.pcol != pcol) continue;
        if (f.kind == Fault::Retention && cyc >= last_write_[id] + f.hold_cycles)
            cells_[idx] = uint8_t(f.value & 1);
        else if (f.kind == Fault::StuckAt)
            cells_[idx] = uint8_t(f.value & 1);
    }
    return cells_[idx] != 0;
}

bool MacroModel::effective(int prow, int pcol, uint64_t cyc) {
    bool v = stored(prow, pcol, cyc);
    if (cell_faults_.empty()) return v;
    auto it = cell_faults_.find(index(prow, pcol));
    if (it == cell_faults_.end()) return v;
    for (int id : it->second) {
        const Fault& f = faults_[id];
        if (f.kind != Fault::BridgeAnd && f.kind != Fault::BridgeOr) continue;
        bool first = f.prow == prow && f.pcol == pcol;
        bool other = first ? stored(f.prow2, f.pcol2, cyc) : stored(f.prow, f.pcol, cyc);
        v = f.kind == Fault::BridgeAnd ? (v && other) : (v || other);
    }

    // weak read at a stressed setting, after the bridges
    for (int id : it->second) {
        const Fault& f = faults_[id];
        if (f.kind == Fault::MarginRead && read_level() >= f.threshold) {
            v = !v;
            break;
        }
    }
    return v;
}

void MacroModel::store(int prow, int pcol, bool v, uint64_t cyc, bool from_write) {
    size_t idx = index(prow, pcol);
    if (!cell_faults_.empty()) {
        auto it = cell_faults_.find(idx);
        // A write lost to the margin leaves the cell and its retention clock
        // alone, so it is decided before the other faults act.
        if (it != cell_faults_.end() && from_write)
            for (int id : it->second)
                if (faults_[id].kind == Fault::MarginWrite && write_level() >= faults_[id].threshold) return;
        if (it != cell_faults_.end())
            for (int id : it->second) {
                const Fault& f = faults_[id];
                if (f.prow != prow || f.pcol != pcol) continue;
                if (f.kind == Fault::StuckAt) return;
                if (f.kind == Fault::Retention && from_write) last_write_[id] = cyc;
            }
    }
    cells_[idx] = v;
}

// ============================================================================
// Pin operations
// ============================================================================
void MacroModel::write(uint64_t cyc, uint32_t addr, bool spare, const Bits& data, const Bits& mask) {
    if (shape_ == Shape::D || dead_write_) return;
    Site s = decode(addr, spare, true);

    struct Change {
        int pcol;
        bool old_v, new_v;
    };
    std::vector<Change> changes;
    changes.reserve(geom_.macro_w);

    auto put = [&](int bit) {
        int pcol = pcol_of_io(io_of_bit(bit), s.column);
        bool phys = data.get(bit) ^ inverted(s.prow, pcol);
        bool old_v = stored(s.prow, pcol, cyc);
        store(s.prow, pcol, phys, cyc, true);
        changes.push_back({pcol, old_v, cell(s.prow, pcol)});
    };

    // A spare I/O pin bit and the data bit repaired onto its column can both
    // be written. The repaired data bit is applied last and wins, because the
    // collar must not drive the spare pin of a column that is in use.
    for (int k = 0; k < geom_.spare_io; ++k) {
        int bit = geom_.data_w + k;
        if (mask.get(bit)) put(bit);
    }
    for (int bit = 0; bit < geom_.data_w; ++bit)
        if (mask.get(bit)) put(bit);

    // coupling from aggressor transitions of this write
    if (cell_faults_.empty()) return;
    for (const Change& c : changes) {
        if (c.old_v == c.new_v) continue;
        auto it = cell_faults_.find(index(s.prow, c.pcol));
        if (it == cell_faults_.end()) continue;
        std::vector<int> ids = it->second;
        for (int id : ids) {
            const Fault& f = faults_[id];
            if (f.prow2 != s.prow || f.pcol2 != c.pcol) continue;
            if (f.kind == Fault::CouplingId) {
                if (f.transition < 0 || f.transition == int(c.new_v))
                    store(f.prow, f.pcol, f.value & 1, cyc, false);
            } else if (f.kind == Fault::CouplingIn) {
                if ((f.value & 1) == int(c.new_v))
                    store(f.prow, f.pcol, !stored(f.prow, f.pcol, cyc), cyc, false);
            }
        }
    }
}

Bits MacroModel::read(uint64_t cyc, uint32_t addr, bool spare) {
    Site s = decode(addr, spare, true);
    Bits r;
    for (int bit = 0; bit < geom_.macro_w; ++bit) {
        int pcol = pcol_of_io(io_of_bit(bit), s.column);
        r.set(bit, effective(s.prow, pcol, cyc) ^ inverted(s.prow, pcol));
    }
    return r;
}

// The read port reads first, as read() does. A port-interaction fault whose
// aggressor cell takes physical `value` from this write, while the read word
// holds its victim cell, makes the victim bit read `value`. The mask decides
// whether the aggressor bit is written at all.
Bits MacroModel::read_concurrent(uint64_t cyc, uint32_t raddr, uint32_t waddr, const Bits& wdata,
                                 const Bits& wmask) {
    if (shape_ != Shape::C)
        throw std::logic_error("read_concurrent: only the register file reads while it writes");
    Bits r = read(cyc, raddr, false);
    // a dead write port drives nothing that could disturb the read
    bool any = false;
    for (const Fault& f : faults_) any |= f.kind == Fault::PortInteraction;
    if (!any || dead_write_) return r;

    const Site ws = decode(waddr, false, true);
    const Site rs = decode(raddr, false, true);
    for (const Fault& f : faults_) {
        if (f.kind != Fault::PortInteraction || f.prow2 != ws.prow || f.prow != rs.prow) continue;
        bool driven = false;
        for (int bit = 0; bit < geom_.macro_w && !driven; ++bit) {
            if (!wmask.get(bit)) continue;
            int pcol = pcol_of_io(io_of_bit(bit), ws.column);
            driven = pcol == f.pcol2 && int(wdata.get(bit) ^ inverted(ws.prow, pcol)) == (f.value & 1);
        }
        if (!driven) continue;
        for (int bit = 0; bit < geom_.macro_w; ++bit) {
            int pcol = pcol_of_io(io_of_bit(bit), rs.column);
            if (pcol == f.pcol) r.set(bit, bool(f.value & 1) ^ inverted(rs.prow, pcol));
        }
    }
    return r;
}

Bits MacroModel::peek(uint32_t addr, bool spare) const {
    Site s = decode(addr, spare, false);
    Bits r;
    for (int bit = 0; bit < geom_.macro_w; ++bit) {
        int pcol = pcol_of_io(io_of_bit(bit), s.column);
        r.set(bit, cell(s.prow, pcol) ^ inverted(s.prow, pcol));
    }
    return r;
}

void MacroModel::poke(uint32_t addr, bool spare, const Bits& data) {
    Site s = decode(addr, spare, false);
    for (int bit = 0; bit < geom_.macro_w; ++bit) {
        int pcol = pcol_of_io(io_of_bit(bit), s.column);
        cells_[index(s.prow, pcol)] = data.get(bit) ^ inverted(s.prow, pcol);
    }
}

// ============================================================================
// Fault helpers
// ============================================================================
Fault stuck_at_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int value) {
    Fault f;
    f.kind = Fault::StuckAt;
    f.prow = mem.prow_of(addr, spare);
    f.pcol = mem.pcol_of(addr, bit);
    f.value = value;
    return f;
}

Fault stuck_pin_fault(const MacroModel& mem, uint32_t addr, int bit, int pin) {
    Fault f = stuck_at_fault(mem, addr, false, bit, 0);
    f.value = pin ^ int(mem.inverted(f.prow, f.pcol));
    return f;
}

Fault port_interaction_fault(const MacroModel& mem, uint32_t victim_addr, int bit, bool bit_line,
                             bool aggressor_higher, int value) {
    if (mem.shape() != Shape::C)
        throw std::invalid_argument("port_interaction_fault: the register file only");
    if (bit < 0 || bit >= mem.data_w())
        throw std::out_of_range("port_interaction_fault: no data bit " + std::to_string(bit));
    Fault f;
    f.kind = Fault::PortInteraction;
    f.prow = mem.prow_of(victim_addr, false);
    f.pcol = mem.pcol_of(victim_addr, bit);
    const int step = aggressor_higher ? 1 : -1;
    f.prow2 = bit_line ? f.prow + step : f.prow;
    f.pcol2 = bit_line ? f.pcol : f.pcol + step;
    if (f.prow2 < 0 || f.prow2 >= mem.rows() || f.pcol2 < 0 || f.pcol2 >= mem.phys_cols())
        throw std::out_of_range("port_interaction_fault: word " + std::to_string(victim_addr) +
                                " bit " + std::to_string(bit) + " has no such neighbour");
    f.value = value & 1;
    return f;
}

namespace {

Fault margin_fault(Fault::Kind kind, const MacroModel& mem, uint32_t addr, bool spare, int bit,
                   int threshold) {
    if (bit < 0 || bit >= mem.macro_w())
        throw std::out_of_range("margin fault: no macro bit " + std::to_string(bit));
    if (spare && mem.spare_rows() == 0)
        throw std::invalid_argument(std::string("margin fault: shape ") + shape_name(mem.shape()) +
                                    " has no spare row");
    if (threshold < 0 || threshold > 3)
        throw std::out_of_range("margin fault: threshold " + std::to_string(threshold) + " outside 0 to 3");
    Fault f = stuck_at_fault(mem, addr, spare, bit, 0);
    f.kind = kind;
    f.threshold = threshold;
    return f;
}

}  // namespace

Fault margin_read_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int threshold) {
    return margin_fault(Fault::MarginRead, mem, addr, spare, bit, threshold);
}

Fault margin_write_fault(const MacroModel& mem, uint32_t addr, bool spare, int bit, int threshold) {
    return margin_fault(Fault::MarginWrite, mem, addr, spare, bit, threshold);
}
