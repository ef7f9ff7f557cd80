// ============================================================================
// tests_memmodel.cpp : macro model placement, repair and faults
// ============================================================================
#include <algorithm>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "Vsmb_top.h"
#include "march_util.h"
#include "mem_model.h"
#include "runner.h"
#include "tb.h"

namespace {

Bits word_with(std::initializer_list<int> bits) {
    Bits b;
    for (int bit : bits) b.set(bit, true);
    return b;
}

// ============================================================================
// Placement
// ============================================================================
SMB_TEST(memmodel_placement_shape_a, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 7);
    ctx.check(m.rows() == 1024 && m.mux() == 8 && m.macro_w() == 74 && m.phys_rows() == 1026,
              "shape A geometry");

    // address 9: row 1, column 1
    ctx.check(m.prow_of(9, false) == 1, "prow of 9 is %d", m.prow_of(9, false));
    ctx.check(m.pcol_of(9, 0) == 1, "pcol of bit 0 is %d", m.pcol_of(9, 0));
    ctx.check(m.pcol_of(9, 1) == 14, "pcol of bit 1 (mirrored) is %d", m.pcol_of(9, 1));
    ctx.check(m.pcol_of(9, 72) == 577, "pcol of spare I/O 0 is %d", m.pcol_of(9, 72));
    ctx.check(m.pcol_of(9, 73) == 590, "pcol of spare I/O 1 is %d", m.pcol_of(9, 73));
    ctx.check(m.inverted(1, 1) && m.inverted(1, 14) && !m.inverted(0, 1) && !m.inverted(2, 14),
              "SCR_ROW inverts odd physical rows only");

    // physical values of a write of all ones to an odd row
    m.write(1, 9, false, Bits::ones(74), m.full_mask());
    ctx.check(!m.cell(1, 1) && !m.cell(1, 14) && !m.cell(1, 590), "odd row stores inverted data");
    ctx.check(m.read(2, 9, false) == Bits::ones(74), "read of 9 returns the pin value");

    // even row stores true data
    m.write(3, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(m.cell(2, 0) && !m.cell(2, 15), "row 2: cell(2,0)=1 cell(2,15)=0");
}

SMB_TEST(memmodel_placement_shape_b, CFG_BOTH) {
    MacroModel m(Shape::B, default_topo(Shape::B), 7);
    ctx.check(m.rows() == 512 && m.mux() == 4 && m.macro_w() == 146, "shape B geometry");

    // TWIST swaps rows 2 and 3 of every group of four
    ctx.check(m.prow_of(2 << 2, false) == 3, "row 2 -> prow %d", m.prow_of(2 << 2, false));
    ctx.check(m.prow_of(3 << 2, false) == 2, "row 3 -> prow %d", m.prow_of(3 << 2, false));
    ctx.check(m.prow_of(1 << 2, false) == 1, "row 1 -> prow %d", m.prow_of(1 << 2, false));
    ctx.check(m.prow_of(6 << 2, false) == 7, "row 6 -> prow %d", m.prow_of(6 << 2, false));

    // address 9: row 2, column 1; bit 0 at pcol 1 (odd), bit 1 mirrored to pcol 6
    ctx.check(m.pcol_of(9, 0) == 1 && m.pcol_of(9, 1) == 6, "B columns %d %d", m.pcol_of(9, 0),
              m.pcol_of(9, 1));
    ctx.check(m.inverted(3, 1) && !m.inverted(3, 6), "SCR_COL follows pcol[0]");
    m.write(1, 9, false, word_with({0, 1}), m.full_mask());
    ctx.check(!m.cell(3, 1) && m.cell(3, 6), "B physical values after the write");

    // the single spare row is never twisted
    ctx.check(m.prow_of(0x7FF, true) == 512, "B spare row is prow %d", m.prow_of(0x7FF, true));
}

SMB_TEST(memmodel_spare_rows, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 9);
    Bits before = m.peek(0x0A, false);

    // spare row is addr[COL_BITS], higher row bits are ignored
    ctx.check(m.prow_of(0x0A, true) == 1025, "spare row 1 at prow 1025");
    ctx.check(m.prow_of(0x02, true) == 1024, "spare row 0 at prow 1024");
    ctx.check(m.prow_of(0x1F2, true) == 1024, "row field bits above bit 0 ignored");

    m.write(1, 0x0A, true, Bits::ones(74), m.full_mask());
    ctx.check(!m.cell(1025, 2), "odd spare row stores inverted data");
    ctx.check(m.read(2, 0x0A, true) == Bits::ones(74), "spare word reads back");
    ctx.check(m.read(3, 0x1FA, true) == Bits::ones(74), "spare word aliased through ignored row bits");
    ctx.check(m.peek(0x0A, false) == before, "main word 0x0A untouched by the spare write");
}

// ============================================================================
// Repair
// ============================================================================
SMB_TEST(memmodel_row_repair, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 11);
    bool main_cell = m.cell(5, 2);

    m.set_repair(0, true, 5);
    m.write(1, (5 << 3) | 2, false, word_with({0}), m.full_mask());
    ctx.check(m.cell(1024, 2), "repaired write lands in spare row 0");
    ctx.check(m.cell(5, 2) == main_cell, "main row 5 untouched");
    ctx.check(m.read(2, (5 << 3) | 2, false) == word_with({0}), "repaired read");
    ctx.check(m.read(3, 2, true) == word_with({0}), "spare access sees the repaired word");

    // two entries on one row: the lower one wins
    m.set_repair(1, true, 5);
    m.write(4, (5 << 3) | 3, false, word_with({2}), m.full_mask());
    ctx.check(m.read(5, 3, true) == word_with({2}), "lower entry wins");
    m.set_repair(0, false, 5);
    ctx.check(m.prow_of((5 << 3) | 3, false) == 1025, "entry 1 alone maps to spare row 1");
}

SMB_TEST(memmodel_column_repair, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 13);
    bool own_cell = m.cell(0, 63);

    m.set_repair_col(1, true, 7);
    m.write(1, 0, false, word_with({7}), Bits::ones(72));
    ctx.check(m.cell(0, 591), "bit 7 stored in spare column 1 at pcol 591");
    ctx.check(m.cell(0, 63) == own_cell, "own column of bit 7 untouched");
    Bits r = m.read(2, 0, false);
    ctx.check(r.get(7) && r.get(73), "bit 7 and spare pin 73 both read the spare column");

    m.set_repair_col(1, false, 7);
    ctx.check(m.read(3, 0, false).get(7) == own_cell, "without repair bit 7 reads its own column");
}

// ============================================================================
// Faults
// ============================================================================
SMB_TEST(memmodel_stuck_at, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 15);
    Fault f;
    f.kind = Fault::StuckAt;
    f.prow = 1;
    f.pcol = 1;
    f.value = 0;
    m.add_fault(f);
    m.write(1, 9, false, Bits(), m.full_mask());
    ctx.check(m.read(2, 9, false).get(0), "physical 0 on an odd row reads as pin 1");
    ctx.check(!m.read(2, 9, false).get(2), "neighbour bit follows the write");
}

SMB_TEST(memmodel_stuck_word, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 17);
    Fault f;
    f.kind = Fault::StuckWord;
    f.addr = 100;
    f.word = word_with({1, 5, 73});
    m.add_fault(f);
    m.write(1, 100, false, Bits::ones(74), m.full_mask());
    ctx.check(m.read(2, 100, false) == f.word, "stuck word reads its value");

    // repairing the row hides the fault
    m.set_repair(0, true, 100 >> 3);
    m.write(3, 100, false, Bits::ones(74), m.full_mask());
    ctx.check(m.read(4, 100, false) == Bits::ones(74), "row repair bypasses the stuck word");
}

SMB_TEST(memmodel_bridge, CFG_BOTH) {
    for (int kind = 0; kind < 2; ++kind) {
        MacroModel m(Shape::A, default_topo(Shape::A), 19);
        Fault f;
        f.kind = kind == 0 ? Fault::BridgeAnd : Fault::BridgeOr;
        f.prow = 2;
        f.pcol = 0;   // address 0x10 bit 0
        f.prow2 = 2;
        f.pcol2 = 1;  // address 0x11 bit 0
        m.add_fault(f);
        m.write(1, 0x10, false, word_with({0}), m.full_mask());
        m.write(2, 0x11, false, Bits(), m.full_mask());
        bool expect = kind == 1;
        ctx.check(m.read(3, 0x10, false).get(0) == expect, "bridge kind %d on the written-1 cell", kind);
        ctx.check(m.read(4, 0x11, false).get(0) == expect, "bridge kind %d on the written-0 cell", kind);
        m.write(5, 0x11, false, word_with({0}), m.full_mask());
        ctx.check(m.read(6, 0x10, false).get(0) && m.read(7, 0x11, false).get(0), "both ones read one");
    }
}

SMB_TEST(memmodel_coupling, CFG_BOTH) {
    // inversion coupling on a rising aggressor, victim on an odd (inverted) row
    MacroModel m(Shape::A, default_topo(Shape::A), 21);
    Fault f;
    f.kind = Fault::CouplingIn;
    f.prow = 3;
    f.pcol = 1;   // address 0x19 bit 0
    f.prow2 = 2;
    f.pcol2 = 0;  // address 0x10 bit 0
    f.value = 1;
    m.add_fault(f);
    m.write(1, 0x10, false, Bits(), m.full_mask());
    m.write(2, 0x19, false, Bits(), m.full_mask());
    m.write(3, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(m.read(4, 0x19, false).get(0), "rising aggressor inverts the victim");
    m.write(5, 0x10, false, Bits(), m.full_mask());
    ctx.check(m.read(6, 0x19, false).get(0), "falling aggressor leaves the victim");
    m.write(7, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(!m.read(8, 0x19, false).get(0), "second rise inverts again");
    m.write(9, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(!m.read(10, 0x19, false).get(0), "a write without transition does nothing");

    // idempotent coupling on a falling aggressor forcing physical 1
    MacroModel n(Shape::A, default_topo(Shape::A), 21);
    Fault g = f;
    g.kind = Fault::CouplingId;
    g.value = 1;
    g.transition = 0;
    n.add_fault(g);
    n.write(1, 0x10, false, word_with({0}), n.full_mask());
    n.write(2, 0x19, false, word_with({0}), n.full_mask());  // physical 0 on the odd row
    n.write(3, 0x10, false, Bits(), n.full_mask());
    ctx.check(!n.read(4, 0x19, false).get(0), "forced physical 1 reads as pin 0");
    n.write(5, 0x19, false, word_with({0}), n.full_mask());
    n.write(6, 0x10, false, word_with({0}), n.full_mask());
    ctx.check(n.read(7, 0x19, false).get(0), "rising aggressor does not trigger a falling fault");
}

SMB_TEST(memmodel_decoder_faults, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 23);
    Bits before = m.peek(24, false);
    Fault r;
    r.kind = Fault::RowDecode;
    r.row = 3;
    r.row2 = 6;
    m.add_fault(r);
    Bits data = word_with({4, 40, 71});
    m.write(1, 24, false, data, m.full_mask());
    ctx.check(m.read(2, 48, false) == data, "row 3 write lands in row 6");
    ctx.check(m.read(3, 24, false) == data, "row 3 read comes from row 6");
    ctx.check(m.peek(24, false) == before, "row 3 cells untouched");

    MacroModel c(Shape::A, default_topo(Shape::A), 23);
    Fault k;
    k.kind = Fault::ColDecode;
    k.col = 1;
    k.col2 = 5;
    c.add_fault(k);
    c.write(1, 1, false, data, c.full_mask());
    ctx.check(c.peek(5, false) == data, "column 1 write lands in column 5");
    c.write(2, 0x09, true, data, c.full_mask());
    ctx.check(c.peek(0x0D, true) == data, "column decode also acts in the spare rows");
}

SMB_TEST(memmodel_retention, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 25);
    Fault f;
    f.kind = Fault::Retention;
    f.prow = 2;
    f.pcol = 0;
    f.value = 0;
    f.hold_cycles = 100;
    m.add_fault(f);
    m.write(10, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(m.read(109, 0x10, false).get(0), "holds for 99 cycles");
    ctx.check(!m.read(110, 0x10, false).get(0), "decayed after 100 cycles");
    m.write(200, 0x10, false, word_with({0}), m.full_mask());
    ctx.check(m.read(201, 0x10, false).get(0), "a write restores the cell");
}

// ============================================================================
// Pin behaviour
// ============================================================================
SMB_TEST(memmodel_write_mask_and_rf, CFG_BOTH) {
    MacroModel m(Shape::B, default_topo(Shape::B), 27);
    Bits a = Bits::ones(146), b = word_with({3, 100}), mask = word_with({0, 3, 7, 145});
    m.write(1, 77, false, a, m.full_mask());
    m.write(2, 77, false, b, mask);
    ctx.check(m.read(3, 77, false) == ((a & ~mask) | (b & mask)).masked(146), "masked write merges");

    // register file: read before write in one cycle returns the old word
    MacroModel rf(Shape::C, default_topo(Shape::C), 29);
    Bits old = rf.peek(300, false);
    Bits fresh = word_with({0, 64, 127});
    Bits first = rf.read(5, 300, false);
    rf.write(5, 300, false, fresh, rf.full_mask());
    ctx.check(first == old, "same-cycle read returns the old word");
    ctx.check(rf.read(6, 300, false) == fresh, "next read returns the new word");
}

SMB_TEST(memmodel_rom_and_seeds, CFG_BOTH) {
    MacroModel rom(Shape::D, default_topo(Shape::D), 31);
    bool match = true;
    for (uint32_t a : {0u, 1u, 7u, 8u, 1234u, 4095u})
        match &= rom.read(1, a, false) == Bits(MacroModel::rom_word(31, a));
    ctx.check(match, "ROM reads rom_word(seed, addr)");
    rom.write(2, 8, false, Bits(), rom.full_mask());
    ctx.check(rom.read(3, 8, false) == Bits(MacroModel::rom_word(31, 8)), "ROM ignores writes");
    ctx.check(MacroModel::rom_word(31, 5) != MacroModel::rom_word(32, 5), "ROM contents depend on the seed");

    MacroModel x(Shape::A, default_topo(Shape::A), 41), y(Shape::A, default_topo(Shape::A), 41),
        z(Shape::A, default_topo(Shape::A), 42);
    bool same = true, differ = false;
    for (uint32_t a = 0; a < 8192; a += 97) {
        same &= x.peek(a, false) == y.peek(a, false);
        differ |= x.peek(a, false) != z.peek(a, false);
    }
    ctx.check(same, "one seed gives one content");
    ctx.check(differ, "another seed gives other content");
}

// A dead write port loses every write, masked or not, on every shape that
// can be written, and clear_faults() brings it back.
SMB_TEST(memmodel_dead_write, CFG_BOTH) {
    std::mt19937_64 random(ctx.seed);
    for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
        MacroModel m(shape, default_topo(shape), 81);
        const MacroModel before = m;
        Fault f;
        f.kind = Fault::DeadWrite;
        m.add_fault(f);
        bool lost = true;
        for (uint64_t cyc = 1; cyc < 400 && lost; ++cyc) {
            const uint32_t addr = uint32_t(random() % (uint64_t(m.rows()) * m.mux()));
            const bool spare = shape != Shape::C && cyc % 5 == 0;
            Bits data, mask = m.full_mask();
            for (int w = 0; w < Bits::kWords; ++w) data.w[w] = random();
            if (cyc % 2) mask = data ^ m.full_mask();
            m.write(cyc, addr, spare, data.masked(m.macro_w()), mask.masked(m.macro_w()));
            lost = m.read(cyc + 1, addr, spare) == before.peek(addr, spare);
        }
        bool cells = true;
        for (int row = 0; row < m.phys_rows() && cells; ++row)
            for (int col = 0; col < m.phys_cols(); ++col) cells &= m.cell(row, col) == before.cell(row, col);
        ctx.check(lost && cells, "shape %s: a write reached the macro with a dead write port", shape_name(shape));

        m.clear_faults();
        const Bits word = word_with({0, 5, shape == Shape::A ? 71 : 127});
        m.write(500, 3, false, word, m.full_mask());
        ctx.check(m.read(501, 3, false) == word, "shape %s: writes still lost after clear_faults",
                  shape_name(shape));
    }

    // the register file read port keeps reading next to a dead write port
    MacroModel rf(Shape::C, default_topo(Shape::C), 83);
    Fault f;
    f.kind = Fault::DeadWrite;
    rf.add_fault(f);
    const Bits old = rf.peek(17, false);
    ctx.check(rf.read_concurrent(1, 17, 17, Bits::ones(128), rf.full_mask()) == old, "concurrent read");
    rf.write(1, 17, false, Bits::ones(128), rf.full_mask());
    ctx.check(rf.read(2, 17, false) == old, "register file write not lost");
}

// A transparent test needs live data, so every instance of the harness
// starts from its own random contents.
SMB_TEST(memmodel_instance_contents, CFG_BOTH) {
    std::vector<int> ones(tb.num_inst(), 0);
    bool distinct = true;
    for (int i = 0; i < tb.num_inst(); ++i) {
        const MacroModel& a = tb.mem(i);
        const uint32_t words = uint32_t(a.rows()) * uint32_t(a.mux());
        for (uint32_t addr = 0; addr < words; addr += 7) ones[i] += a.peek(addr, false).popcount();
        for (int j = 0; j < i; ++j) {
            const MacroModel& b = tb.mem(j);
            if (a.shape() != b.shape()) continue;
            bool differ = false;
            for (uint32_t addr = 0; addr < words && !differ; ++addr)
                differ = a.peek(addr, false) != b.peek(addr, false);
            if (!ctx.check(differ, "instances %d and %d hold the same contents", j, i)) distinct = false;
        }
        if (a.shape() == Shape::D) continue;
        // about half of the sampled bits are ones
        const double sampled = double((words + 6) / 7) * a.macro_w();
        ctx.check(ones[i] > 0.45 * sampled && ones[i] < 0.55 * sampled,
                  "instance %d: %d ones in %.0f sampled bits", i, ones[i], sampled);
    }
    std::vector<uint64_t> seeds;
    for (int i = 0; i < tb.num_inst(); ++i) seeds.push_back(tb.mem(i).init_seed());
    std::sort(seeds.begin(), seeds.end());
    ctx.check(distinct && std::adjacent_find(seeds.begin(), seeds.end()) == seeds.end(),
              "instances share a content seed");
}

// ============================================================================
// Margin faults
// ============================================================================
SMB_TEST(memmodel_margin_levels, CFG_BOTH) {
    MacroModel m(Shape::A, default_topo(Shape::A), 90);
    ctx.check(m.margin() == 0 && m.read_level() == 0 && m.write_level() == 0,
              "nominal setting after construction");
    m.set_margin(0x6);
    ctx.check(m.read_level() == 2 && m.write_level() == 1, "setting 0x6: read level %d, write level %d",
              m.read_level(), m.write_level());
    m.set_margin(0xD);
    ctx.check(m.read_level() == 1 && m.write_level() == 3, "setting 0xd: read level %d, write level %d",
              m.read_level(), m.write_level());

    // placement follows stuck_at_fault: main cell, spare row, spare column
    const Fault main_cell = margin_read_fault(m, 9, false, 1, 2);
    ctx.check(main_cell.kind == Fault::MarginRead && main_cell.threshold == 2 && main_cell.prow == 1 &&
                  main_cell.pcol == 14,
              "main cell at (%d,%d)", main_cell.prow, main_cell.pcol);
    const Fault spare_row = margin_write_fault(m, 0x0A, true, 5, 1);
    ctx.check(spare_row.kind == Fault::MarginWrite && spare_row.prow == 1025 && spare_row.pcol == 5 * 8 + 5,
              "spare row cell at (%d,%d)", spare_row.prow, spare_row.pcol);
    const Fault spare_col = margin_read_fault(m, 9, false, 73, 3);
    ctx.check(spare_col.prow == 1 && spare_col.pcol == 590, "spare column cell at (%d,%d)", spare_col.prow,
              spare_col.pcol);

    int refused = 0;
    auto expect_refused = [&](auto&& action) {
        try {
            action();
        } catch (const std::exception&) {
            ++refused;
        }
    };
    expect_refused([&] { m.set_margin(16); });
    expect_refused([&] { m.set_margin(-1); });
    expect_refused([&] { margin_read_fault(m, 0, false, 74, 1); });
    expect_refused([&] { margin_write_fault(m, 0, false, 0, 4); });
    expect_refused([&] {
        MacroModel rf(Shape::C, default_topo(Shape::C), 91);
        margin_read_fault(rf, 0, true, 0, 1);
    });
    expect_refused([&] {
        Fault f = main_cell;
        f.threshold = -1;
        m.add_fault(f);
    });
    ctx.check(refused == 6, "%d of 6 bad settings and faults refused", refused);
    ctx.check(m.faults().empty(), "a refused fault was kept");
}

// A weak read flips the bit at every read level from the threshold up,
// whatever the write level, and leaves the cell as it is.
SMB_TEST(memmodel_margin_read, CFG_BOTH) {
    std::mt19937_64 random(ctx.seed);
    int cases = 0;
    for (Shape shape : {Shape::A, Shape::B, Shape::C, Shape::D}) {
        for (int threshold = 0; threshold < 4; ++threshold) {
            MacroModel m(shape, default_topo(shape), 100 + cases);
            const uint32_t words = uint32_t(m.rows()) * uint32_t(m.mux());
            const uint32_t addr = uint32_t(random() % words);
            const bool spare = m.spare_rows() > 0 && (random() & 1u);
            const int bit = int(random() % uint64_t(m.macro_w()));
            m.add_fault(margin_read_fault(m, addr, spare, bit, threshold));
            Bits word;
            for (int w = 0; w < Bits::kWords; ++w) word.w[w] = random();
            word = word.masked(m.macro_w());
            if (shape == Shape::D)
                word = m.peek(addr, false);
            else
                m.write(1, addr, spare, word, m.full_mask());

            bool right = true;
            for (int setting = 0; setting < 16; ++setting) {
                m.set_margin(setting);
                Bits expect = word;
                if ((setting & 3) >= threshold) expect.set(bit, !word.get(bit));
                const Bits seen = m.read(uint64_t(2 + setting), addr, spare);
                right &= seen == expect && m.peek(addr, spare) == word;
            }
            ctx.check(right, "shape %s threshold %d word 0x%x%s bit %d: wrong read at some setting",
                      shape_name(shape), threshold, addr, spare ? " (spare row)" : "", bit);
            ++cases;
        }
    }

    // a weak spare row cell shows through a row repair
    MacroModel a(Shape::A, default_topo(Shape::A), 120);
    a.add_fault(margin_read_fault(a, 0x02, true, 10, 1));
    a.set_repair(0, true, 77);
    const uint32_t repaired = (77u << 3) | 2u;
    a.write(1, repaired, false, Bits(), a.full_mask());
    a.set_margin(0x0);
    ctx.check(a.read(2, repaired, false) == Bits(), "repaired row reads clean at the nominal setting");
    a.set_margin(0x1);
    ctx.check(a.read(3, repaired, false) == word_with({10}), "repaired row misses the weak spare cell");

    // a weak spare column cell shows on the data bit repaired onto it
    MacroModel b(Shape::B, default_topo(Shape::B), 121);
    b.add_fault(margin_read_fault(b, 33, false, 145, 2));
    b.set_repair_col(1, true, 40);
    b.write(1, 33, false, Bits(), b.full_mask());
    b.set_margin(0x2);
    const Bits weak = b.read(2, 33, false);
    ctx.check(weak.get(40) && weak.get(145) && weak.popcount() == 2,
              "repaired bit 40 and spare pin 145 read %s", weak.to_hex(146).c_str());
    b.set_repair_col(1, false, 40);
    const Bits own = b.read(3, 33, false);
    ctx.check(own.get(40) == b.peek(33, false).get(40) && own.get(145),
              "weak spare cell still on bit 40, or gone from pin 145, once the repair is removed");

    // the register file read port is weak in a paired cycle too
    MacroModel rf(Shape::C, default_topo(Shape::C), 122);
    rf.add_fault(margin_read_fault(rf, 200, false, 77, 3));
    rf.poke(200, false, Bits());
    rf.set_margin(0x3);
    ctx.check(rf.read_concurrent(1, 200, 17, Bits::ones(128), rf.full_mask()) == word_with({77}),
              "concurrent read at read level 3");
    rf.set_margin(0xE);
    ctx.check(rf.read_concurrent(2, 200, 17, Bits::ones(128), rf.full_mask()) == Bits(),
              "concurrent read at read level 2");
}

// A weak write is lost from the threshold up, whatever the read level, while
// the other bits of the word are written.
SMB_TEST(memmodel_margin_write, CFG_BOTH) {
    std::mt19937_64 random(ctx.seed);
    int cases = 0;
    for (Shape shape : {Shape::A, Shape::B, Shape::C}) {
        for (int threshold = 0; threshold < 4; ++threshold) {
            for (int level = 0; level < 4; ++level) {
                MacroModel m(shape, default_topo(shape), 200 + cases);
                const uint32_t words = uint32_t(m.rows()) * uint32_t(m.mux());
                const uint32_t addr = uint32_t(random() % words);
                const bool spare = m.spare_rows() > 0 && (random() & 1u);
                const int bit = int(random() % uint64_t(m.macro_w()));
                m.add_fault(margin_write_fault(m, addr, spare, bit, threshold));
                Bits old;
                for (int w = 0; w < Bits::kWords; ++w) old.w[w] = random();
                old = old.masked(m.macro_w());
                m.poke(addr, spare, old);

                const Bits fresh = ~old & m.full_mask();
                m.set_margin((level << 2) | int(random() & 3u));
                m.write(1, addr, spare, fresh, m.full_mask());
                Bits expect = fresh;
                if (level >= threshold) expect.set(bit, old.get(bit));
                m.set_margin(int(random() & 3u));
                const Bits seen = m.read(2, addr, spare);
                ctx.check(seen == expect, "shape %s threshold %d write level %d bit %d: wrong bits %s",
                          shape_name(shape), threshold, level, bit, (seen ^ expect).to_hex(m.macro_w()).c_str());
                ++cases;
            }
        }
    }

    // a lost write is no transition, so it couples nothing
    for (int level : {0, 3}) {
        MacroModel m(Shape::A, default_topo(Shape::A), 240);
        Fault coupling;
        coupling.kind = Fault::CouplingIn;
        coupling.prow = 3;
        coupling.pcol = 1;   // address 0x19 bit 0
        coupling.prow2 = 2;
        coupling.pcol2 = 0;  // address 0x10 bit 0
        coupling.value = 1;
        m.add_fault(coupling);
        m.add_fault(margin_write_fault(m, 0x10, false, 0, 2));
        m.write(1, 0x10, false, Bits(), m.full_mask());
        m.write(2, 0x19, false, Bits(), m.full_mask());
        m.set_margin(level << 2);
        m.write(3, 0x10, false, word_with({0}), m.full_mask());
        m.set_margin(0);
        const bool written = m.read(4, 0x10, false).get(0);
        const bool victim = m.read(5, 0x19, false).get(0);
        ctx.check(written == (level < 2) && victim == (level < 2), "write level %d: aggressor %d, victim %d",
                  level, int(written), int(victim));
    }

    // coupling is no write, so it still reaches a victim whose writes are lost
    MacroModel v(Shape::A, default_topo(Shape::A), 242);
    Fault inversion;
    inversion.kind = Fault::CouplingIn;
    inversion.prow = 3;
    inversion.pcol = 1;
    inversion.prow2 = 2;
    inversion.pcol2 = 0;
    inversion.value = 1;
    v.add_fault(inversion);
    v.add_fault(margin_write_fault(v, 0x19, false, 0, 0));
    v.poke(0x10, false, Bits());
    v.poke(0x19, false, Bits());
    v.write(1, 0x19, false, word_with({0}), v.full_mask());
    ctx.check(!v.read(2, 0x19, false).get(0), "write to the weak victim kept");
    v.write(3, 0x10, false, word_with({0}), v.full_mask());
    ctx.check(v.read(4, 0x19, false).get(0), "rising aggressor did not invert the weak victim");

    // a lost write does not restart the retention clock
    MacroModel r(Shape::A, default_topo(Shape::A), 241);
    Fault retention;
    retention.kind = Fault::Retention;
    retention.prow = 2;
    retention.pcol = 0;
    retention.value = 0;
    retention.hold_cycles = 100;
    r.add_fault(retention);
    r.add_fault(margin_write_fault(r, 0x10, false, 0, 3));
    r.write(10, 0x10, false, word_with({0}), r.full_mask());
    r.set_margin(0xC);
    r.write(90, 0x10, false, word_with({0}), r.full_mask());
    ctx.check(!r.read(110, 0x10, false).get(0), "cell did not decay 100 cycles after its last kept write");
}

// ============================================================================
// Margin pins in the harness
// ============================================================================
// A functional read takes the margin input of its request cycle to the pins
// with it, and the model reads at that setting.
SMB_TEST(memmodel_margin_pins, CFG_BOTH) {
    const int inst = tb.first_of(Shape::A);
    for (int i = 0; i < 2000 && !tb.repair_ready(); ++i) tb.tick();
    if (!ctx.check(tb.repair_ready(), "repair_ready did not rise")) return;

    MacroModel& m = tb.mem(inst);
    const uint32_t addr = 0x123;
    m.add_fault(margin_read_fault(m, addr, false, 3, 2));
    m.poke(addr, false, Bits());
    tb.clear_monitors();

    Tb::FuncReq read;
    read.rd = true;
    read.raddr = addr;
    read.waddr = addr;
    int previous = tb.margin(inst);
    size_t expected_changes = 0;
    for (int setting : {0x0, 0x1, 0x2, 0x3, 0xC, 0x7, 0x0}) {
        tb.set_func_margin(inst, setting);
        tb.func_request(inst, read);
        const uint64_t request = tb.cycle();
        tb.tick(4);
        const bool weak = (tb.dut().s_func_a_rdata[0] >> 3) & 1u;
        ctx.check(weak == ((setting & 3) >= 2), "setting 0x%x: functional read data bit 3 is %d", setting,
                  int(weak));

        const std::vector<PinOp>& ops = tb.pin_ops(inst);
        const bool op_seen = !ops.empty() && ops.back().cycle == request + 1 && !ops.back().we &&
                             ops.back().addr == addr && ops.back().func && ops.back().margin == setting;
        ctx.check(op_seen, "setting 0x%x: no functional read at the pins in cycle %llu with that margin",
                  setting, (unsigned long long)(request + 1));
        ctx.check(tb.margin(inst) == setting && m.margin() == setting && tb.func_margin(inst) == setting,
                  "setting 0x%x: pins 0x%x, model 0x%x, input 0x%x", setting, tb.margin(inst), m.margin(),
                  tb.func_margin(inst));
        if (setting != previous) {
            ++expected_changes;
            const std::vector<MarginChange>& changes = tb.margin_changes(inst);
            const bool recorded =
                !changes.empty() && changes.back().cycle == request + 1 && changes.back().value == setting;
            ctx.check(recorded, "setting 0x%x: change not recorded in cycle %llu", setting,
                      (unsigned long long)(request + 1));
        }
        previous = setting;
    }
    ctx.check(tb.margin_changes(inst).size() == expected_changes, "%zu margin changes recorded, %zu expected",
              tb.margin_changes(inst).size(), expected_changes);
    ctx.check(tb.func_mismatches() == 0 && tb.errors().empty(), "harness errors: %s",
              tb.errors().empty() ? "none" : tb.errors()[0].c_str());
}

// Random functional margins from the first reset on, through the boot load
// and with functional traffic: the pins follow the input one cycle later,
// and the monitor, the change list and the operations agree.
SMB_TEST(memmodel_margin_random_pins, CFG_BOTH) {
    const uint64_t everyone = (tb.num_inst() >= 64) ? ~0ull : (1ull << tb.num_inst()) - 1;
    tb.func_margin_random(everyone);
    tb.func_traffic(everyone, 0.3);
    tb.clear_monitors();

    struct Seen {
        bool known = false;
        int last = 0;
        std::vector<MarginChange> changes;
        std::vector<std::pair<uint64_t, int>> ops;
    };
    std::vector<Seen> seen(tb.num_inst());
    tb.set_margin_monitor([&](int inst, uint64_t cycle, bool op, int margin) {
        Seen& s = seen[inst];
        if (s.known && margin != s.last) s.changes.push_back({cycle, margin});
        if (op) s.ops.push_back({cycle, margin});
        s.known = true;
        s.last = margin;
    });
    const uint64_t first = tb.cycle();
    for (int i = 0; i < 3000 && !tb.repair_ready(); ++i) tb.tick();
    tb.tick(300);
    const uint64_t cycles = tb.cycle() - first;
    tb.set_margin_monitor(nullptr);
    tb.func_margin_random(0);
    tb.func_traffic(0, 0.0);

    for (int inst = 0; inst < tb.num_inst(); ++inst) {
        const std::vector<MarginChange>& changes = tb.margin_changes(inst);
        bool same = changes.size() == seen[inst].changes.size();
        for (size_t k = 0; same && k < changes.size(); ++k)
            same = changes[k].cycle == seen[inst].changes[k].cycle &&
                   changes[k].value == seen[inst].changes[k].value;
        ctx.check(same, "instance %d: %zu changes recorded, %zu seen by the monitor", inst, changes.size(),
                  seen[inst].changes.size());
        ctx.check(changes.size() > cycles / 2, "instance %d: only %zu margin changes in %llu random cycles",
                  inst, changes.size(), (unsigned long long)cycles);

        // every operation at the pins, test or functional, carries the pins of its cycle
        std::vector<std::pair<uint64_t, int>> recorded;
        for (const PinOp& op : tb.pin_ops(inst))
            if (recorded.empty() || recorded.back().first != op.cycle)
                recorded.push_back({op.cycle, op.margin});
        ctx.check(recorded == seen[inst].ops && !recorded.empty(),
                  "instance %d: %zu op cycles recorded, %zu seen by the monitor", inst, recorded.size(),
                  seen[inst].ops.size());
        ctx.check(tb.mem(inst).margin() == tb.margin(inst), "instance %d: model at 0x%x, pins 0x%x", inst,
                  tb.mem(inst).margin(), tb.margin(inst));
    }
    ctx.check(tb.func_mismatches() == 0 && tb.errors().empty(), "harness errors: %s",
              tb.errors().empty() ? "none" : tb.errors()[0].c_str());
}

// A group with MARGIN zero leaves the margin pins on the functional path in
// test, so random margins change nothing of a March C+ run.
SMB_TEST(memmodel_margin_zero_group_run, CFG_REDUCED) {
    std::vector<int> everyone;
    for (int inst = 0; inst < tb.num_inst(); ++inst) everyone.push_back(inst);
    tb.func_margin_random((1ull << tb.num_inst()) - 1);

    MarchRun run;
    run.plan = march_group(1, 3, everyone, 3);
    if (!march_run(tb, ctx, run)) return;
    march_check(tb, ctx, run);
    tb.func_margin_random(0);

    for (int inst : everyone) {
        bool moved = false;
        for (const MarginChange& change : tb.margin_changes(inst))
            moved |= change.cycle > run.s && change.cycle < run.end_cycle;
        ctx.check(moved, "instance %d: margin pins never changed during the run", inst);
    }
    ctx.check(tb.func_mismatches() == 0 && tb.errors().empty(), "harness errors: %s",
              tb.errors().empty() ? "none" : tb.errors()[0].c_str());
}

// ============================================================================
// Port interaction (register file, two ports in one cycle)
// ============================================================================
SMB_TEST(memmodel_read_concurrent_plain, CFG_BOTH) {
    // with no port-interaction fault a concurrent read is a plain read, and
    // the same address returns the old word
    std::mt19937_64 random(ctx.seed);
    MacroModel a(Shape::C, default_topo(Shape::C), 51), b(Shape::C, default_topo(Shape::C), 51);
    Fault stuck;
    stuck.kind = Fault::StuckAt;
    stuck.prow = 9;
    stuck.pcol = 33;
    stuck.value = 1;
    a.add_fault(stuck);
    b.add_fault(stuck);
    bool same = true;
    for (uint64_t cyc = 1; cyc < 2000 && same; ++cyc) {
        uint32_t raddr = uint32_t(random() % 512), waddr = uint32_t(random() % 512);
        if (cyc % 7 == 0) waddr = raddr;
        Bits data, mask;
        for (int w = 0; w < 2; ++w) {
            data.w[w] = random();
            mask.w[w] = random();
        }
        if (cyc % 3 == 0) mask = a.full_mask();
        Bits old = b.peek(raddr, false);
        Bits seen = a.read_concurrent(cyc, raddr, waddr, data, mask);
        Bits plain = b.read(cyc, raddr, false);
        same = seen == plain && (stuck.prow != a.prow_of(raddr, false) ? seen == old : true);
        a.write(cyc, waddr, false, data, mask);
        b.write(cyc, waddr, false, data, mask);
        same &= a.peek(waddr, false) == b.peek(waddr, false);
    }
    ctx.check(same, "read_concurrent differs from read without a port-interaction fault");

    // only the register file reads while it writes
    MacroModel sram(Shape::A, default_topo(Shape::A), 52);
    bool threw = false;
    try {
        sram.read_concurrent(1, 0, 1, Bits(), sram.full_mask());
    } catch (const std::logic_error&) {
        threw = true;
    }
    ctx.check(threw, "read_concurrent accepted on a single-port SRAM");
}

SMB_TEST(memmodel_port_interaction, CFG_BOTH) {
    // victim row 60 column 1; bit 6 is even, bit 77 odd and mirrored
    const uint32_t victim = (60u << 2) | 1u;
    int variants = 0;
    for (bool scrambled : {false, true}) {
        Topo topo = default_topo(Shape::C);
        topo.scr_row = scrambled;
        topo.scr_col = scrambled;
        for (int bit : {6, 77}) {
            for (bool bit_line : {false, true}) {
                for (bool higher : {false, true}) {
                    for (int value : {0, 1}) {
                        ++variants;
                        MacroModel m(Shape::C, topo, 60 + variants);
                        const Fault f = port_interaction_fault(m, victim, bit, bit_line, higher, value);
                        const int step = higher ? 1 : -1;
                        const char* name = bit_line ? "bit-line" : "word-line";

                        // the aggressor is the physical neighbour of the victim cell
                        const int prow = m.prow_of(victim, false), pcol = m.pcol_of(victim, bit);
                        bool placed = f.kind == Fault::PortInteraction && f.prow == prow && f.pcol == pcol &&
                                      f.value == value;
                        placed &= bit_line ? (f.prow2 == prow + step && f.pcol2 == pcol)
                                           : (f.prow2 == prow && f.pcol2 == pcol + step);
                        // worked from section 9.1: the word and bit that hold the aggressor
                        uint32_t aggressor = victim;
                        if (bit_line)
                            aggressor = uint32_t(int(victim) + 4 * step);
                        else
                            aggressor = uint32_t(int(victim) + ((bit & 1) ? -step : step));
                        placed &= m.prow_of(aggressor, false) == f.prow2 &&
                                  m.pcol_of(aggressor, bit) == f.pcol2;
                        ctx.check(placed, "%s %s bit %d: fault at (%d,%d) aggressor (%d,%d)", name,
                                  higher ? "higher" : "lower", bit, f.prow, f.pcol, f.prow2, f.pcol2);
                        m.add_fault(f);

                        // victim cell physically holds the other value
                        m.set_cell(f.prow, f.pcol, !value);
                        const Bits stored = m.peek(victim, false);
                        const bool inv_aggr = m.inverted(f.prow2, f.pcol2);
                        Bits trigger = m.peek(aggressor, false), quiet = trigger;
                        trigger.set(bit, bool(value) ^ inv_aggr);
                        quiet.set(bit, bool(!value) ^ inv_aggr);

                        // the write of the triggering value flips only the victim bit of the read
                        Bits expected = stored;
                        expected.set(bit, bool(value) ^ m.inverted(f.prow, f.pcol));
                        const Bits seen = m.read_concurrent(10, victim, aggressor, trigger, m.full_mask());
                        ctx.check(seen == expected && (seen ^ stored) == word_with({bit}),
                                  "%s %s bit %d value %d: read %s, expected %s", name,
                                  higher ? "higher" : "lower", bit, value, seen.to_hex(128).c_str(),
                                  expected.to_hex(128).c_str());
                        m.write(10, aggressor, false, trigger, m.full_mask());
                        ctx.check(m.peek(victim, false) == stored && m.read(11, victim, false) == stored,
                                  "%s bit %d value %d: the stored victim changed", name, bit, value);
                        ctx.check(m.peek(aggressor, false) == trigger, "%s bit %d: aggressor not written",
                                  name, bit);

                        // a write of the other value, a masked-off aggressor bit, a plain
                        // read and a read of another word see nothing
                        ctx.check(m.read_concurrent(12, victim, aggressor, quiet, m.full_mask()) == stored,
                                  "%s bit %d value %d: the non-triggering value acts", name, bit, value);
                        Bits masked_off = m.full_mask();
                        masked_off.set(bit, false);
                        ctx.check(m.read_concurrent(13, victim, aggressor, trigger, masked_off) == stored,
                                  "%s bit %d value %d: a masked-off aggressor bit acts", name, bit, value);
                        const uint32_t other = victim ^ 0x100u;
                        ctx.check(m.read_concurrent(14, other, aggressor, trigger, m.full_mask()) ==
                                      m.peek(other, false),
                                  "%s bit %d: another word is disturbed", name, bit);
                        ctx.check(m.read(15, victim, false) == stored, "%s bit %d: a plain read is disturbed",
                                  name, bit);
                    }
                }
            }
        }
    }
    ctx.check(variants == 32, "%d variants", variants);

    // range and shape checks
    MacroModel rf(Shape::C, default_topo(Shape::C), 70);
    int refused = 0;
    try {
        port_interaction_fault(rf, 0x1FF, 0, true, true, 1);   // row 127 has no higher neighbour
    } catch (const std::out_of_range&) {
        ++refused;
    }
    try {
        port_interaction_fault(rf, 0, 0, false, false, 1);     // pcol 0 has no lower neighbour
    } catch (const std::out_of_range&) {
        ++refused;
    }
    MacroModel sram(Shape::B, default_topo(Shape::B), 71);
    Fault f;
    f.kind = Fault::PortInteraction;
    try {
        sram.add_fault(f);
    } catch (const std::invalid_argument&) {
        ++refused;
    }
    ctx.check(refused == 3, "%d of 3 bad port-interaction faults refused", refused);
}

// The harness applies a register file read and write of one cycle through
// read_concurrent, and records both, read first. Functional requests make
// such a cycle without any test program.
SMB_TEST(memmodel_rf_same_cycle_pins, CFG_BOTH) {
    const int inst = tb.first_of(Shape::C);
    for (int i = 0; i < 2000 && !tb.repair_ready(); ++i) tb.tick();
    if (!ctx.check(tb.repair_ready(), "repair_ready did not rise")) return;

    MacroModel& m = tb.mem(inst);
    const uint32_t victim = (60u << 2) | 1u, aggressor = victim + 1;
    const Fault f = port_interaction_fault(m, victim, 6, false, true, 1);
    m.add_fault(f);
    m.poke(victim, false, Bits());
    m.poke(aggressor, false, Bits());
    tb.clear_monitors();

    // read the victim alone, then with the aggressor write, then alone again
    Tb::FuncReq plain;
    plain.rd = true;
    plain.raddr = victim;
    Tb::FuncReq pair = plain;
    pair.wr = true;
    pair.waddr = aggressor;
    pair.wmask = Bits::ones(128);
    pair.wdata = word_with({6});
    // the first read replaces the random read data of the macro pins
    tb.func_request(inst, plain);
    tb.tick(4);
    std::vector<int> bit6;
    for (const Tb::FuncReq& req : {plain, pair, plain}) {
        tb.func_request(inst, req);
        tb.tick();
        bit6.push_back((tb.dut().s_func_c_rdata[0] >> 6) & 1);
    }
    for (int k = 0; k < 4; ++k) {
        tb.tick();
        bit6.push_back((tb.dut().s_func_c_rdata[0] >> 6) & 1);
    }

    const std::vector<PinOp>& ops = tb.pin_ops(inst);
    bool order = ops.size() == 5 && !ops[0].we && !ops[1].we && !ops[2].we && ops[3].we && !ops[4].we &&
                 ops[2].cycle == ops[3].cycle && ops[1].cycle + 1 == ops[2].cycle &&
                 ops[4].cycle == ops[3].cycle + 1 && ops[2].addr == victim && ops[3].addr == aggressor;
    for (const PinOp& op : ops) order &= op.func;
    ctx.check(order, "%zu ops at the pins, not read, read, read and write in one cycle, read",
              ops.size());

    // the functional read data shows the disturbance for the paired read only
    std::string text;
    int rises = 0;
    for (size_t k = 0; k < bit6.size(); ++k) {
        text += char('0' + bit6[k]);
        if (k && bit6[k] && !bit6[k - 1]) ++rises;
    }
    ctx.check(rises == 1 && !bit6.front() && !bit6.back(), "functional read data bit 6 by cycle: %s",
              text.c_str());
    ctx.note("functional read data bit 6 by cycle: %s", text.c_str());
    ctx.check(m.peek(victim, false) == Bits() && m.peek(aggressor, false) == word_with({6}),
              "macro contents after the pair");
    ctx.check(tb.func_mismatches() == 0 && tb.errors().empty(), "harness errors: %s",
              tb.errors().empty() ? "none" : tb.errors()[0].c_str());
}

}  // namespace
