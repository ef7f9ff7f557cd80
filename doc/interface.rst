.. ===========================================================================
.. interface.rst : ports, registers and unit interfaces
.. ===========================================================================

==========================================
Smithers-MBIST Interface Specification
==========================================

1 Design
========

Smithers-MBIST tests and repairs the memory instances of one compute tile.
Software or a tester programs groups of instances, a power weight per
instance and a budget, and then invokes the test. A scheduler starts each
group on one of up to four controllers (NUM_CTRL, four in the tile) when the controller is free and the group's
weight fits the remaining budget. A controller runs one March program per
group, with one lane per memory shape, so every instance sees one operation
per clock inside an element. Each instance sits behind a collar that merges
test and functional access into one register stage in front of the macro,
and a comparator checks every read at speed.

This document is the reference for the RTL, the testbench and the reference
model. Where it and the RTL disagree, this document decides which one is
fixed.

Cycle numbering used throughout: "cycle n" is the interval after rising edge
n of ``clk``. A value "at the macro pins in cycle n" is held by the macro
input register during cycle n and is sampled by the macro at edge n+1.

2 Configurations
================

The same RTL builds three configurations through the parameters of
``smb_top`` and the defines of its file list. The full tile
(``rtl/smb_tile.f``) is the product. The reduced configuration
(``rtl/smb_reduced.f``) has fewer instances per shape and is used by most
simulation cases. The layout configuration (``rtl/smb_layout.f``) exists to
place and route one controller with eight collars of shapes A and B around
small ASAP7 SRAM macros, and has no shape C or D. The macros themselves are
not part of this specification.

The controller and instance counts of the configurations are given in the
following table.

============  ========  ======  ======  ======  ======  =========
Build         NUM_CTRL  NUM_A   NUM_B   NUM_C   NUM_D   Instances
============  ========  ======  ======  ======  ======  =========
full tile     4         24      16      6       2       48
reduced       4         4       2       2       2       10
layout        1         4       4       0       0       8
============  ========  ======  ======  ======  ======  =========

Instances are numbered shape by shape: shape A takes 0 to NUM_A-1, shape B
follows, then C and D. In the full tile that is A 0-23, B 24-39, C 40-45 and
D 46-47. In the reduced build it is A 0-3, B 4-5, C 6-7 and D 8-9, and in
the layout build A 0-3 and B 4-7. Every per-instance register, status bit
and port bit uses this number.

The macro geometry of each shape in the full tile and the reduced build is
given in the following table.

=====  =================  ============  ====  =====  =====  ====  =====  ==========
Shape  Kind               Words x bits  Addr  Row    Col    Sp.   Sp.    Macro data
                                        bits  bits   bits   rows  I/O    width
=====  =================  ============  ====  =====  =====  ====  =====  ==========
A      single-port SRAM   8192 x 72     13    10     3      2     2      74
B      single-port SRAM   2048 x 144    11    9      2      1     2      146
C      1R1W reg. file     512 x 128     9     7      2      0     0      128
D      ROM                4096 x 64     12    9      3      0     0      64
=====  =================  ============  ====  =====  =====  ====  =====  ==========

The column field is the low address bits and the row field the bits above
it, so a word address ``a`` has column ``a[COL_BITS-1:0]`` and row
``a >> COL_BITS``. The spare I/O columns of shapes A and B are data bits
DATA_W and DATA_W+1 of the macro's test interface.

A file list can set the data width, row bits, column bits and I/O index
width of shapes A and B with the defines ``SMB_A_DATA_W``,
``SMB_A_ROW_BITS``, ``SMB_A_COL_BITS`` and ``SMB_A_IO_IDX_W`` (``SMB_B_`` for
shape B). The address width, the macro data width, the RA table and the
repair segment follow from them. The spare rows and spare I/O, the fuse
record, the log record and the register map stay as they are. The layout
build sets the geometry in the following table.

=====  =================  ============  ====  =====  =====  ====  =====  ==========  =========
Shape  Kind               Words x bits  Addr  Row    Col    Sp.   Sp.    Macro data  I/O index
                                        bits  bits   bits   rows  I/O    width       width
=====  =================  ============  ====  =====  =====  ====  =====  ==========  =========
A      single-port SRAM   128 x 32      7     4      3      2     2      34          6
B      single-port SRAM   128 x 64      7     5      2      1     2      66          7
=====  =================  ============  ====  =====  =====  ====  =====  ==========  =========

Elaboration stops with an error naming the failed limit when a parameter or
a shape define is outside the limits in the following table.

==============================  ================================================
Limit                           Set by
==============================  ================================================
NUM_CTRL from 1 to 4            CTRL fields of two bits
NUM_A and NUM_B at least 1,     instance fields of six bits, ROM signature block
NUM_C and NUM_D at least 0,
at most 64 instances and
32 ROMs
ROW_BITS from 1 to 10           row fields of the fuse record and of TOPO
ROW_BITS + COL_BITS at most 13  address field of the log record
IO_IDX_W at most 8              column fields of the fuse record
2^IO_IDX_W at least the macro   an I/O index reaches every macro bit
data width
macro data width at most 146    failing bits of the log record
==============================  ================================================

3 Clocks and resets
===================

``clk`` is the 533 MHz test clock, which is also the tile's memory clock and
the APB clock. ``tck`` runs at up to 100 MHz, asynchronous to ``clk``, and
clocks only the TAP and the TCK half of the command crossing.

``rst_n`` is synchronized by ``smb_reset_sync`` (two flops) and then drives
synchronous resets in the ``clk`` domain. The clk domain is in reset from the
second rising edge after ``rst_n`` is sampled low until the second rising
edge after it is sampled high. ``trst_n`` resets the TAP asynchronously,
because IEEE 1149.1 requires TRST* to act without TCK. It is the one
asynchronous reset in the block.

A reset of one domain alone behaves as the following table shows.

==================  ==========================================================
Reset asserted      Effect
==================  ==========================================================
rst_n alone         APB transfers are not accepted (PREADY low) while the clk
                    domain is in reset. A transfer that is in its access phase
                    when reset ends is served normally. Collars drive no macro
                    operation during reset and drop functional requests until
                    ``repair_ready`` rises. Every status, lock and sticky flag
                    returns to its reset value. The TAP stays usable and a TAP
                    register access finishes as refused (section 16.3).
trst_n alone        The clk domain keeps running. A TAP access already handed
                    to the clk side completes exactly once and its response is
                    discarded. The crossing returns to idle without a spurious
                    request.
==================  ==========================================================

``repair_ready`` rises when the fuse controller has finished the boot load
that follows every ``rst_n`` reset (section 21.3).

4 Top-level ports
=================

``smb_top`` has the parameters NUM_CTRL, NUM_A, NUM_B, NUM_C and NUM_D
(defaults of the full tile) and IDCODE (default 0x1534_D0A3). NUM_CTRL is
the number of controllers built, from 1 to 4. Controller fields keep two bits
in every register, record and tag whatever NUM_CTRL is, and section 7 gives
the register behaviour of a controller that is not built. Per-instance buses
are flattened per shape with instance 0 of the shape in the low bits. In the
tables, Nx is the count of shape x and Wx, Ax and Mx its data, address and
macro data widths.

NUM_C and NUM_D can be 0, while NUM_A and NUM_B are at least 1. The ports of
a shape without instances keep the width of one instance, so the port list
stays legal. Their inputs are ignored and their outputs are driven to zero.
The controllers then build no lane for that shape.

The clock, reset, APB and JTAG ports are given in the following table.

==================  ===  =======  =============================================
Port                Dir  Width    Description
==================  ===  =======  =============================================
clk                 in   1        test and memory clock, APB clock
rst_n               in   1        clk domain reset, active low
tck                 in   1        JTAG clock
trst_n              in   1        TAP reset, active low, asynchronous
s_apb_psel          in   1        APB4 select
s_apb_penable       in   1        APB4 enable
s_apb_pwrite        in   1        APB4 write
s_apb_paddr         in   16       byte address, bits 1:0 ignored
s_apb_pwdata        in   32       write data
s_apb_pstrb         in   4        write byte strobes
s_apb_pprot         in   3        ignored
s_apb_pready        out  1        transfer complete
s_apb_prdata        out  32       read data, zero on error
s_apb_pslverr       out  1        transfer refused
tms                 in   1        JTAG mode select
tdi                 in   1        JTAG data in
tdo                 out  1        JTAG data out, changes on the falling edge
tdo_en              out  1        TDO drive enable (Shift-IR, Shift-DR)
==================  ===  =======  =============================================

The test control, scan, bitmap stream and fuse ports are given in the
following table.

==================  ===  ========  =============================================
Port                Dir  Width     Description
==================  ===  ========  =============================================
mbist_hold          in   NUM_CTRL  hold per controller, synchronous to clk
mbist_done          out  1         global done, sticky until the next invoke
mbist_fail          out  1         global fail, sticky until the next invoke
mbist_busy          out  1         run in progress (equals the lock)
mbist_paused        out  NUM_CTRL  controller waits for release or resume
mbist_dyn_fail      out  N         one-cycle fail per instance, N = NUM_A+NUM_B
                                   +NUM_C+NUM_D
mbist_test_active   out  N         instance out of functional use, one cycle
                                   ahead of the collar (section 22.8)
mbist_restored      out  N         one-cycle pulse, a transparent test left
                                   the contents as found (section 22.8)
repair_ready        out  1         repair registers loaded
repair_error        out  1         fuse image rejected at the boot load
scan_mode           in   1         scan test active, static during scan
scan_iso_mode       in   2         isolation mode, static during scan
m_bitmap_tvalid     out  1         bitmap stream valid
m_bitmap_tready     in   1         bitmap stream ready
m_bitmap_tdata      out  64        bitmap stream data
m_bitmap_tlast      out  1         last beat of a record
m_fuse_addr         out  10        fuse word address
m_fuse_rd           out  1         fuse read request, one cycle
m_fuse_rdata        in   32        fuse read data
m_fuse_rvalid       in   1         fuse read data valid
m_fuse_prog         out  1         fuse program strobe
m_fuse_wdata        out  32        fuse program data
fuse_role           in   2         0 standalone, 1 primary, 2 secondary, 3
                                   standalone; static (section 24.1)
tile_id             in   4         tile number on the ring; static
s_link_req          in   1         link request in (section 24.2)
s_link_data         in   34        link word in
s_link_ack          out  1         link acknowledge out
m_link_req          out  1         link request out
m_link_data         out  34        link word out
m_link_ack          in   1         link acknowledge in
==================  ===  ========  =============================================

``smb_top`` also has the parameter LINK_LIMIT_W (default 20), which sets the
no-progress limit of section 24.8.

The functional and macro ports of shapes A and B are given in the following
table. Shape B has the same ports with prefix ``_b_``.

======================  ===  =============  ===================================
Port                    Dir  Width          Description
======================  ===  =============  ===================================
s_func_a_ce             in   NA             functional chip enable
s_func_a_we             in   NA             functional write enable
s_func_a_wmask          in   NA*WA          functional bit write mask
s_func_a_addr           in   NA*AA          functional address
s_func_a_wdata          in   NA*WA          functional write data
s_func_a_rdata          out  NA*WA          functional read data
m_mem_a_ce              out  NA             macro chip enable
m_mem_a_we              out  NA             macro write enable
m_mem_a_wmask           out  NA*MA          macro bit write mask
m_mem_a_addr            out  NA*AA          macro address
m_mem_a_wdata           out  NA*MA          macro write data
m_mem_a_spare           out  NA             spare row access
m_mem_a_rdata           in   NA*MA          macro read data
m_mem_a_rep_row_en      out  NA*SR          row repair enables
m_mem_a_rep_row         out  NA*SR*ROWS     repaired logical rows
m_mem_a_rep_col_en      out  NA*SC          column repair enables
m_mem_a_rep_col         out  NA*SC*IOW      repaired I/O indices
s_func_a_margin         in   NA*4           functional margin setting
m_mem_a_margin          out  NA*4           macro margin pins (section 25)
======================  ===  =============  ===================================

SR and SC are the spare rows and spare I/O of the shape, ROWS its row bits
and IOW the width of an I/O index (7 for A and 8 for B by default, section
2). Repair entry k of an instance is at bits k*ROWS (rows) and k*IOW
(columns) of that instance's slice.

The register file (shape C) has separate ports, as the following table
shows.

======================  ===  =============  ===================================
Port                    Dir  Width          Description
======================  ===  =============  ===================================
s_func_c_wen            in   NC             functional write enable
s_func_c_waddr          in   NC*9           functional write address
s_func_c_wmask          in   NC*128         functional bit write mask
s_func_c_wdata          in   NC*128         functional write data
s_func_c_ren            in   NC             functional read enable
s_func_c_raddr          in   NC*9           functional read address
s_func_c_rdata          out  NC*128         functional read data
m_mem_c_wen             out  NC             macro write enable
m_mem_c_waddr           out  NC*9           macro write address
m_mem_c_wmask           out  NC*128         macro bit write mask
m_mem_c_wdata           out  NC*128         macro write data
m_mem_c_ren             out  NC             macro read enable
m_mem_c_raddr           out  NC*9           macro read address
m_mem_c_rdata           in   NC*128         macro read data
s_func_c_margin         in   NC*4           functional margin setting
m_mem_c_margin          out  NC*4           macro margin pins (section 25)
======================  ===  =============  ===================================

The ROM (shape D) ports are given in the following table.

======================  ===  =============  ===================================
Port                    Dir  Width          Description
======================  ===  =============  ===================================
s_func_d_ce             in   ND             functional chip enable
s_func_d_addr           in   ND*12          functional address
s_func_d_rdata          out  ND*64          functional read data
m_mem_d_ce              out  ND             macro chip enable
m_mem_d_addr            out  ND*12          macro address
m_mem_d_rdata           in   ND*64          macro read data
s_func_d_margin         in   ND*4           functional margin setting
m_mem_d_margin          out  ND*4           macro margin pins (section 25)
======================  ===  =============  ===================================

5 Macro pin behaviour
=====================

The collars rely on the macro behaviour below, and the testbench models
implement exactly this.

A single-port SRAM acts at the rising edge when ``ce`` is high. With ``we``
high, every bit whose ``wmask`` bit is set takes ``wdata``. With ``we`` low,
the addressed word appears on ``rdata`` after the edge and stays until the
next read. A read in the cycle after a write to the same word returns the
written data. With ``spare`` high, the access goes to spare row
``addr[COL_BITS]`` (shape A) or the single spare row (shape B), at column
``addr[COL_BITS-1:0]``, and the row field is otherwise ignored.

Repair acts inside the macro. When ``rep_row_en[k]`` is set and the row field
of a main access equals ``rep_row[k]``, the access goes to spare row k at the
same column. When two enabled entries match, the lower k wins. When
``rep_col_en[k]`` is set, data bit ``rep_col[k]`` of every word is stored in
spare column k instead of its own column. Data bit DATA_W+k always reaches
spare column k directly.

The register file writes on its write port and reads on its read port with
the same timing. A read and a write of one address in the same cycle return
the old data. A read and a write of different words in the same cycle act
independently in a fault-free macro. The ROM reads like the SRAM and ignores writes.

6 Command path
==============

6.1 APB slave
-------------

The APB4 slave turns each transfer into one access on the command port. The
access is presented in the first cycle of the access phase. When the command
port grants it at once, PREADY is asserted in the third cycle of the access
phase, so every transfer has two wait states. When a TAP access is granted
first, the transfer has three, or four when that access is a microcode or log
write. A write takes effect at the rising edge that
ends the cycle in which the command port grants it. PRDATA is zero for a
write and for a refused read.

PSLVERR is asserted with PREADY in each of these cases, and the write then
has no effect:

* the address is unmapped, including entries of instances, controllers and
  ROMs that the configuration does not have, and offsets inside a register
  block that hold no register;
* the register is read-only;
* the register is locked (section 6.3);
* a field value is reserved or out of range (section 7);
* a CMD write is refused (section 7.2);
* a microcode read while the registers are locked (the lanes own the
  microcode port during a run).

A microcode write takes effect one edge later than other writes, because
the store has no byte enables and the write merges the strobed bytes into
the old word. A LOG_CMD write also acts one edge later, which keeps the
command port's decode off the log store. The command port accepts no access
in the cycle after a microcode write or any write to the log registers, so a
TAP access presented then sees one more wait state, and an access granted
next sees the write's effect.

PSTRB selects the byte lanes that a write updates. Bits in lanes whose strobe
is clear keep their old value, and in CMD they are taken as zero. Range
checks apply to the merged value. PPROT is ignored.

6.2 Command arbiter
-------------------

The APB slave and the TAP crossing feed one command port. The arbiter grants
one access per cycle. When both sources wait, the grant alternates, starting
with APB after reset, so the order between the two sources is free and each
access is atomic.

6.3 Lock
--------

Every register that a run reads is locked from the rising edge at which an
invoke is accepted until the cycle in which ``mbist_done`` rises. A write to
a locked register is refused. The locked registers are BUDGET, GROUP_ENABLE,
GROUP_CFG, INST_CFG, every controller register except STATUS, TOPO, the
microcode, LOG_MODE, DIAG_INST, STOP_COUNT, EXP_SIG, MARGIN and MARGIN_GAP. HOLD and CMD are never locked. STATUS.BUSY and ``mbist_busy``
show the lock.

7 Register map
==============

7.1 Map
-------

All registers are 32 bits at word-aligned byte addresses. Reserved bits read
as zero and ignore writes. The register map is given in the following table.

===========  ====================  ====  ======  ===============  =============
Offset       Name                  Type  Locked  Reset            Notes
===========  ====================  ====  ======  ===============  =============
0x000        ID                    RO    no      0x534D4201
0x004        CMD                   WO    no      0                reads 0
0x008        HOLD                  RW    no      0
0x00C        STATUS                RO    no      see 7.3
0x010        BUDGET                RW    yes     0x0000FFFF       bits 15:0
0x014        ACTIVE_WEIGHT         RO    no      0                bits 15:0
0x018        GROUP_ENABLE          RW    yes     0                bits 15:0
0x01C        GROUP_DONE            RO    no      0                per group
0x020        GROUP_FAIL            RO    no      0                per group
0x024        GROUP_ERROR           RO    no      0                per group
0x028        GROUP_ABORTED         RO    no      0                per group
0x02C        GROUP_STARTED         RO    no      0                per group
0x030        INST_FAIL_LO          RO    no      0                inst 31:0
0x034        INST_FAIL_HI          RO    no      0                inst 47:32
0x038        SPARE_FAIL_LO         RO    no      0                inst 31:0
0x03C        SPARE_FAIL_HI         RO    no      0                inst 47:32
0x040+4g     GROUP_CFG[g]          RW    yes     0                g = 0..15
0x080+4i     INST_CFG[i]           RW    yes     0                i < N
0x200+64c    controller c block    --    --      --               c < NUM_CTRL
0x300+4w     MARGIN_FAIL[w]        RO    no      0                w = 0..7, 25.2
0x400+4s     TOPO[s]               RW    yes     see 9.1          s = A..D
0x410+4s     MARGIN[s]             RW    yes     0                s = A..D, 25.2
0x420        MARGIN_GAP            RW    yes     4                see 25.2
0x500+16i    ECC block             --    --      --               see 23.7
0x800        log block             --    --      --               see 7.5
0xA00        repair block          --    --      --               see 7.7
0xC00        ROM signature block   --    --      --               see 7.6
0x1000+256c  UCODE[c][0..63]       RW    yes     0                c < NUM_CTRL
===========  ====================  ====  ======  ===============  =============

The controller block at 0x200 + 64c holds the registers in the following
table.

======  ==========  ====  ======  ===========  ================================
Offset  Name        Type  Locked  Reset        Fields
======  ==========  ====  ======  ===========  ================================
0x00    BG_COUNT    RW    yes     1            3:0 backgrounds, 1 to 8
0x04    LFSR_SEED   RW    yes     1            31:0 seed, zero is used as 1
0x08    BG_LIST     RW    yes     0            entry k at 4k+2:4k, kind 0 to 4
0x0C    STATUS      RO    no      0            see below
======  ==========  ====  ======  ===========  ================================

Controller STATUS holds the lanes of the group (3:0, bit s for shape s), the
lanes that have finished (7:4), busy (8), paused (9), frozen (10) and the
group number (15:12). The lanes, finished lanes and group number keep the
values of the controller's last group until it starts another, and are zero
after reset.

The controller blocks and microcode windows of controllers that the
configuration does not build (c of NUM_CTRL or more) are unmapped. Every
access to them is refused with PSLVERR, and a read returns zero.

7.2 CMD
-------

CMD fields are pulses that act at the write's edge. The fields and their
refusal rules are given in the following table. A refused write has no
effect on any field.

=======  =========  =========================================================
Bits     Field      Action, and when the write is refused
=======  =========  =========================================================
0        INVOKE     start a run. Refused while BUSY, or with ABORT set.
1        ABORT      abort the run. No effect when not BUSY.
11:8     RELEASE    free controller c from a wait for release. Refused when
                    any set bit names a controller whose lanes are not all
                    waiting (controller STATUS.PAUSED low), so a log stop,
                    which also sets ``mbist_paused``, never admits it.
15:12    RESUME     resume controller c after a log stop (section 18.4).
                    Refused when any set bit names a controller that is
                    not stopped.
=======  =========  =========================================================

RELEASE and RESUME bits of controllers that are not built are ignored. They
never cause a refusal.

7.3 STATUS
----------

STATUS fields are given in the following table. DONE, FAIL, ABORTED, ERROR
and SPARE_FAIL are cleared when an invoke is accepted.

=======  ==============  ====================================================
Bits     Field           Meaning
=======  ==============  ====================================================
0        BUSY            run in progress, registers locked
1        DONE            run finished
2        FAIL            a main-array fail or a ROM signature mismatch in any
                         group of the run
3        ABORTED         the run was aborted
4        ERROR           a group was over budget and never started, or a
                         transparent group broke a program rule
5        INVOKE_PENDING  invoke held until repair_ready
6        REPAIR_READY    repair registers loaded
7        REPAIR_ERROR    fuse image rejected
8        SPARE_FAIL      the OR of every instance's SPARE_FAIL bit
15:12    PAUSED          per controller, as ``mbist_paused``
19:16    CTRL_BUSY       per controller, a group is running
=======  ==============  ====================================================

PAUSED and CTRL_BUSY bits of controllers that are not built read zero.

7.4 Configuration fields
------------------------

GROUP_CFG[g] holds CTRL (1:0), the controller that runs the group, and PROG
(5:4), the program: 0 built-in March C+, 1 built-in ROM read, 2 the
controller's user microcode, 3 built-in two-port program (section 8.2),
TRANSPARENT (8), which makes the group a transparent test (section 22), and
ECC (9) and ECC_CORRECT (10) of the ECC-aware test (section 23.2), and
MARGIN (15:12), the step mask of a timing-margin sweep (section 25). A
CTRL value that names a controller the configuration does not build
(NUM_CTRL or more) is refused, and so is a write with PROG 3 and
TRANSPARENT set, because the two-port program starts with a write element,
a write that leaves ECC_CORRECT set with ECC clear, and a write that leaves
MARGIN nonzero with TRANSPARENT set.

INST_CFG[i] holds EN (0), GROUP (7:4) and WEIGHT (15:8). An instance with EN
clear is in no group. BUDGET and ACTIVE_WEIGHT are in the same units as
WEIGHT.

TOPO[s] holds ROW_BITS (3:0), COL_BITS (7:4), TWIST (8), MIRROR (9), SCR_ROW
(10) and SCR_COL (11). ROW_BITS and COL_BITS reset to the row and column bits
of the shape in the build (section 2), and the other fields to the values of
section 9.1. COL_BITS is fixed by the macro, and a write of any
other value is refused. ROW_BITS must be at least 1 and at most
the shape's row bits, or the write is refused. A smaller ROW_BITS makes the
lanes test only the first 2^(ROW_BITS+COL_BITS) words, which is how a
smaller macro of the shape is covered. TOPO[s] of a shape without instances
(C and D in the layout build) holds its reset value until written and takes
writes under the same checks, with no effect.

HOLD bits 3:0 are the software hold of each controller. Bits of controllers
that are not built read zero and ignore writes.

The microcode store is not reset. It is cleared to zero in the 64 cycles
after the clk domain leaves reset, and a read of a word not yet cleared
returns zero. A write to a word that the clear has not reached yet merges
its strobed bytes into zero, and the clear then skips that word.

7.5 Log block
-------------

The log block at 0x800 holds the registers in the following table.

======  ===========  ====  ======  =====  ==========================================
Offset  Name         Type  Locked  Reset  Fields
======  ===========  ====  ======  =====  ==========================================
0x00    LOG_MODE     RW    yes     0      1:0 mode, 0 count, 1 stop, 2 stream; 3 is
                                          refused
0x04    DIAG_INST    RW    yes     0      5:0 diagnosis instance; a value of NUM_INST
                                          or more is refused
0x08    STOP_COUNT   RW    yes     0      15:0 stop on the Nth fail, 0 never stops
0x0C    LOG_STATUS   RO    no      0x100  5:0 records held (0 to 32), 8 empty, 9 full,
                                          10 OVF_SAT, 15:12 STOPPED per controller,
                                          19:16 log hold per controller; bits of
                                          controllers that are not built read 0
0x10    OVERFLOW     RO    no      0      31:0 fails counted instead of logged
0x14    LOG_CMD      WO    no      --     0 POP, 1 CLEAR; reads 0
0x20    ENTRY0..5    RO    no      0      oldest record, section 18.2
======  ===========  ====  ======  =====  ==========================================

7.6 ROM signature block
-----------------------

The ROM signature block at 0xC00 holds four registers per ROM instance r
(r = 0 to NUM_D-1) at 0x10 x r, as the following table shows. A
configuration without ROMs has no register in the block.

======  ===========  ====  ======  =====  ==========================================
Offset  Name         Type  Locked  Reset  Fields
======  ===========  ====  ======  =====  ==========================================
0x00    EXP_SIG_LO   RW    yes     0      expected signature bits 31:0
0x04    EXP_SIG_HI   RW    yes     0      expected signature bits 63:32
0x08    SIG_LO       RO    no      0      signature of the last compare, 31:0
0x0C    SIG_HI       RO    no      0      signature of the last compare, 63:32
======  ===========  ====  ======  =====  ==========================================

7.7 Repair block
----------------

The repair block at 0xA00 holds the registers in the following table. Bit i
of a per-instance word stands for instance i, and bits of instances that are
not of shape A or B read zero.

======  ==============  ====  ======  ======  =======================================
Offset  Name            Type  Locked  Reset   Fields
======  ==============  ====  ======  ======  =======================================
0x00    RA_CMD          WO    no      --      0 CLEAR, 1 APPLY; reads 0
0x04    RA_REPAIRED_LO  RO    no      0       result repaired, instances 31:0
0x08    RA_REPAIRED_HI  RO    no      0       instances 47:32
0x0C    RA_UNREP_LO     RO    no      0       result unrepairable, instances 31:0
0x10    RA_UNREP_HI     RO    no      0       instances 47:32
0x14    RA_SEL          RW    no      0       5:0 instance shown by RA_RESULT to
                                              RA_COLS; an instance not of shape A or
                                              B is refused
0x18    RA_RESULT       RO    no      0       see below
0x1C    RA_ROWS         RO    no      0       row 0 in 9:0, row 1 in 25:16,
                                              zero-extended
0x20    RA_COLS         RO    no      0       column 0 I/O in 7:0, column 1 in 15:8,
                                              zero-extended
0x30    FUSE_CMD        WO    no      --      0 PROGRAM; reads 0
0x34    FUSE_STATUS     RO    no      0       see below
0x38    FUSE_PULSE      RW    no      0x0100  15:0 strobe cycles; 0 is refused, and
                                              a write while the fuse controller works
                                              is refused
0x3C    FUSE_RETRY      RW    no      2       3:0 retries per word; a write while the
                                              fuse controller works is refused
======  ==============  ====  ======  ======  =======================================

RA_RESULT of the selected instance holds the fields in the following table.

=======  ==============  ====================================================
Bits     Field           Meaning
=======  ==============  ====================================================
1:0      STATE           0 clean, 1 repaired, 2 unrepairable, 3 incomplete
4        BUSY            final allocation in progress
9:8      ROW_EN          row enables of the result
13:12    COL_EN          column enables of the result
17:16    ROW_BAD         spare rows that are not candidates (used, or S(k)
                         larger than the good columns)
21:20    COL_BAD         spare columns that failed their own test
25:24    ROW_USED        spare rows the repair register uses
29:28    COL_USED        spare columns the repair register uses
=======  ==============  ====================================================

FUSE_STATUS holds the fields in the following table. Bits 8 to 23 describe
the last programming and are cleared when a PROGRAM is accepted. Section
24.7 gives the two registers of the fuse link at 0x40 and 0x44.

=======  ==============  ====================================================
Bits     Field           Meaning
=======  ==============  ====================================================
0        BUSY            boot load or programming in progress, and on a
                         ring tile the work of section 24.7
1        IMAGE           word 0 was non-blank at boot (a secondary: the
                         last frame start taken while waiting was not a
                         START word of zero), or a programming was accepted
                         (standalone) or wrote a fuse word (primary)
2        BOOT_ERR        the boot image was invalid (``repair_error``)
3        LINK_ERR        the last broadcast or programming failed on the link
                         (section 24.5 and 24.6); cleared when either starts
8        PROG_DONE       the last programming finished without error
9        VERIFY_ERR      a word stayed wrong after its retries
12:10    PROG_ERR        why the last programming ended (section 24.6)
23:16    WORDS           words programmed and verified by the last
                         programming, bits 7:0
15:13    WORDS_HI        the same count, bits 10:8
31:24    RECORDS         records applied at boot
=======  ==============  ====================================================

8 Programs
==========

8.1 Microcode
-------------

Each controller has 64 words of user microcode. Instruction fields are given
in the following table.

========  ========  =======================================================
Bits      Field     Meaning
========  ========  =======================================================
31:29     KIND      0 element, 1 loop, 2 pause, 3 wait, 4 end, 5-7 as end
28        MARK      loop start (any kind)
27:26     ORDER     element: 0 column-fast, 1 row-fast, 2 address
                    complement, 3 as column-fast
25        DIR       element: 0 up, 1 down
24:22     NOPS      element: operations per word minus one
21        CONC      element: every write carries a concurrent read
                    (section 8.3)
20        CPOL      element: the concurrent read expects the inverse
                    background
15:0      OPS       element: op k at 2k+1:2k, bit 2k write, bit 2k+1 invert
23:0      CYCLES    pause: cycle count, zero is used as one
========  ========  =======================================================

An element applies its operations, in order, to every word of the pass in
the element's order before the next instruction. A read checks the word
against the background (or its inverse) and a write stores it. LOOP advances
to the next background and jumps to the loop start, which is the last
instruction with MARK set executed in this pass, or instruction 0 when there
is none. A LOOP that carries MARK is its own loop start. After the last
background LOOP falls through and the background index stays at the last
entry, so a later LOOP in the same pass also falls through. PAUSE issues nothing
for its cycle count. WAIT stops the lane until a release (section 11.3). END
ends the pass. Running past word 63 acts as END.

8.2 Built-in programs
---------------------

The built-in March C+ is the program in the following table, which applies
exactly 14 operations per word per background.

====  ==========================================  ======
Word  Instruction                                 Ops
====  ==========================================  ======
0     up (w0), MARK                               1
1     up (r0, w1, r1)                             3
2     up (r1, w0, r0)                             3
3     down (r0, w1, r1)                           3
4     down (r1, w0, r0)                           3
5     down (r0)                                   1
6     LOOP
7     END
====  ==========================================  ======

Here 0 is the background and 1 its inverse, and every element is
column-fast. The built-in ROM read program is up (r0) followed by END, and
runs one pass whatever BG_COUNT says because it has no LOOP.

The built-in two-port program (PROG 3) is given in the following table. A
write marked ``||rn`` carries a concurrent read that expects the background
(``rn0``) or its inverse (``rn1``). The program applies exactly 18
operations per word. It has no LOOP and always uses the solid background
with background index 0, whatever BG_COUNT and BG_LIST hold, because a
checkerboard or a stripe gives the neighbour the value just written and
hides its disturbance. The LFSR is not used.

====  ==========================================  ======  ============
Word  Instruction                                 Ops     Encoding
====  ==========================================  ======  ============
0     up column-fast (w0)                         1       0x0000_0001
1     up column-fast (r0, w1||rn0)                2       0x0060_000C
2     up column-fast (r1, w0||rn1)                2       0x0070_0006
3     down column-fast (r0, w1||rn0)              2       0x0260_000C
4     down column-fast (r1, w0||rn1)              2       0x0270_0006
5     up row-fast (r0, w1||rn0)                   2       0x0460_000C
6     up row-fast (r1, w0||rn1)                   2       0x0470_0006
7     down row-fast (r0, w1||rn0)                 2       0x0660_000C
8     down row-fast (r1, w0||rn1)                 2       0x0670_0006
9     down column-fast (r0)                       1       0x0200_0000
10    END                                                 0x8000_0000
====  ==========================================  ======  ============

With TRANSPARENT set, PROG 0 selects the transparent March C+ of the
following table instead. It is March C+ without its initializing element,
with the loop mark on the first read element, so a LOOP never returns to a
write. It applies exactly 13 operations per word per background. PROG 1
runs the ROM read program in transparent mode, and PROG 2 the user
microcode.

====  ==========================================  ======  ============
Word  Instruction                                 Ops     Encoding
====  ==========================================  ======  ============
0     up (r0, w1, r1), MARK                       3       0x1080_002C
1     up (r1, w0, r0)                             3       0x0080_0006
2     down (r0, w1, r1)                           3       0x0280_002C
3     down (r1, w0, r0)                           3       0x0280_0006
4     down (r0)                                   1       0x0200_0000
5     LOOP                                                0x2000_0000
6     END                                                 0x8000_0000
====  ==========================================  ======  ============

Elements 1 to 4 pair each written word with its word-line neighbour and
elements 5 to 8 with its bit-line neighbour, in both directions and with
both written values, so a write of either value disturbs a neighbour that
holds the other.

8.3 Concurrent reads
--------------------

An element with CONC set is a concurrent element. On the register file lane
(shape C), every write of a concurrent element at step k of the element's
order, for k below N-1, carries a concurrent read of the word at step k+1
(the next word) on the read port in the same cycle. The next word's address
follows section 9.2 for step k+1. Its expected word is the background of
the next word (its own physical row and column parity and scramble, and the
LFSR word of the write) with invert bit CPOL, so CPOL gives the value that
the next word holds before the element reaches it. At step N-1 there is no
next word and the write goes alone. Reads of a concurrent element are plain
reads.

A write with its concurrent read is one operation slot, so a concurrent
element still costs (NOPS + 1) x N cycles and no idle cycle is added. The
concurrent read is never to the word being written, because step k+1 is a
different word of the same pass.

In column-fast order the next word is the word-line neighbour of the
written word (same row, next column position), except at the end of a row.
In row-fast order it is the bit-line neighbour (same column, next logical
row). Up order reads the higher neighbour and down order the lower one.
With TWIST set, logical rows 2j+1 and 2j+2 are not physically adjacent, so
a row-fast concurrent read then reaches a cell two physical rows away. TWIST
resets to zero on shape C, and the neighbour rule above holds only with
TWIST clear.

Lanes A and B ignore CONC and CPOL and execute every write alone. The ROM
lane ignores writes as before. A group that mixes shapes therefore keeps the
cycle count of section 10.3 on every lane.

9 Addresses and data
====================

9.1 Topology
------------

The topology table maps the logical word address to physical rows and
columns. The reset values, which describe the tile's macros, are given in the
following table.

=====  ========  ========  =====  ======  =======  =======
Shape  ROW_BITS  COL_BITS  TWIST  MIRROR  SCR_ROW  SCR_COL
=====  ========  ========  =====  ======  =======  =======
A      10        3         0      1       1        0
B      9         2         1      1       0        1
C      7         2         0      1       0        0
D      9         3         0      0       0        0
=====  ========  ========  =====  ======  =======  =======

For a main-array word with row ``r`` and column ``c`` the physical row is
``r ^ (TWIST & r[1])`` in bit 0 and ``r`` above it, where ``r[1]`` is zero
when ROW_BITS is 1. Spare row k sits at physical row ROWS+k, so its row
parity is ``k[0]`` and it is never twisted. The physical column of data bit
``b`` is ``b*2^COL_BITS + c``, mirrored to ``b*2^COL_BITS + (2^COL_BITS-1-c)``
when MIRROR is set and ``b`` is odd. The cell of bit ``b`` stores the
inverse of the pin value when ``(SCR_ROW & prow[0]) ^ (SCR_COL & pcol[0])``
is one, where ``prow`` and ``pcol`` are its physical row and column. Note
that ``pcol[0] = c[0] ^ (MIRROR & b[0])``.

9.2 Address orders
------------------

A pass covers N words. The main pass has N = 2^(ROW_BITS+COL_BITS). The
spare pass of shape A has N = 2 x 2^COL_BITS with one row bit, and that of
shape B has N = 2^COL_BITS with no row bits. A counter k runs from 0 to N-1
for up and from N-1 to 0 for down, and the address is derived as the
following table shows, with R the row bits of the pass and C = COL_BITS.

================  ==========================================================
Order             Address of step k
================  ==========================================================
column-fast       ``a = k``
row-fast          ``a = ((k mod 2^R) << C) | (k >> R)``
address comp.     ``j = k >> 1``, ``a = k[0] ? N-1-j : j``
================  ==========================================================

In the main pass ``a`` drives the macro address with ``spare`` low. In the
spare pass ``a`` drives the macro address with ``spare`` high.

9.3 Backgrounds
---------------

Backgrounds are defined on physical cells and the bit scramble is applied on
top, so a checkerboard is a physical checkerboard. The background of bit
``b`` has the physical value given in the following table, where ``pr`` is
``prow[0]`` and ``pc`` is ``pcol[0]`` of the cell.

=========  ====  ============================================================
Kind       Code  Physical value of bit b
=========  ====  ============================================================
solid      0     0
checker    1     ``pr ^ pc``
row str.   2     ``pr``
col str.   3     ``pc``
LFSR       4     ``L[b mod 32]``
=========  ====  ============================================================

The pin value of bit ``b`` for an operation with invert bit ``v`` is the
physical value XOR the cell's scramble XOR ``v``. The spare I/O bits follow
the same rule as bits DATA_W and DATA_W+1.

The LFSR word L starts each pass at LFSR_SEED (zero is used as one) and
steps once at every taken LOOP. One step is ``L' = (L << 1) ^ (L[31] ?
0x00400007 : 0)`` on 32 bits.

9.4 Lane data code
------------------

The lane sends a small code and the collar expands it to the full width.
Data bit ``b`` is ``(lfsr_sel & lfsr[b mod 32]) ^ (b[0] ? x_odd : x_even)``.
For a read the same code gives the expected word.

10 Lane execution and cycle count
=================================

10.1 Passes and lanes
---------------------

A controller has one lane per shape. The lanes of shapes with members in the
group are active and start together. Each active lane runs the program once
over its spare rows (shapes A and B) and then once over the main array. Each
pass starts at instruction 0 with background 0 and the LFSR at its seed.
Every instance of the lane's shape in the group sees the same operations in
the same cycles.

10.2 Instruction cost
---------------------

Each executed instruction occupies a fixed number of consecutive cycles at
the macro pins, as the following table shows, with no gap between
instructions.

==========  ==============================================================
Kind        Cycles
==========  ==============================================================
element     (NOPS + 1) x N, one operation per cycle
loop        1, taken or not
pause       CYCLES (at least 1), no operation
wait        until released (section 11.3), no operation
end         1, no operation
==========  ==============================================================

So consecutive elements follow with no idle cycle, a background loop leaves
one idle cycle, the step from the spare to the main pass leaves two (LOOP
and END), and a pause of c cycles between two elements leaves exactly c idle
cycles at the pins.

10.3 Group cycle count
----------------------

Let s be the cycle in which the active lanes start their first instruction.
When the program starts with an element, the first operation is at the macro
pins in cycle s. When the first operation is not visible (a write on the ROM
lane), s is the first visible operation's cycle less its offset in the
program. The cost C of a lane is the sum of the costs of every
instruction it executes in both passes. Its main-pass END occupies cycle
s + C - 1. The group's end cycle e is the latest of these among its lanes,
frozen cycles included. ``mbist_done`` rises, for a run whose last group this is, in cycle
s + Cmax - 1 + 8, where Cmax is the largest C among the group's lanes
(SMB_DONE_DELAY = 8). The group's GROUP_DONE bit is set in the same cycle.

For the built-in March C+ with B backgrounds a pass over N words costs
B x (14N + 1) + 1. Shape A at full depth costs 16 words of spare pass and
8192 words of main pass, so C = B x 225 + 1 + B x 114689 + 1.

For the built-in two-port program a pass over N words costs 18N + 1,
whatever BG_COUNT holds. At full depth, shape A costs 289 + 147457 =
147746 cycles, shape B 73 + 36865 = 36938, shape C 9217 and shape D 73729.

The count is exact for the built-in programs. A user program is exact when
every two consecutive executed instructions together last at least 8 cycles
(SMB_FETCH_WINDOW), because the lanes share one microcode read port.
Otherwise each executed instruction may add up to 8 stall cycles
(SMB_FETCH_STALL_MAX).

Every cycle in which the controller's freeze is set between s and the end
cycle adds exactly one cycle to the count (section 11.1). A group with a
wait for release has no exact count, and its frozen cycles during a wait are
part of W in section 10.4. A log hold
(section 18.4) is a freeze. A group whose redundancy analysis has work left
at the lanes' end raises done later, as section 20.3 states.

10.4 Group bound
----------------

A group finishes within its bound, measured from s to done:

Cmax + 8 + F x 8 + H + W + A

where F is 0 for a built-in program and the number of instructions executed
by all lanes for a user program, H the number of frozen cycles (log holds
included), A is SMB_RA_FINAL_MAX (96) when a member's RA slice has work left
at the lanes' end and 0 otherwise, and W the
sum over waits for release of the cycles from the lane's arrival at the wait
to the release plus 8 (SMB_RELEASE_MAX). A group that can start at once
starts within NUM_INST + 16 cycles of the invoke's edge, and every further
group that can start at once follows within 2 cycles of the previous start.

11 Hold, pause, wait and abort
==============================

11.1 Hold
---------

``mbist_hold[c]`` and HOLD bit c set a registered freeze of controller c.
The freeze stops every stage before the macro input register and loads an
idle operation into the macro input register of every collar of the group.
When ``mbist_hold[c]`` is high in cycle h, no operation of that controller
is at the macro pins from cycle h+2 until the freeze drops. An operation at
the pins in cycle h+1 completes normally. When the hold is low again from
cycle r, the next operation is at the pins in cycle r+2. No operation is
lost or repeated, and results equal those of an unheld run. A freeze also
stops the pause counter. HOLD bit c acts as ``mbist_hold[c]`` would with the
bit's value in each cycle. A write that sets it at edge E leaves no operation
at the pins from cycle E+2, and a write that clears it at edge E lets the
next operation reach the pins in cycle E+2.

11.2 Retention pause
--------------------

A pause of c cycles between two elements leaves exactly c cycles with no
operation at the macro pins between the last operation before it and the
first after it, plus one cycle per frozen cycle during the pause.

11.3 Wait for release
---------------------

A lane that reaches WAIT stops. ``mbist_paused[c]`` is set once every active
lane of the running group that has not executed its main-pass END has reached
its WAIT and no operation ahead of the wait is on its way to the macro pins or
at them, so no operation of the controller is at the pins while it is set. The
lanes run up to 3 cycles ahead of the pins. The idle cycles of a PAUSE, LOOP
or END just before the last lane's WAIT or main-pass END can therefore still
be at the pins for up to 3 cycles from the flag's first cycle, and a release
never shortens them. A release (CMD.RELEASE bit c) is accepted only while
``mbist_paused[c]`` is set, and frees all waiting lanes together. A release
that arrives earlier is refused, so a lane can never skip a wait. A release
accepted while the controller is frozen acts in the first cycle after the
freeze drops. The first operation after the wait is at the macro pins within 8
cycles of the release's edge, plus any frozen cycles.

11.4 Abort
----------

CMD.ABORT cancels an invoke held for the repair load and stops issue on every
controller. Operations that have not reached the macro input register are
discarded, so a held controller aborts at once. A transparent group in its
test pass defers the abort to its restore point (section 22.7), and the
limits below then count from that point. Operations already past it
complete. Every running and queued group is marked aborted, every collar
returns to functional mode, and then DONE rises with ABORTED set. No test
operation is at the macro pins from 3 cycles after the abort's edge, and
``mbist_done`` rises within 16 cycles of it. A group whose done is set in
the cycle the abort acts is reported done and not aborted. Abort ends log
stops and credit holds and keeps the log (section 18.6). The RA slices of
aborted groups skip their final allocation (section 20.3). An abort that
arrives when every group is done and DONE waits only for the log has no
effect, and the run ends as done.

12 Scheduling and power
=======================

Software places each instance in one of 16 groups, or in none, and gives it
an 8-bit weight. Each enabled group names its controller and program, and
only a built controller can be named (section 7.4).
Invoke is accepted when BUSY is clear. If ``repair_ready`` is low, the
invoke is held (INVOKE_PENDING) and acts when it rises.

When the invoke acts, the scheduler scans the instance table, one instance
per cycle (NUM_INST cycles), summing each group's weight and noting the
shapes it contains. An enabled group whose weight exceeds BUDGET is marked in
GROUP_ERROR and never starts, and is set in neither GROUP_DONE nor
GROUP_STARTED. An enabled group with no member is set in GROUP_DONE at once
and not in GROUP_STARTED.

A group starts only when its controller is idle and its weight does not
exceed the headroom (BUDGET minus ACTIVE_WEIGHT). Groups on one controller
run one after another in ascending group number, which is banked invocation.
Groups on different controllers run concurrently. When several groups can
start, the lowest group number starts first. At most one group is admitted
every two cycles, and the headroom is a register updated by every start and
completion, so ACTIVE_WEIGHT never exceeds BUDGET. A group with weight equal
to the headroom starts. GROUP_STARTED[g] is set when group g starts.

An abort that acts before the scan has finished marks every enabled group
aborted and none in error.

A group is done when every active lane has executed END and its operations
have drained. Its fail is the OR of its members' main-array fails. The run is
done when every enabled group is done, in error or aborted. FAIL is final
before DONE rises.

13 Collar and comparator
========================

13.1 Functional path
--------------------

When an instance is not in a running group, ``repair_ready`` is high and
scan mode is off, its macro inputs equal its functional inputs delayed by
one cycle and its functional read data is the macro read data with no delay.
The spare I/O bits and ``spare`` are driven low. Before ``repair_ready`` and
while the instance's group runs, functional requests are dropped and the
macro sees no operation from the functional side. The repair inputs come
from the collar's repair register, which changes only when the repair chain
updates it (reset value zero).

13.2 Test path
--------------

While its group runs, each collar takes the lane bus of its controller and
shape. A write drives every data bit and every spare I/O bit whose spare
column is not enabled in the repair register. A read drives the expected word
on ``wdata``. The register file collar drives the write port for writes and
the read port for reads. A write with a concurrent read (section 8.3)
drives both ports in the same cycle, the write port with the write and the
read port with the next word's address. The collar keeps the expected word
of every test read in a register of its own that follows the read port, so
a concurrent read is compared with its own expected word and never with the
write data. The ROM collar drives chip enable and address for reads and
nothing for writes.

13.3 Compare and fails
----------------------

The comparator compares every test read with its expected word over the data
bits and the spare I/O bits in use. A spare I/O bit whose spare column is
enabled in the repair register is not compared, because its data is checked
through the repaired I/O. In an ECC group the failing vector is classified
and, with ECC_CORRECT set, reduced by the tolerated cells before these rules
apply (section 23). A read at the macro pins in cycle n that
mismatches raises ``mbist_dyn_fail`` for that instance in cycle n+3, for one
cycle, and sets a sticky flag in the same cycle.

A mismatch in the data bits of a main-pass read sets the instance's fail
(INST_FAIL), which feeds the group fail and the global fail, whether or not
spare I/O bits of the same read also mismatch. A mismatch only in spare I/O
bits, or any mismatch in the spare pass, sets SPARE_FAIL instead,
so a faulty unused spare does not fail a good or repaired instance. Spare
fails still reach redundancy analysis and the log. The ROM has no comparator
and is checked by its MISR (section 19).

14 Unit interfaces
==================

14.1 Command port
-----------------

The APB slave, the TAP crossing and the arbiter talk to ``smb_csr`` over the
command port in the following table. An access is accepted at the edge that
ends a cycle with valid and ready high. The response is valid for one cycle,
exactly two cycles after acceptance.

==============  ====  ===========================================
Signal          Bits  Meaning
==============  ====  ===========================================
cmd_valid       1     access presented
cmd_ready       1     access accepted this cycle
cmd_write       1     write
cmd_addr        16    byte address
cmd_wdata       32    write data
cmd_wstrb       4     byte strobes
cmd_rvalid      1     response valid
cmd_rdata       32    read data
cmd_rerr        1     refused (PSLVERR)
==============  ====  ===========================================

14.2 Lane bus
-------------

Each controller drives one lane bus per shape, registered at the
controller, with ``valid`` gated by the freeze. A collar loads it into its
macro input register at the next edge, so an operation on the lane bus in
cycle n-1 is at the macro pins in cycle n. The lane bus signals are given in
the following table.

==============  ==========  =================================================
Signal          Bits        Meaning
==============  ==========  =================================================
lane_valid      1           operation present
lane_we         1           write
lane_spare      1           spare pass
lane_addr       Ax          word address
lane_lfsr_sel   1           LFSR background
lane_x_even     1           data code for even bits
lane_x_odd      1           data code for odd bits
lane_lfsr       32          LFSR word
==============  ==========  =================================================

The register file lane (shape C) adds the concurrent read of section 8.3,
with the signals in the following table. They share ``lane_lfsr_sel`` and
``lane_lfsr`` with the write. ``lane_rd_en`` is high only with
``lane_valid`` and ``lane_we``, so at most one read reaches the comparator
in a cycle.

==============  ==========  =================================================
Signal          Bits        Meaning
==============  ==========  =================================================
lane_rd_en      1           concurrent read with this write
lane_rd_addr    9           word address of the concurrent read
lane_rd_x_even  1           expected data code of the read for even bits
lane_rd_x_odd   1           expected data code of the read for odd bits
==============  ==========  =================================================

The lanes of shapes A, B and C add the signals of the following table for
the transparent test (section 22). The signature markers carry no macro
operation: ``lane_valid`` is low with them, they are gated by the freeze like
``lane_valid``, and a collar orders a marker after every read that reached
the pins before it.

================  ====  =====================================================
Signal            Bits  Meaning
================  ====  =====================================================
lane_tp           1     the operation belongs to a transparent lane: a read
                        is not compared and feeds the signature, and a write
                        stores the held word XOR its pattern
lane_sig_load     1     end of the prediction pass: copy the signature to the
                        predicted register and clear it
lane_sig_check    1     end of the test pass: compare the signature with the
                        predicted register
================  ====  =====================================================

With ``lane_tp`` set, ``lane_lfsr_sel``, ``lane_x_even`` and ``lane_x_odd``
carry the operation's pattern code of section 22.2 instead of the data code
(zero for a true operation and in the prediction pass).

The lanes of shapes A and B add the signals of the following table for the
ECC-aware test (section 23). They qualify each operation like ``lane_tp``,
and the collar carries them along the read's compare. A shape without code
words keeps one code word's width and never sets them.

================  ====  =====================================================
Signal            Bits  Meaning
================  ====  =====================================================
lane_ecc          1     the operation belongs to an ECC group
lane_ecc_corr     1     ECC_CORRECT of the group
lane_chk          8K    check bits of the operation's code words (code word
                        w at 8w+7:8w), from the data code or the pattern
                        code of the operation, zero outside an ECC group
================  ====  =====================================================

K is the number of code words of the shape (1 for shape A and 2 for shape
B in the tile).

Each lane also drives a tag (valid, step, pass, background index,
instruction index, op index and address) aligned with ``mbist_dyn_fail``, for the
diagnostic log. The part of the tag line before the macro input register
freezes with the lane, and the part after it always shifts.

14.3 Scheduler, controllers and collars
---------------------------------------

The scheduler gives controller c a one-cycle ``start`` with the group number,
program, TRANSPARENT, ECC and ECC_CORRECT bits and active lane mask, and a
one-cycle ``abort``. The
controller returns ``busy``, a one-cycle ``done`` in the cycle before
GROUP_DONE is set, ``error`` with ``done`` when a transparent program broke
a rule, and ``defer`` while an abort would be deferred (a transparent lane is
in its test pass). After an abort, a controller that deferred it stays busy
until its lanes have reached their restore points and drained. The
scheduler takes a controller's ``done`` only while that controller runs a
group of the current run, so a ``done`` from a controller that runs none,
or after an abort, frees no weight and sets no GROUP_DONE. Each collar receives ``test_sel`` (its group runs), ``ctrl_sel`` (its
group's controller) and ``clear_fail`` (a one-cycle pulse in the cycle
after the invoke acts) and returns its sticky fail and spare fail. The sticky
bits therefore clear at the second edge after the invoke acts, and a read of
INST_FAIL or SPARE_FAIL_LO and _HI accepted at the first returns the previous
run's bits.

14.4 Completion, log hold and register blocks
---------------------------------------------

The signals between the controllers, the fail consumers and the register
blocks are given in the following table.

===============  ============  ===============================================
Signal           From, to      Meaning
===============  ============  ===============================================
lanes_end        controller,   one-cycle pulse in cycle e + 3, when the fail of
                 slices        the group's last read has left the comparator
final_busy       slices,       a member RA slice or MISR still works. Done
                 controller    waits while it is high, and with it low keeps
                               the fixed delay of section 10.3.
log_hold         log,          ORed into the controller's freeze, for credits
                 controller    and stops (section 18.4)
blk_req          CSR, block    one-cycle access to the log (0), repair (1),
                               ROM signature (2) or ECC (3) block, with
                               blk_write, blk_addr (word index within the
                               block, 6:0, and 7:0 for the ECC block),
                               blk_wdata, blk_wstrb and blk_lock
blk_err          block, CSR    in the request cycle, the block refuses the
                               access. A refused access has no effect.
blk_rdata        block, CSR    read data in the cycle after blk_req
ecc_count        collar, ECC   the ECC_COUNT word of the instance (32 bits)
                 block
ecc_capture      collar, ECC   the ECC_CAPTURE word of the instance (32 bits)
                 block
ecc_syndrome     collar, ECC   the ECC_SYNDROME word, bits 15:0
                 block
ecc_tolerated    collar, ECC   entries of the tolerated-cell table, 2:0
                 block
ra_clear         fuse          one-cycle clear of the RA slices (RA_CMD.CLEAR,
                 controller,   and the clears after the boot load and after
                 slices        APPLY)
cmd_clear        repair        one-cycle RA_CMD.CLEAR alone, also to the
                 block,        collars of shapes A and B, which empty their
                 collars       tolerated-cell tables
===============  ============  ===============================================

15 Requests that meet
=====================

The outcome where two requests meet on one resource is given in the
following table.

===================================  =======================================
Requests                             Outcome
===================================  =======================================
APB and TAP access in one cycle      one per cycle, alternating, order free
invoke and a write to a locked       served in grant order, the write after
register                             the invoke is refused
CMD invoke in the cycle DONE rises   accepted, the lock has dropped
release before every lane waits      refused, no effect
abort and group done in one cycle    group reported done
abort while held                     aborts at once, frozen ops discarded
abort with invoke pending            invoke cancelled, DONE with ABORTED
two groups done in one cycle         both done, both weights freed
hold pin and HOLD bit                OR of the two
functional request as group starts   may be dropped, never half applied
start and completion in one cycle    headroom takes both
log write and POP in one cycle       both act, POP removes the oldest
APB and TAP POP back to back         each removes one record, order free
RESUME before the stop is set        refused, no effect
abort while stopped or credit-held   aborts at once, log kept
hold during a stop                   both must end before issue resumes
APPLY or PROGRAM while allocating    refused, no effect
RA_CMD during a run                  refused, no effect
rst_n during the boot load           load restarts after release
invoke before ``repair_ready``       held until the load finishes
``scan_mode`` rises during a run     run goes on without macro operations
two ECC_CORRECT reads of one word    the later read sees the entry that the
in consecutive cycles                earlier read added
ECC_CORRECT reads that need the      the earlier read, and within one read
last free table entry                code word 0, takes it
===================================  =======================================

16 TAP and command crossing
===========================

16.1 TAP controller
-------------------

The TAP follows IEEE 1149.1 with a 5-bit instruction register. Test-Logic-Reset,
entered by ``trst_n`` low or by five TCK cycles with TMS high, selects IDCODE.
Capture-IR loads ``5'b00001``. TDI and TMS are sampled on the rising edge of
``tck``, and ``tdo`` changes on the falling edge. ``tdo_en`` is high from the
falling edge after the TAP enters Shift-IR or Shift-DR until the falling edge
after it leaves that state. The instructions are given in the following table.
Any other code selects BYPASS.

=============  =====  =======================================================
Instruction    Code   Data register
=============  =====  =======================================================
IDCODE         0x01   32 bits, the IDCODE parameter of ``smb_top``
MBIST_ACCESS   0x08   50-bit request and response, register access
MBIST_STATUS   0x09   50-bit request and response, reads STATUS
BYPASS         0x1F   1 bit, captures zero
=============  =====  =======================================================

The IDCODE parameter must have bit 0 set. The full tile and the reduced build
use 0x1534_D0A3.

16.2 Access register
--------------------

MBIST_ACCESS and MBIST_STATUS select the same 50-bit register, shifted least
significant bit first. The shift-in layout is given in the following table.

======  ========  ===========================================================
Bits    Field     Meaning
======  ========  ===========================================================
0       VALID     launch a request at Update-DR; clear only polls
1       WRITE     write (MBIST_ACCESS only)
17:2    ADDR      byte address (MBIST_ACCESS only)
49:18   WDATA     write data (MBIST_ACCESS only)
======  ========  ===========================================================

Under MBIST_STATUS a request is a read of STATUS, whatever the other fields
hold, so done, fail and busy arrive as one coherent word. The access uses
the command port like an APB access (section 14.1) with all byte strobes set.

Capture-DR loads the response in the layout of the following table.

======  ========  ===========================================================
Bits    Field     Meaning
======  ========  ===========================================================
2:0     STATE     0 idle, 1 done, 2 busy, 3 refused, 4 overrun
3       ERROR     the command port refused the access (PSLVERR)
35:4    RDATA     read data, zero for a write and for a refused access
49:36   --        zero
======  ========  ===========================================================

The TCK side of the crossing holds one request at a time and moves through
the states of the following table.

=========  ==================================================================
STATE      Meaning at Capture-DR
=========  ==================================================================
idle       no request since the last returned response
busy       a request is in flight to the clk side
done       the response is complete. This capture returns it and the
           crossing becomes idle.
refused    the clk domain was in reset, or entered it, while the request
           was outstanding. The access had no effect, or its response was
           lost to the reset. The capture returns the state and the
           crossing becomes idle.
overrun    a request with VALID set arrived while another was in flight or
           its response had not been returned. The new request was ignored.
           The capture returns the state, reports the older request as
           done, refused or busy in the next capture, and clears the
           overrun flag.
=========  ==================================================================

Update-DR with VALID set launches a request only when the crossing is idle.
The request fields are loaded only then and are not reset, so they are
stable whenever the clk side samples them. A completed response is held
until a Capture-DR has returned it with state done, and no new request
launches before that, so a response is never overwritten.

At 100 MHz TCK and 533 MHz ``clk`` a response is ready at the next capture
when at least 8 TCK cycles are spent in Run-Test/Idle between the Update-DR
that launches it and the following Capture-DR. With fewer the capture may
return busy, and a later scan with VALID clear then collects the response.
With no Run-Test/Idle cycle at all it returns busy.

A request is launched at the falling edge of TCK in Update-DR, so it goes
out even when TCK stops there. Update-DR launches nothing unless exactly
50 bits were shifted since the last Capture-DR, because a shorter or longer
scan leaves captured response bits in the request fields.

16.3 Crossing
-------------

The request crosses to the clk domain by a four-phase request and acknowledge
handshake through ``smb_sync``. After its own reset the clk side accepts a
request only once it has seen the request line low. A clk domain reset sets
a flag that reaches the TCK side as the refused status of the acknowledge
and makes the TCK side finish as refused any request that the clk side had
not yet answered. The clk side keeps that flag asserted after its reset
until it has sampled the request line low, so a reset pulse shorter than a
TCK period, or one that arrives while TCK is stopped, still reaches the TCK
side, and the access ends as refused instead of locking up. A TAP access
during a clk domain reset ends as refused and has no effect.

The TCK side keeps a finished request as one answered flop and one refusal
flop, and only the refusal flop samples the refused status. A clk domain
reset that falls between the clk side's answer and the TCK edge that takes
it can change that status at the edge, and the request then ends as done or
as refused, never as both or neither. Either way the capture that returns it
leaves the crossing idle.

The request fields and the response cross as data that the handshake holds
still. The clk side takes the fields two clk edges after the request first
reaches its synchronizer, and the TCK side takes the response at the falling
edge two and a half TCK periods after the acknowledge first can. The
constraints declare the paths into the first flop of each synchronizer
false and bound every other path between the clocks, the refused status
included, to one period of the capturing clock with clock latency ignored.
No hold check applies between the clocks.

A request launched while the clk domain is in reset reads busy until the
reset ends and then refused. A ``trst_n`` reset, or Test-Logic-Reset reached
by TMS, returns the TCK side to idle with no request. An access already
taken by the clk side completes exactly once there and its response is
discarded. The clk side sees no new request until the TCK side launches
one.

17 Scan isolation
=================

``scan_mode`` and ``scan_iso_mode`` are static during scan test. With
``scan_mode`` high every collar drives no operation to the macro (``ce``,
``we``, ``wen`` and ``ren`` low at the pins) and its macro input register
keeps loading the functional inputs, so the scan chain observes them.
Functional read data is replaced as the following table shows.

======  ============  =========================================================
Code    Mode          Functional read data
======  ============  =========================================================
0       black box     zero
1       transparency  the data bits of the macro input register's write data
2       fake word     the collar's fake word register, with the macro's timing
3       --            as black box
======  ============  =========================================================

The fake word register of an SRAM or register file collar takes, at the
edge that loads a functional write into the macro input register, the
written bits where the write mask is set. A functional read loaded into the
macro input register in cycle n returns the fake word register in cycle n+1,
and the read data holds until the next read, as a macro would. Before the
first read of a scan session the read data is the word that the last
functional read loaded in scan mode returned, or zero after reset. Reads
outside scan mode do not change it. The fake word register is reset to
zero. In transparency a register file collar returns its write port's
registered data. A ROM collar returns zero in every mode,
because a ROM has no write data.

The enables are gated after the macro input register, so the pins are idle
from the cycle ``scan_mode`` rises, while address, data, write mask and
``spare`` still show the register. The fake word register changes only in
scan mode outside a run. In the register file a write and a read loaded in
the same cycle return the new word.

Scan isolation does not depend on ``repair_ready``. A run in progress when
``scan_mode`` rises continues at the collars without reaching the macros
(the macro input register keeps loading the lane bus), so its reads compare
against the macros' held read data, and DONE still rises.

18 Diagnostic log and bitmap stream
===================================

18.1 Fail selection
-------------------

Every detected fail is a read whose compare mismatched (``mbist_dyn_fail``
pulses for it) or a ROM signature mismatch (section 19). The fail tree sees
every fail in the cycle of its ``mbist_dyn_fail`` pulse. Each cycle it sends
at most one fail to the log and adds every other fail of that cycle to the
overflow count, so each detected fail reaches the log or the overflow count
exactly once.

The log mode is given by LOG_MODE. In count mode every instance is eligible,
and the lowest-numbered failing instance of the cycle is logged when the log
has a free entry. In stop and stream mode only the diagnosis instance
(DIAG_INST) is eligible, its fail is always logged, and every other fail is
counted. A fail that is eligible but not logged is counted.

The overflow count is 32 bits wide and saturates at 0xFFFF_FFFF, where it
sets LOG_STATUS.OVF_SAT. It is not a wrapping counter.

18.2 Records
------------

A record holds the fields of the following table. Its three 64-bit beats
are also the six words ENTRY0 to ENTRY5 (ENTRY0 is beat 0 bits 31:0, ENTRY1
beat 0 bits 63:32, and so on).

=====  =======  =============================================================
Beat   Bits     Field
=====  =======  =============================================================
0      5:0      instance
0      7:6      controller that ran the instance's group
0      8        pass, 0 spare and 1 main
0      11:9     background index
0      17:12    instruction index
0      20:18    operation index within the element
0      33:21    logical word address of the read
0      63:34    failing bits 29:0
1      63:0     failing bits 93:30
2      51:0     failing bits 145:94
2      53:52    step of a margin sweep (section 25.6), zero otherwise
2      63:54    zero
=====  =======  =============================================================

The failing bits are the compare difference (read data XOR expected) over the
macro data width of the shape, the spare I/O bits of shapes A and B included
at bits DATA_W and DATA_W+1, and zero above the width. A spare I/O bit that
is not compared (its spare column is enabled in the repair register, section
13.3) is zero. The tag fields (step, pass, background, instruction, operation
and address) are those of the read's operation. A ROM signature record has
the fixed tag of section 19.
A read of a transparent ECC group that fails by its syndrome (section 23.6)
holds the syndromes of its code words in the failing bits instead. For a concurrent read the address is that of the word read, and the
instruction and operation indices are those of the write it is paired
with. A write never fails on its own, so an operation index that names a
write in the element marks the record of a concurrent read.

A record is in the log within 3 cycles of its ``mbist_dyn_fail`` pulse. The
log holds 32 records in order of arrival and is written at most once per
cycle. ``mbist_done`` and STATUS.DONE rise only when no fail of the run is
still on its way to the log or the overflow count, so an invoke accepted in
the cycle DONE rises never empties a record of the previous run. With the
short record latency this does not change the count of section 10.3.

18.3 Reading the log
--------------------

ENTRY0 to ENTRY5 show the oldest record, or zero when the log is empty.
Reading them has no effect. LOG_CMD.POP removes the oldest record at the
edge after its write (section 6.1), so a record read as six words and then
popped is atomic, whatever else reaches the log in between. POP is refused when the log is empty and in stream mode.
LOG_CMD.CLEAR empties the log, clears the overflow count and OVF_SAT, and is
refused while BUSY. An accepted invoke does the same, and also clears the
stop count and every stop.

18.4 Stop, credits and resume
-----------------------------

In stop and stream mode the controller that runs the diagnosis instance's
group (the owning controller) issues a read to that instance only while the
log can take the fail of every such read in flight. Each cycle the log
compares its free entries with the number of the instance's reads that have
been issued and not yet logged or passed, and holds the owning controller
(a log hold, which acts like ``mbist_hold``, section 11.1) while the free
entries do not cover them and the reads that can still pass the freeze. A
slot counts as one read when it carries a plain or a concurrent read, and a
slot never carries both. So a diagnosis fail is never counted, and a full log holds issue until software
pops entries, after which issue continues with exactly the next operation.
A log hold counts as frozen cycles for the cycle count and the bound.

When STOP_COUNT is N (not zero), the Nth diagnosis fail logged since the
invoke or the last resume stops the owning controller. Operations already
past the freeze complete, so the log may hold fails after the Nth. A stopped
controller is held as by ``mbist_hold``. LOG_STATUS.STOPPED[c] and
``mbist_paused[c]`` are set once no operation of the controller reaches the
pins any more and every diagnosis read issued before the stop has been
logged or has passed, so no fail of the stopped stretch arrives after
RESUME. They stay set until CMD.RESUME bit c. RESUME is refused when a set
bit names a controller that is not stopped. It clears the stop and restarts
the count, and when no other freeze is set the next operation reaches the
pins within 4 cycles, exactly the one after the last operation before the
stop. A stop raised by a fail of a group whose lanes have ended holds the
owning controller's next group until RESUME.

In count mode the log never holds a controller and STOP_COUNT has no effect.

18.5 Bitmap stream
------------------

In stream mode the log drains to the bitmap stream instead of register
reads. The stream has a buffer of one record. In stream mode the oldest
record moves from the log to the empty buffer, and the buffer sends it as
three beats in order with ``m_bitmap_tlast`` on beat 2. A beat is
transferred at a rising edge where ``m_bitmap_tvalid`` and
``m_bitmap_tready`` are both high. While valid is high and ready low, valid
and data hold. Stream backpressure fills the log and holds issue through the
credits, and loses nothing. An invoke, LOG_CMD.CLEAR or a LOG_MODE write
empties or changes the log but never the buffer, so a record that has
started is always sent whole. Only ``rst_n`` empties the buffer, and the
stream sink must be reset with it. Outside stream mode no record enters the
buffer, and ``m_bitmap_tvalid`` is low once the buffer is empty.

18.6 Abort, hold and reset
--------------------------

A hold during a credit stall or a stop adds to it, and neither ends the
other. Abort ends a stop and a credit stall at once, like a hold
(section 11.4), and leaves the log and overflow count as they are, so the
fails of the aborted run can still be read. An ``rst_n`` reset empties the
log, clears the overflow count, every stop and the stream buffer, and drops
``m_bitmap_tvalid`` in the cycle the domain enters reset.

19 ROM signature test
=====================

Each ROM instance has a 64-bit MISR. It is cleared when the instance's group
starts and takes every test read of the instance in order of the reads at
the pins. For read data D the step is

``M' = (M << 1) ^ (M[63] ? 0x0000_0000_0000_001B : 0) ^ D``

on 64 bits (polynomial x^64 + x^4 + x^3 + x + 1). When the group's lanes have
all ended (cycle e + 3, where e is the end cycle of section 10.3), the MISR is
copied to SIG and compared with EXP_SIG. A mismatch sets the instance's
INST_FAIL and so the group and global fail, pulses its ``mbist_dyn_fail`` in
cycle e + 4, and sends one fail to the fail tree in that cycle. Its record
has pass 1, background 0, instruction 63, operation 7, address 0xFFF and
failing bits 63:0 equal to SIG XOR EXP_SIG. A ROM group's done waits for the
compare, and the compare fits the fixed done delay, so the cycle count is
unchanged. An aborted group does not compare and leaves SIG as it was.

20 Redundancy analysis
======================

20.1 Inputs and spares
----------------------

Every instance of shapes A and B has a redundancy analysis (RA) slice. It
takes each test read's compare difference, pass and logical address in the
cycle of the read's ``mbist_dyn_fail``, one read per cycle, with no
backpressure. A repair row is the logical row field (address >> COL_BITS),
which is what the macro's row repair compares, and a repair column is an
I/O index (data bit).

The slice tracks its spares as follows.

* A spare row or column that the collar's repair register enables is used,
  and is never allocated again.
* A mismatch in spare I/O bit DATA_W+k, in either pass, makes spare column k
  bad.
* A mismatch in data bit b in the spare pass adds b to the failing I/O set
  S(k) of spare row k (the row of the read, ``addr[COL_BITS]`` for shape A,
  0 for shape B).
* The good columns are the spare columns that are neither used nor bad. A
  spare row is a candidate when it is not used and S(k) has no more members
  than there are good columns. It can be allocated only when every I/O of
  S(k) is repaired by a spare column, so one stuck I/O does not lose every
  spare row.

Main-pass mismatches in data bits are fail cells (row, I/O). Spare-pass fails
never become fail cells.

20.2 Must-repair during the test
--------------------------------

Let r be the candidate spare rows and c the good columns less the committed
columns. Because r is not reduced by committed rows, a column commit is never
made that a valid cover would not also need, and the table bound below still
holds for every repairable map.
The slice keeps a fail table of uncommitted cells with room for 2 x R x C + C
cells (10 for shape A, 6 for shape B), where R and C are the shape's spare
rows and columns. For each main-pass read it drops the bits in committed
columns and ignores the read when its row is committed. Then:

* a row whose table cells and new failing I/Os together number more than c
  is committed;
* a column with more than r table cells is committed;
* the cells of a committed line leave the table, which can make other lines
  must-repair in the following cycles.

The instance becomes unrepairable when the table would overflow after these
commits, when committed rows exceed the candidate spare rows, or when
committed columns exceed the good columns. It also becomes unrepairable when
a main-pass read of a row that an enabled repair register entry replaces
fails in its data bits, or when a main-pass read fails in an I/O that an
enabled column entry replaces. Such a fail sits in a spare already in use,
and a second entry for the same line would not take effect (section 5). State accumulates over
invocations until RA_CMD.CLEAR.

20.3 Final allocation
---------------------

When the group's lanes have all ended, each slice of the group with work
left completes its pending commits and then chooses a cover of the remaining
cells. Let T be the remaining cells, CR and CC the committed rows and
columns. A candidate is a set X of rows of T with at most r members. Its
columns are Y = CC plus the I/Os of the cells of T outside the rows of X. It
is valid when Y has at most as many members as the good columns and the row
assignment below succeeds. The chosen candidate is the valid one with the
fewest rows, and among those the one whose rows, sorted ascending, are
smallest in lexicographic order. The slice evaluates at most one candidate
per cycle and finishes within SMB_RA_FINAL_MAX (96) cycles of the lanes'
end.

Row assignment takes the rows CR plus X in ascending order and the candidate
spare rows k in ascending order, and examines spare rows only while rows are
left to assign. A spare row is usable when S(k) is within Y. Otherwise it is
made usable by adding S(k) to Y when Y then still fits the good columns, and
skipped when it does not. Only the new columns of Y make a spare row
usable. An I/O of S(k) that a column of the repair register already replaces
must still be in Y. Rows go to usable spare rows in order, and the
assignment succeeds when every row has one. Finally the columns of Y go in
ascending I/O order to the good spare columns in ascending order.

The result is clean when no new line is needed, repaired when new lines are
allocated, and unrepairable when no candidate is valid or the slice became
unrepairable during the test. The result fields are the repair register's
entries as the slice took them at its last clear, plus the new allocations.
For an unrepairable or incomplete slice they are those entries alone. The
values of disabled entries are undefined in RA_ROWS and RA_COLS, and the
fuse image carries zero in them.

Group done waits for every slice of the group to finish. A group whose
slices hold no fail cell and no committed line at the lanes' end keeps the
exact cycle count of section 10.3. Otherwise ``mbist_done`` rises at most
SMB_RA_FINAL_MAX cycles later than that count. An aborted group's slices
keep their state and skip the final allocation, and their result reads as
incomplete until a later group with them completes or RA is cleared.

20.4 Clear and the repair register
----------------------------------

RA_CMD.CLEAR empties every slice's table, committed lines, bad spares and
failing I/O sets, and marks the spares that the repair register uses. The
fuse controller clears every slice after the boot load, and RA_CMD.APPLY
clears every slice after it updates the repair registers. The result after a
clear is clean with the repair register's entries.

21 Repair chain and fuse controller
===================================

21.1 Repair chain
-----------------

A repair chain runs through the slices of shapes A and B. Each segment holds
its instance's repair fields (row enables and rows, column enables and I/O
indices, 38 bits for shape A and 28 for shape B) as a shift register that can
capture the slice's result and update the collar's repair register. The
repair register changes only at an update, so the macro's repair inputs never
see the chain shift.

RA_CMD.APPLY captures every slice's result and updates every repair register
in one cycle (soft repair), so a repeat March can confirm a repair before it
is burned. RA_CMD (CLEAR or APPLY) is refused while BUSY, while the fuse
controller works and while any slice allocates.

21.2 Fuse image
---------------

The fuse array holds 1,024 words of 32 bits, all zero when blank. The image
starts at word 0, as the following table shows.

===========  ==============================================================
Word         Content
===========  ==============================================================
0            header: magic 0x5342 in 31:16, zero in 15:9, record count n
             in 8:0 (bit 8 zero in a standalone image)
1+2j         record j word 0: instance 5:0, row enables 7:6, column enables
             9:8, column 0 I/O 17:10, column 1 I/O 25:18, tile 29:26 (zero
             in a standalone image), zero in 31:30
2+2j         record j word 1: row 0 in 9:0, row 1 in 25:16, zero elsewhere
1+2n         check word: 0x5A5A_5A5A XOR every word from 0 to 2n
===========  ==============================================================

There is one record per instance of shapes A and B whose fields have any
enabled line, in ascending instance order. The row or I/O field of every
disabled entry is zero, and so are the unused fields of shape B (row 1 and
its enable). A standalone tile finds an image valid when the magic matches, bits 15:8
are zero, n is at most NUM_A+NUM_B, the tile fields are zero, the instances ascend and are of shape A
or B, unused fields are zero and the check word matches. Neither a record
with no enabled line nor a disabled entry whose row or I/O field is not zero
makes an image invalid, and the fields of a disabled entry enable nothing.
Section 24.5 gives the rules of an image that serves several tiles.

21.3 Boot load
--------------

After every ``rst_n`` reset the fuse controller reads word 0. A blank word 0
means no image: no repair is applied and ``repair_ready`` rises without
``repair_error``. Otherwise it reads the records and the check word. A valid
image is shifted through the chain and every repair register is updated once
(instances without a record get zero), every RA slice is cleared, and then
``repair_ready`` rises. The load ends within 32 + W x (L + 4) + S + NUM_A +
NUM_B + 16 cycles of the domain leaving reset, where W is the number of words
read, L the read latency and S the chain length (38 bits per instance of
shape A, 28 per instance of shape B). An invalid image applies no repair, sets
``repair_error`` and ``repair_ready`` still rises. A read that returns no
``m_fuse_rvalid`` within 64 cycles makes the image invalid. A reset during the
load restarts it after release. ``repair_ready`` falls only in reset.

21.4 Programming
----------------

FUSE_CMD.PROGRAM captures every slice's result, builds the image, and
programs it. It is refused while BUSY, while any slice allocates, while the
fuse controller works, and when word 0 read non-blank at the last boot load or
a programming has started since (the array already holds an image). Records
are programmed first from word 1, then the check word, and the header last,
so an interrupted programming leaves no valid image.

A word is programmed by holding ``m_fuse_prog`` high for FUSE_PULSE cycles
with ``m_fuse_addr`` and ``m_fuse_wdata`` stable from one cycle before the
strobe rises to one cycle after it falls. The word is then read back. When
it differs from the written word it is programmed again, up to FUSE_RETRY
more times. A read-back with no ``m_fuse_rvalid`` within 64 cycles counts as
a wrong word. A word still wrong after the last retry ends the programming with
FUSE_STATUS.VERIFY_ERR and the header unwritten. The array then reads as
blank at the next boot, so a later PROGRAM is accepted, and it fails its
verification wherever the earlier attempt blew bits that the new image does
not hold. FUSE_STATUS reports the
outcome, as section 7.7 shows.

21.5 Fuse read interface
------------------------

``m_fuse_rd`` is a one-cycle request with ``m_fuse_addr``. The array answers
with ``m_fuse_rvalid`` for one cycle and ``m_fuse_rdata`` between 1 and 16
cycles later. After reset the fuse controller waits 17 cycles before its
first read, so the answer to a read issued before the reset is never taken. The fuse controller has at most one read outstanding and never
reads while programming a word.

22 Transparent test
===================

22.1 Passes
-----------

A transparent test checks SRAM and register file instances that hold live
data and leaves every word as it found it. A group with TRANSPARENT set runs
its program (built-in transparent March C+, ROM read or user microcode) in
transparent mode on its members of shapes A, B and C. ROM members run their
ROM test as in a standard group (section 19): lane D ignores TRANSPARENT
and runs PROG 0 as the standard March C+.

Each lane of shape A, B or C runs the program twice over the main array,
with no spare pass: first the prediction pass, then the test pass. Spare
rows and spare I/O bits are not tested, reads are not compared, and the RA
slices of the members take no input. The result is one signature compare
per instance at the end of the test pass.

22.2 Operations and patterns
----------------------------

In transparent mode the value of an operation is relative to the content d
that the word held when the group started. A true operation (invert bit 0)
stands for d, and an inverted one for d XOR P, where P is the transparent
pattern of the current background. Bit b of P is given in the following
table, with ``pr`` and ``pc`` the physical row and column parity of the cell
as in section 9.3. The cell scramble does not apply, because P acts on pin
values.

=========  ====================================
Kind       Bit b of P
=========  ====================================
solid      1
checker    ``pr ^ pc``
row str.   ``pr``
col str.   ``pc``
LFSR       ``L[b mod 32]``
=========  ====================================

Only the solid background complements every cell, so only a background
list that contains it tests every cell in both states. A checkerboard or
stripe complements half of the cells, and an LFSR word as many as its set
bits.

The lane sends the pattern as its data code (section 9.4): for an
inverted operation ``lfsr_sel`` is set for the LFSR background, and
``x_even`` and ``x_odd`` are bit b of P for even and odd b (zero for the
LFSR). A true operation and every prediction pass read send all zero.

22.3 Prediction pass
--------------------

The prediction pass executes every instruction of the program in order,
loops included, and issues no write. An element issues only its reads: for
each word in the element's order, its read operations in operation order,
one per cycle. LOOP, PAUSE, WAIT and END each take one cycle, and PAUSE and
WAIT neither pause nor wait. Each read feeds the instance's signature with
the read data.

While it executes, the lane checks the program against the rules in the
following table. The state of the words starts true at the start of the
pass, a write sets it to its invert bit, and a taken LOOP starts its
iteration with it true.

====  ===================================================================
Rule  Requirement
====  ===================================================================
R1    operation 0 of every element is a read
R2    every read expects the current state (its invert bit equals it)
R3    the state is true at every LOOP and at END
====  ===================================================================

A lane that finds a rule broken stops when the instruction would start. Its
controller then stops every lane of the group at once, as an abort does, and
ends the group with ``error``: GROUP_ERROR and STATUS.ERROR are set, the
group is done and neither failed nor aborted, and its members' signatures
are not compared. Since the test pass never started, no write was issued.
The group's done follows the error within 16 cycles.

22.4 Test pass
--------------

The test pass restarts at instruction 0 with background 0 and the LFSR at
its seed, and executes the program with its writes. PAUSE and WAIT act as in
a standard group.

A read is not compared. The collar feeds the signature with the read data
XOR the read's pattern (zero for a true read, P for an inverted one), which
is d when the memory is good, and holds that word as the word's held value.
A write stores the held value XOR its own pattern. The held value resets
to zero, so a write before the first transparent read after a reset
stores its pattern alone. Writes drive the data
bits only and leave the spare I/O bits of the word as they are. CONC is
ignored in a transparent lane, because the prediction pass has no write to
pair a read with.

The read data arrives one cycle after the read, so a write whose preceding
operation on the same word is a read is issued one cycle later than
normal: one idle cycle (a bubble) stands before it at the pins. A write that
follows another write needs no bubble. Every element starts each word with
a read (R1), so no bubble falls between words or elements.

22.5 Signature
--------------

Each SRAM and register file instance has a 64-bit signature register (a
MISR) and a 64-bit predicted register. The signature is cleared when the
instance's group starts. A read of the W data bits (72 for shape A, 144 for
B and 128 for C) steps it S = ceil(W/64) times in one cycle (2, 3 and 2):
for k from 0 to S-1

``M = (M << 1) ^ (M[63] ? 0x0000_0000_0000_001B : 0) ^ D[64k+63:64k]``

where bits of D at W and above are zero. No bit is folded onto another, so a
pattern that is equal in both halves of a word cannot cancel.

The prediction pass's END sends ``lane_sig_load``, which copies the
signature to the predicted register and clears it once every prediction
read has been compacted. The test pass's END sends ``lane_sig_check``. When
the signature differs from the predicted register, the instance's INST_FAIL
is set, and with it the group and global fail, ``mbist_dyn_fail`` pulses in
cycle x + 3, where x is the cycle of that END, and one fail reaches the fail
tree in that cycle. Its record has pass 1, background 0, instruction 63,
operation 7, the address field all ones over the shape's address width, and
failing bits 63:0 equal to the signature XOR the predicted value, zero
above. A shape whose macro data width is under 64 bits (shape A of the
layout build) keeps only the low bits of the difference, because the record
holds the failing bits over the macro data width. In stop and stream mode that compare counts as a read for the log
credits. An aborted or failed-rule group compares nothing.

22.6 Cycle count and bound
--------------------------

The cost of a transparent lane is the sum of its two passes. In the
prediction pass an element costs R x N cycles, where R is the number of its
reads, and every other instruction one cycle. In the test pass an element
costs (NOPS + 1 + K) x N cycles, where K is the number of its writes whose
preceding operation is a read, and the other instructions cost as in
section 10.2. Section 10.3 then gives the count, with C the largest lane
cost of the group.

For the transparent March C+ with B backgrounds over N words the prediction
pass costs B x (9N + 1) + 1 and the test pass B x (17N + 1) + 1, so a lane
costs B x (26N + 2) + 2: at full depth with one background, 212,996 cycles on
shape A, 53,252 on shape B and 13,316 on shape C. The count is exact for the
built-in programs. For a user program the fetch window rule of section 10.3
applies to the instructions of each pass, and F of section 10.4 counts the
instructions executed in both passes.

22.7 Abort
----------

An abort that finds a transparent lane in its prediction pass stops it at
once, as in section 11.4, because it has issued no write. An abort that
finds it in its test pass is deferred: the lane ends any WAIT as a release
would, ends any PAUSE at once, completes the element it is in and every
instruction up to the next LOOP or END, and stops at that restore point
without looping or comparing. Every word then holds d again. The pass that
an abort finds is the lane's own, which runs up to 3 cycles ahead of the
macro pins (section 11.3). An abort at the edge that starts one of the last
4 cycles of the prediction pass at the pins can therefore find the lane in
its test pass, because the abort reaches the lanes one cycle after its edge,
and is then deferred to the restore point. Lanes of other shapes and other
controllers stop at once. A freeze delays the deferred lanes as usual.
Abort ends log stops and credit holds, so only ``mbist_hold`` and HOLD can
keep a deferred lane frozen.

The group is reported aborted. Its members keep ``mbist_test_active`` until
its controller's deferred lanes have reached their restore points and
their operations have drained, and ``mbist_done`` rises within 16 cycles of
the later of the abort's edge and that point. The last operation before the
restore point is at the macro pins within the test-pass cost of the
instructions from the abort to the restore point (WAIT and PAUSE counted as
one cycle) plus 8 cycles (SMB_RELEASE_MAX, the abort reaching the lanes and
a lane leaving its WAIT or PAUSE) plus frozen cycles, counted from the
abort's edge.

22.8 Test active and restored
-----------------------------

``mbist_test_active[i]`` rises one cycle before the collar of instance i
stops taking functional requests, and falls in the cycle the collar takes
them again. It is driven for every group, standard or transparent. A
functional request in the first cycle of ``mbist_test_active`` still
reaches the macro. Once it has fallen, the functional path is again the
plain pipeline of section 13.1.

``mbist_restored[i]`` is high for one cycle, the first cycle with
``mbist_test_active[i]`` low, when instance i was a member of a transparent
group that ended with its test pass complete, with an abort, or with a rule
error. Every word then holds the content it had when the group started,
unless a fault changed it. An ``rst_n`` reset in mid-test drops
``mbist_test_active`` with no ``mbist_restored``, which tells the functional
side that the contents are lost. A standard group never pulses
``mbist_restored``.

23 ECC-aware test
=================

23.1 Code words
---------------

The tile protects shapes A and B with a (72,64) SECDED code that lies
outside this block. A shape whose data width is 72 holds one code word per
macro word (bits 71:0), and a shape whose data width is 144 holds two (bits
71:0 and 143:72). Code word w holds data bit j (0 to 63) at word bit
72w + j and check bit i (0 to 7) at word bit 72w + 64 + i. Shapes of any
other data width (both shapes of the layout build), shape C and shape D
have no code words, and the ECC fields of GROUP_CFG have no effect on their
lanes. The spare I/O bits belong to no code word.

The parity-check matrix H has 72 columns of 8 bits. Column j stands for bit
j of the code word, and the syndrome of a 72-bit word is the XOR of the
columns of its set bits. A code word has syndrome zero, so its check bits
are the XOR of the columns of its set data bits. The matrix is the constant
table ``SMB_ECC_H`` of ``rtl/include/smb_ecc_h.vh``, which
``scripts/gen_ecc_table.py`` writes. An integrator replaces the table to
match the tile's own encoder. The replacement must keep the check columns
(64 to 71) as the unit vectors 1 << i and every column distinct with an odd
number of set bits. The data columns of the table are given in the
following table, in hexadecimal. Every row of the matrix holds 26 data
columns, so the all-ones data word encodes to check bits zero.

=======  ====  ====  ====  ====  ====  ====  ====  ====
Columns  +0    +1    +2    +3    +4    +5    +6    +7
=======  ====  ====  ====  ====  ====  ====  ====  ====
0-7      07    0b    0d    0e    13    15    16    19
8-15     1a    1c    23    25    26    29    2a    2c
16-23    31    32    34    38    43    45    46    49
24-31    4a    4c    51    52    54    58    61    62
32-39    64    68    70    83    85    86    89    8a
40-47    8c    91    92    94    98    a1    a2    a4
48-55    a8    b0    c1    c2    c4    c8    d0    e0
56-63    1f    3e    7c    f8    f1    e3    c7    8f
=======  ====  ====  ====  ====  ====  ====  ====  ====

A syndrome s of a code word's read is classified as follows: zero is clean,
a value equal to column j is a correctable error of bit j, and any other
value is uncorrectable. The classes are encoded 0 clean, 1 correctable and
2 uncorrectable.

23.2 Group fields
-----------------

GROUP_CFG holds ECC (9) and ECC_CORRECT (10). ECC makes the group an ECC
group on its members of shapes A and B. ECC_CORRECT lets the test leave
single cells to the tile's ECC (section 23.5 for standard groups and
section 23.6 for transparent ones). A write that leaves ECC_CORRECT set and
ECC clear is refused. ECC combines with every program and with
TRANSPARENT. Programs, cycle counts and bounds are those of the group
without ECC, and lanes C and D run as before.

23.3 Written and expected words
-------------------------------

In an ECC group every word that lanes A and B write or expect is a code
word. Its data bits follow the lane data code of section 9.4, and its check
bits are the encoding of those data bits, not the background. The spare I/O
bits follow the background as in section 9.3. In a transparent ECC group
the pattern P of section 22.2 is encoded in the same way, so a transparent
write (the held word XOR a pattern change) is a code word whenever the word
held one.

Because the code is linear, the check bits of code word w are

``chk = (x_even ? E : 0) ^ (x_odd ? O : 0) ^ (lfsr_sel ? G_w(L) : 0)``

where E and O are the encodings of the data words with only the even or
only the odd data bits set, and G_w(L) is the encoding of the data word
whose bit j is ``L[(72w + j) mod 32]``. So code word 1 sees the LFSR word
rotated by eight bits. With the table of section 23.1, E and O are both
zero, and G_w(L) is the XOR of the bytes of the following table over the set
bits k of L.

=====  ==========================================================
w      bytes for L bits 0 to 31, in hexadecimal
=====  ==========================================================
0      63 63 7d 8d 96 93 9f 93 96 8d b1 b1 be 88 88 88
       99 82 f5 fa 87 8d 96 a9 55 72 2d aa a5 bb a6 ed
1      55 72 2d aa a5 bb a6 ed 63 63 7d 8d 96 93 9f 93
       96 8d b1 b1 be 88 88 88 99 82 f5 fa 87 8d 96 a9
=====  ==========================================================

The lane forms G_w(L) whenever L changes, at each pass start and each taken
LOOP, and sends the check bits of each operation on the lane bus with its
data code (section 14.2). No 64-bit encoder sits between the lane and the
macro input register.

The check cells therefore do not see the background pattern. Under the
solid, checkerboard and stripe backgrounds every check bit of an ECC group
is zero, and under the LFSR background check bit i of code word w is bit i
of G_w(L) for both the true and the inverted operations. In a standard ECC
group a check cell is never flipped between the operations of one
background, so a stuck check cell is found only where the value it should
hold differs from its stuck value. Standard groups without ECC remain the
test of the check cells. In a transparent ECC group the pattern's check
bits are zero except under the LFSR background, where the inverted
operations flip the check cells whose bit of G_w(L) is set.

23.4 Classification
-------------------

Every read of an ECC group at a member of shape A or B is classified per
code word, in every pass (spare, main, prediction and test). The syndrome of
code word w is the syndrome of the read data XOR the expected word over the
code word (the pattern in a transparent group), which equals the syndrome
of the read data because the expected word is a code word. The class is
given in the following table.

=====================  =====================================================
Group                  Class of code word w
=====================  =====================================================
standard               by the number of failing bits of the code word: none
                       clean, one correctable, two or more uncorrectable
transparent            by the syndrome, as in section 23.1
=====================  =====================================================

So a standard group also calls a triple error uncorrectable, which the
tile's decoder can miscorrect. The class of a read is uncorrectable when
any code word is, otherwise correctable when any code word is, otherwise
clean. Syndrome, class and the tolerance of section 23.5 are formed inside
the comparator's two stages, so a failing read at the macro pins in cycle n
raises ``mbist_dyn_fail`` in cycle n+3 in every mode.

23.5 Standard ECC groups
------------------------

With ECC_CORRECT clear, a standard ECC group fails exactly as a standard
group (section 13.3) over the data, check and spare I/O bits. The syndrome
of a logged code word then equals the syndrome of its failing bits.

With ECC_CORRECT set, each collar of shape A or B with code words keeps a
table of four tolerated cells. An entry holds a logical word address, a code
word index and a bit index within the code word (0 to 71). In a main-pass
read the code words are taken in order, code word 0 first, and for each
code word w with failing bits F:

* when the table holds an entry for this address and code word, its bit is
  removed from F;
* otherwise, when F is not empty and the table has a free entry, the lowest
  bit of F becomes a new entry for this address and code word and is
  removed from F.

What remains, together with the failing spare I/O bits, is the read's
failing vector, and every rule of section 13.3 applies to it: the fail
pulse, INST_FAIL and SPARE_FAIL, the log record, the stop count and the
redundancy analysis. A read whose bits were all removed does not fail. A
code word therefore never keeps more than one unreported cell, a faulty
unused spare column beside a tolerated cell gives only a spare fail, and
the redundancy analysis repairs every other cell. Spare-pass reads are
never tolerated and neither read nor change the table, because a spare
must pass its own test to be allocated.

The table is cleared by ``rst_n`` and by RA_CMD.CLEAR, and by nothing else,
so a cell tolerated in one invocation stays tolerated in the next. A read
sees the table as left by every earlier read, including the read of the
cycle before. Once the table is full, a code word with a new failing cell
fails as with ECC_CORRECT clear. A standard group with ECC_CORRECT clear and
every transparent group leave the table as it is.

23.6 Transparent ECC groups
---------------------------

A transparent ECC group requires every word of its members of shape A and B
to hold a code word when it starts, written by the functional path or left
by a standard ECC group. A word that is not a code word fails the group.

Both passes check every read of shapes A and B by its syndrome. A read
fails when a code word is uncorrectable, or when a code word is correctable
and ECC_CORRECT is clear. A failing read is a read fail like any other: it
raises ``mbist_dyn_fail`` in cycle n+3, sets the instance's INST_FAIL (and
with it the group and global fail), reaches the fail tree, and in stop and
stream mode counts as a read for the log credits, as every transparent read
already does. Its log record carries the read's tag (pass 1) and holds
syndrome s_w in failing bits 8w+7:8w, zero above. The redundancy analysis
takes no input, as in every transparent group.

With ECC_CORRECT clear the signature compacts the read data XOR the pattern,
as in section 22.5. With ECC_CORRECT set it compacts that word with each
correctable code word corrected (bit j of the code word inverted, where s_w
equals column j). The held word that feeds the writes stays raw. So a stuck
cell that the ECC corrects gives equal signatures in both passes, and a
correctable error in live data is kept, not corrected, by the test. Two
faulty cells of one code word are found only when the live data exposes
both.

23.7 Counts and capture
-----------------------

Each collar of shape A or B with code words counts the correctable and the
uncorrectable reads of ECC groups (16 bits each, saturating at 0xFFFF).
The correctable count counts reads by class whether or not a cell was
tolerated. The collar also captures the first read since the invoke whose
class is not clean: its logical address, its pass (0 spare, 1 main, and 1
in both transparent passes), and the class and syndrome of each code word.
The class of the capture and of the counts is the class of the read before
any cell is tolerated, and a read counts once, whatever the number of its
code words in that class. Counts and capture can be read during a run and
then show the reads classified so far.
A later uncorrectable read replaces a captured correctable read, once, and
the capture then stays. Counts and capture are cleared when an invoke is
accepted, and are kept through an abort.

They are read in the ECC block at 0x500 to 0x7FF, which holds the four
registers of the following table for each instance i of shape A or B at
0x500 + 16i. The block reaches instance numbers up to 47, which covers the
40 instances of shapes A and B in the tile. A read anywhere in the block is
never refused.
Offsets of instances of shape C or D, of instance numbers without an
instance and of shapes without code words read zero. Every
write to the block is refused.

======  =============  ====  ======  =====  ======================================
Offset  Name           Type  Locked  Reset  Fields
======  =============  ====  ======  =====  ======================================
0x0     ECC_COUNT      RO    no      0      15:0 correctable reads, 31:16
                                            uncorrectable reads
0x4     ECC_CAPTURE    RO    no      0      12:0 logical address, 13 pass, 17:16
                                            class of code word 0, 19:18 class of
                                            code word 1, 31 valid
0x8     ECC_SYNDROME   RO    no      0      7:0 syndrome of code word 0, 15:8
                                            syndrome of code word 1
0xC     ECC_TOLERATED  RO    no      0      2:0 entries held in the tolerated-cell
                                            table (0 to 4)
======  =============  ====  ======  =====  ======================================

23.8 Limits
-----------

The limits of the ECC-aware test are given in the following table.

========================================  ====================================
Limit                                     Effect
========================================  ====================================
four tolerated cells per collar           a fifth code word with one failing
                                          cell fails and is repaired
one tolerated cell per code word          every further cell of the code word
                                          fails and is repaired
check cells hold one value per word and   a stuck check cell is found only
background                                where it should hold the other value
per-read syndrome check in the field      two faulty cells of one code word
                                          are found only when live data
                                          exposes both
========================================  ====================================

24 Fuse image broadcast
=======================

24.1 Roles
----------

A chip can hold several tiles that share one fuse array. The static inputs
``fuse_role`` and ``tile_id`` set the part a tile plays, as the following
table shows. Both must be stable while ``rst_n`` is high, and a change takes
effect only through a reset.

==========  =====  =========================================================
Role        Code   Behaviour
==========  =====  =========================================================
standalone  0, 3   release behaviour at every port and register; the link
                   outputs are held at zero and the link inputs are ignored
primary     1      owns the fuse array, boots from it, broadcasts the image
                   on the link and programs the image of every tile
secondary   2      leaves its fuse port idle (every output zero) and takes
                   the image from the link
==========  =====  =========================================================

The tiles form one ring. The link output of the primary feeds the secondary
with the next higher ``tile_id``, each secondary feeds the next, and the last
one feeds the primary. Tile numbers ascend from the primary along the ring,
and every secondary's number is above the primary's. A tile forwards every
word it receives, in order, and can insert words of its own between them.
The primary takes every word off the ring and forwards none.

24.2 Link handshake
-------------------

A link carries one word of 34 bits (``kind`` in 33:32 and ``data`` in 31:0)
under a four-phase request and acknowledge handshake with bundled data. The
link ports of ``smb_top`` are given in the following table.

============  ===  =====  ==================================================
Port          Dir  Width  Description
============  ===  =====  ==================================================
s_link_req    in   1      request from the previous tile
s_link_data   in   34     word from the previous tile
s_link_ack    out  1      acknowledge to the previous tile
m_link_req    out  1      request to the next tile
m_link_data   out  34     word to the next tile
m_link_ack    in   1      acknowledge from the next tile
============  ===  =====  ==================================================

The sender loads ``m_link_data`` from its output register one of its own
cycles before it raises ``m_link_req``, and holds both until it sees the
acknowledge high. It then lowers the request and loads no new word until it
has seen the acknowledge low. The receiver passes ``s_link_req`` through a
two-flop synchronizer (``smb_sync``), captures ``s_link_data`` in the cycle
after the synchronized request is first seen high, and raises ``s_link_ack``
once its own use of the word is done and, for a forwarded word, its output
register has taken it. It lowers the acknowledge after it has seen the
synchronized request low. The acknowledge reaches the sender through the
same synchronizer. A word therefore takes at most 16 cycles of the slower of
the two clocks to pass one link when neither end waits on its own work.

Tiles can run on unrelated clocks. The data leave the sender one sending
clock period before the request, and the receiver captures them at least
three of its own clock periods after the request arrives. The route from one
tile's link output to the next tile's link input must therefore keep the
delay of every data bit at most the delay of the request plus one clock
period of the sending tile plus two clock periods of the receiving tile,
less 100 ps. This is an integration constraint on the chip's routing,
because the block can constrain only its own ports. Inside the block the link data pins are
constrained with the input and output delays of section 4, and the request
and acknowledge pins go only to a synchronizer.

24.3 Resets and bypass
----------------------

A tile's link logic is reset with its ``clk`` domain (section 3). In reset
the output register holds a zero word, ``m_link_req`` and ``s_link_ack`` are
low, and no word is taken. The two handshake rules at reset are these:

* A sender leaving reset keeps its request low until the synchronized
  acknowledge has been low in a cycle at least 15 cycles after the domain
  left reset, so a stale acknowledge from before the reset, including one
  from a receiver four times slower that took the word just before it saw
  the request fall, is never taken for the acknowledge of a new word.
* A receiver leaving reset with the synchronized request high takes that
  word. It can repeat a word that the tile took before the reset, and the
  framing of sections 24.5 and 24.6 catches the repeat.
* A receiver whose synchronized request falls before it has raised the
  acknowledge (the sender was reset, or a bypass switched) still hands the
  word to the fuse controller but never acknowledges it, because a late
  acknowledge would complete the sender's next word.

While ``rst_n`` is low, a secondary connects ``s_link_req`` to
``m_link_req``, ``s_link_data`` to ``m_link_data`` and ``m_link_ack`` to
``s_link_ack``, selected by the raw ``rst_n`` pin, so a secondary held in
reset drops out of the ring. The switch at either edge of ``rst_n`` can lose
or repeat the words in flight (those in the output registers of the tile and
of the tile feeding it, and the first words that these load afterwards), or
deliver one word made of the bits of two of them or of zero. A pulse on
``rst_n`` too short to reach the synchronized reset switches the bypass
without resetting the link logic, with the same effects. Through a secondary
held in reset the two routes and the bypass form one route from the tile
before it to the tile after it, which must meet the skew rule of section
24.2 for those two tiles. The primary and a standalone tile never pass
their link through, so while the primary is in reset the ring stalls.

What a reset of one tile alone does is given in the following table.

=========================  ===================================================
Tile reset during          Effect
=========================  ===================================================
primary boot load          the load restarts after release, followed by one
                           broadcast
primary broadcast          the frame stops, a secondary receiving it restarts
                           at the next frame start or requests again after the
                           no-progress limit, and the primary broadcasts after
                           its boot load
primary poll or            locked secondaries stay locked until the frame
collection                 start that follows the primary's boot load; the
                           array keeps any words written, with the header
                           unwritten, so it reads blank
secondary waiting or       the secondary requests again after release; a frame
receiving                  in flight loses or repeats a word, which its own
                           check or the other tiles' checks reject
secondary idle             the secondary requests a frame and reloads; the
                           other tiles ignore that frame
secondary at the poll or   the lock is lost; the collect word finds the
collection                 secondary unlocked and it inserts an abort word,
                           or the primary sees a count mismatch or the
                           no-progress limit, and the programming ends with a
                           link error and the header unwritten
=========================  ===================================================

24.4 Link words
---------------

The word kinds are given in the following table.

=====  ======  ==============================================================
Kind   Name    Data
=====  ======  ==============================================================
0      FRAME   image word 1 or later of a frame
1      START   image word 0, the first word of a frame
2      CTRL    control word, fields below
3      RECORD  one word of a collected record (record word 0, then word 1)
=====  ======  ==============================================================

A control word has the opcode in 31:28 and the sending tile's ``tile_id`` in
27:24. A status word adds the ready flag in bit 23 and the record count in
8:0. Every other bit is zero. The opcodes are given in the following table.

======  ========  ===========  ==============================================
Opcode  Name      Sent by      Meaning
======  ========  ===========  ==============================================
1       REQUEST   secondary    the sender waits for a frame
2       INVALID   primary      one-word frame: the primary's boot image was
                               invalid
3       POLL      primary      first step of a programming
4       STATUS    secondary    answer to a poll
5       COLLECT   primary      second step of a programming
6       ABORT     secondary    a collect word found the sender unlocked
7       RELEASE   primary      a programming ended without success
======  ========  ===========  ==============================================

A frame start is a START word or an INVALID word. A frame of a valid image is
the START word followed by 2n + 1 FRAME words (the records and the check
word, n from the header). A blank array is sent as one START word of zero.
A word of another kind or opcode is forwarded by a secondary and dropped by
the primary.

24.5 Image and boot
-------------------

Section 21.2 gives the image format. Record word 0 carries the tile number in
29:26 and the header carries the record count in 8:0. A standalone tile
validates the image exactly as section 21.2 states (tile field zero, count at
most NUM_A + NUM_B). A primary and a secondary validate every record of the
image by the multi-tile rules: the magic, bits 15:9 of the header zero, each
record's fields as in section 21.2 for its own instance number, the records
strictly ascending by tile and then instance, and the check word. A record
applies only to the tile whose number it carries. A one-tile image of tile 0
is therefore a valid release image. Every tile of a ring must be built with
the same NUM_A, NUM_B and shape geometry, because a tile checks the records
of the other tiles against its own configuration.

The primary's boot load is the load of section 21.3 from its own array,
which runs whatever the state of the ring. After every boot load the primary
broadcasts once. It reads the array again from word 0 and sends:

* an INVALID word when its boot load found the image invalid;
* one START word of zero when word 0 reads blank;
* otherwise the START word and the 2n + 1 words that follow it.

In the last case n is taken from bits 8:0 of word 0 as the broadcast reads
it, so a broadcast that follows a programming sends the new image. Each word
is read after the previous one has left the output register. A broadcast
read that returns no ``m_fuse_rvalid`` within 64 cycles ends the broadcast
at that word with FUSE_STATUS.LINK_ERR.

A REQUEST word that reaches the primary sets a pending request, and the
first word of every broadcast clears it. When a broadcast ends with a
request pending, the primary broadcasts again, so every request that reaches
the primary before a broadcast's first word is sent is served by that
broadcast. Requests that arrive during a programming are served after it.

The primary takes its own frame back and counts its words and their exclusive
OR over all 34 bits. The returned frame begins at the first frame start that
the primary takes after the broadcast's first word has left. The broadcast
ends when the frame has returned with the count and the exclusive OR that
were sent, or with FUSE_STATUS.LINK_ERR when the returned frame differs,
when a second frame start returns before it is complete, or when no word
returns within the no-progress limit (section 24.8). During a broadcast the
timer restarts at every word sent and at every word of the returned frame. A
word of a broadcast that has ended is dropped. FUSE_LINK.FRAMES counts the
broadcasts.

A secondary sends a REQUEST word after every reset and then waits for a
frame. It starts a timer when the request is due and again at every word of
the frame it takes. While it waits, a frame start (re)starts a load:

* an INVALID word applies no repair, sets ``repair_error`` and FUSE_STATUS.
  BOOT_ERR, clears every RA slice and raises ``repair_ready``;
* a START word of zero applies no repair, clears every RA slice and raises
  ``repair_ready``;
* any other START word loads the frame as the boot load of section 21.3
  loads the array, with the multi-tile rules. A valid frame shifts the
  segments, updates every repair register once, clears every RA slice and
  raises ``repair_ready``.

A frame that fails a check (header, record or check word), and a timer that
reaches the no-progress limit, are failed attempts. After a failed attempt
the secondary applies nothing and sends a new REQUEST. After four failed
attempts in a row it applies no repair, sets ``repair_error`` and
FUSE_STATUS.BOOT_ERR, clears every RA slice and raises ``repair_ready``.
Until then ``repair_ready`` stays low. A frame start in the middle of a frame
restarts the load. A secondary that is not waiting forwards every frame word
and does nothing else with it, so a reload of one tile never touches another
tile's repair registers, soft repair or RA state.

24.6 Programming
----------------

FUSE_CMD.PROGRAM is refused on a secondary. On the primary it is refused as
section 21.4 states, where the array counts as holding an image once word 0
read non-blank at the last boot load or a fuse word has been programmed
since. FUSE_TILES names the secondaries that must take part. A programming
on the primary runs in the following steps.

1. Poll. The primary captures its chain, walks it to count its own records
   and sends a POLL word. A secondary that receives the poll is ready when
   no run is in progress, no RA slice allocates, and its fuse controller is
   idle (a frame applied or given up, not locked). A ready secondary
   captures its chain, locks, and walks the chain, keeping it, to count its
   records. Every secondary then inserts a STATUS word and forwards the
   poll. A locked secondary's fuse controller counts as working, so RA_CMD
   is refused there.
2. Checks. When the poll returns, the primary checks that the STATUS words
   came from exactly the tiles of FUSE_TILES in strictly ascending order
   above its own number, that every tile was ready, and that its own count
   and the counts of the status words add up to at most 511 records. A
   failed check ends the programming before any fuse word is written.
3. Own records. The primary programs its own records from word 1 on as
   section 21.4 states, with its own number in the tile field, and then sends
   a COLLECT word.
4. Collection. A locked secondary that receives the collect word walks its
   chain again, inserts each record as two RECORD words (word 0 with its
   own number in the tile field, then word 1), unlocks and forwards the
   collect word. An unlocked secondary inserts an ABORT word and forwards
   the collect word. The primary programs each record word as it arrives at
   the next address, and it acknowledges a word only once it is programmed,
   so its programming pace holds the ring. It takes the RECORD words as word
   0 and word 1 in turn from the COLLECT word on.
5. Close. When the collect word returns and the records counted per tile
   equal the status words, the primary programs the check word and then the
   header with the total count.

Every programming that does not end in success sends a RELEASE word as its
last step, which unlocks every locked secondary. A locked secondary also
unlocks at every frame start. When the output register does not take the
RELEASE word within the no-progress limit, the programming ends without it.
The end of a programming is reported in FUSE_STATUS, with the codes of
PROG_ERR in the following table. When several checks of step 2 fail, the
lowest code is reported.

====  ==========  ==========================================================
Code  Name        Cause
====  ==========  ==========================================================
0     --          no error, or a verify error (VERIFY_ERR)
1     TILES       the status words do not match FUSE_TILES or are not
                  strictly ascending above the primary's number
2     NOT_READY   a secondary was not ready
3     TOO_LARGE   more than 511 records in all
4     ABORT       an ABORT word arrived
5     COUNT       the records of a tile differ from its status word
6     TIMEOUT     no word returned within the no-progress limit
====  ==========  ==========================================================

Codes 4 to 6 also set FUSE_STATUS.LINK_ERR, which a broadcast that starts
afterwards clears again, while PROG_ERR keeps the code until the next
PROGRAM. An ABORT word, a verify error and a RECORD word 0 of a tile whose
status count is used up each end the programming at once, the last with code
5 and before the word is programmed, so no word is written beyond the count
of the status words. After any unsuccessful end the header is unwritten, so
the array reads blank and, when no fuse word was written, a new PROGRAM is
accepted at once. While the primary waits for the poll or the collect word
to return and holds no word, its timer runs, and it restarts when the poll
or collect word is sent and at every word taken. Words that reach the
primary before its poll or collect word has left are dropped.

24.7 Registers
--------------

The repair block (section 7.7) gains the registers in the following table.
On a standalone tile both are refused, as an unmapped offset is. On a
secondary FUSE_TILES can be written and read back but has no effect.

======  ==========  ====  ======  =====  =====================================
Offset  Name        Type  Locked  Reset  Fields
======  ==========  ====  ======  =====  =====================================
0x40    FUSE_TILES  RW    no      0      15:0 secondaries expected by a
                                         programming, bit t for tile t; the
                                         primary's own bit is ignored; a write
                                         while the fuse controller works is
                                         refused
0x44    FUSE_LINK   RO    no      0      see below
======  ==========  ====  ======  =====  =====================================

FUSE_LINK holds the fields in the following table.

=======  ==========  =======================================================
Bits     Field       Meaning
=======  ==========  =======================================================
7:0      FRAMES      primary: broadcasts started; secondary: frame starts
                     taken while waiting; both saturate at 255
10:8     ATTEMPTS    secondary: failed attempts in a row (0 to 4)
16       WAITING     secondary: waiting for a frame
17       LOCKED      secondary: locked by a poll
18       PENDING     primary: a request is pending
=======  ==========  =======================================================

FRAMES and ATTEMPTS keep their values when the wait ends, until the next
reset. The fuse controller of a ring tile works, as FUSE_STATUS.BUSY shows,
in the cases of the following table, and the commands and writes that section
7.7 refuses while it works are refused then.

=========  ================================================================
Role       Work besides boot load and programming
=========  ================================================================
primary    a broadcast from its first word to its end, and a pending
           request while no broadcast runs
secondary  the wait for a frame, the lock, and a POLL word held in its
           link before it is answered
=========  ================================================================

24.8 No-progress limit
----------------------

The no-progress limit is 2^LINK_LIMIT_W cycles of the tile's own clock. A
timer that restarts in cycle c reaches the limit in cycle c + 2^LINK_LIMIT_W.
LINK_LIMIT_W is a parameter of ``smb_top``, 20 in the full tile and the
layout build and 17 in the reduced build, and it can be 5 to 24. The clock
periods of any two tiles on the ring must be within a ratio of R = 4, and a
ring holds at most 16 tiles. The limit is sized above the longest gap that a working ring can
show, in cycles of the slowest clock (P is the primary, N the tiles):

* a word crossing one tile without being used: at most 16 cycles (section
  24.2), so 16 N = 256 cycles around the ring;
* the primary's boot load of a 1,024-word image (section 21.3 with L = 16
  and S = 1,520): at most 32 + 1,024 x 20 + 1,520 + 40 + 16 = 22,088 cycles,
  which a secondary can wait through before the frame start, after a
  broadcast already under way of up to 1,024 x 20 + 256 = 20,736 cycles,
  because the primary reads each word in L + 4 cycles once the previous
  one has left;
* a secondary's chain walk at the poll or collection: S + 4 (NUM_A + NUM_B)
  = 1,680 cycles, for each of up to 15 secondaries, 25,200 cycles;
* the primary's pace in a collection does not count, because its timer runs
  only while it holds no word.

The largest sum is 22,088 + 20,736 + 256 = 43,080 slow cycles, or 172,320
cycles of a tile four times faster, below 2^20 = 1,048,576. A ring of
reduced tiles holds at most 16 x 6 records, so its images hold at most 194
words, and its chains hold 208 bits. The same sum is then 8,534 slow cycles,
or 34,136 fast ones, below 2^17. A secondary that requests while the primary
programs waits for the end of the programming, and can give up when the
programming lasts more than four limits.

24.9 Link unit interface
------------------------

``smb_fuse_link`` holds the synchronizers, the receive register, the output
register, the bypass and the handshake of both sides. The fuse controller
sees it through the ports in the following table.

=============  ===  =====  =================================================
Port           Dir  Width  Description
=============  ===  =====  =================================================
rst_n_pin      in   1      raw ``rst_n``, selects the bypass
bypass_en      in   1      the tile is a secondary
link_en        in   1      the tile is a primary or a secondary
rx_valid       out  1      a received word is held in the receive register
rx_word        out  34     the received word
rx_take        in   1      the fuse controller is done with the word
rx_forward     in   1      with rx_take: load the word into the output
                           register, allowed only with tx_ready
tx_valid       in   1      insert tx_word, allowed only without rx_take
tx_word        in   34     word to insert
tx_ready       out  1      the output register is free
=============  ===  =====  =================================================

A word taken with ``rx_take`` and ``rx_forward`` low is dropped. The link
acknowledges a word after ``rx_take`` and never holds more than one word in
the receive register and one in the output register. With ``link_en`` low
every output of the unit is zero.

25 Timing-margin stress modes
=============================

25.1 Margin pins
----------------

Every instance has a 4-bit margin output among its macro pins
(``m_mem_a_margin`` to ``m_mem_d_margin``) and a matching functional input
(``s_func_a_margin`` to ``s_func_d_margin``). The encoding belongs to the
macro and the block never decodes it. The margin bits pass through the
collar's macro input register like every other functional input, so when
the collar does not own them the pins carry the functional margin input
delayed by one cycle (section 13.1).

A group runs a margin sweep when its GROUP_CFG.MARGIN mask is nonzero. A
collar of such a group owns its margin pins from its entry into test until
it hands the instance back, and changes them only in cycles without an
operation at the macro pins (idle cycles). A group with MARGIN zero never
owns the margin pins. They stay on the functional path in test and out of
it, so every pin and every cycle count of a group without a sweep is that of
the earlier sections, whatever the functional margin input does.

25.2 Registers
--------------

The registers of the sweep are given in the following table.

===========  ================  ====  ======  ======  ============================
Offset       Name              Type  Locked  Reset   Fields
===========  ================  ====  ======  ======  ============================
0x040+4g     GROUP_CFG[g]      RW    yes     0       15:12 MARGIN, the step mask
0x300+4w     MARGIN_FAIL[w]    RO    no      0       w = 0..7, see below
0x410+4s     MARGIN[s]         RW    yes     0       s = A..D, setting of step k
                                                     at 4k+3:4k
0x420        MARGIN_GAP        RW    yes     4       2:0 gap cycles, 1 to 4
===========  ================  ====  ======  ======  ============================

A write to GROUP_CFG that would leave MARGIN nonzero and TRANSPARENT set is
refused, because the restoring writes of a transparent group would run at a
stressed write setting and could corrupt live data. A write to MARGIN_GAP
whose value is 0 or above 4 is refused. MARGIN[s] takes any value.

MARGIN_FAIL[w] holds the four step-fail bits of instances 8w to 8w+7:
bit 4j+k is set when instance 8w+j has a detected fail at step k (section
25.6). Bits of instances that the configuration does not build read zero.
Every step-fail bit is cleared when an invoke is accepted.

25.3 Steps
----------

A group with MARGIN nonzero runs its whole program (spare pass, main pass
and every background) once for every set bit of MARGIN, in ascending bit
order. The run for bit k is step k, and it drives the setting MARGIN[s] bits
4k+3:4k on the margin pins of every member of shape s. A step is one more
loop level, outside the pass and background loops, in every active lane of
the group. Each step starts at instruction 0 of its first pass with
background 0 and the LFSR at its seed, as a pass does (section 10.1). The
lanes keep their own pace, so the lanes of a mixed group switch steps at
different cycles. ECC groups and the two-port program run unchanged inside
each step. A group's done, fail and ROM result are those of all its steps
together.

25.4 Margin changes and gaps
----------------------------

MARGIN_GAP (G below) sets the idle cycles at the macro pins that must
follow every change of the margin pins before the next operation of either
side. The cycle in which the pins first carry a new value counts as the
first of them. A change in cycle x is therefore followed by no operation of
the test or the functional side in cycles x to x+G-1.

Each collar counts the idle cycles at its pins since its own last margin
change, whether its lane issues nothing, is held, is stopped by the log or
waits for release, so a freeze never stops the count and never shortens it.
The lane inserts the gap cycles of an entry and a step switch itself, and a
freeze in a gap only adds idle cycles.

The changes follow the rules in the following table. Cycle numbers are at
the macro pins. The test side follows them exactly when no freeze occurs,
and with at least G idle cycles after each change otherwise.

===========  ================================================================
Event        Rule
===========  ================================================================
entry        the lane's first slot changes the pins to the setting of the
             first step in cycle s-G, and the step's first instruction starts
             in cycle s (section 25.5), so G idle cycles precede it
step switch  the main-pass END of step k is at the pins in cycle x and
             changes them to the setting of the next step; that step's first
             instruction starts in cycle x+G
exit         the main-pass END of the last step is at the pins in cycle e and
             returns the pins to the functional value; the collar takes
             functional requests whose operation reaches the pins in cycle
             e+G or later
abort        the pins return to the functional value in the cycle after
             the collar leaves test, at most 3 cycles after the abort's
             edge; no operation is at the pins in that cycle, and the collar
             takes functional requests whose operation reaches the pins G
             cycles after that change or later
===========  ================================================================

The change at a step switch is tied to the main-pass END, not to the first
idle cycle after the step's last operation, because a lane knows that a
step has ended only when it executes END. The idle cycles of a LOOP, PAUSE
or WAIT at the end of a step come before the change, and those of a PAUSE
or WAIT at the start of the next step come after the gap. A step gap and a
PAUSE at a program boundary therefore add. A user program that starts with
a PAUSE of c cycles has its first operation of every step G+c idle cycles
after the change.

The functional value of an exit or abort is the registered functional
margin input of the change cycle. The collar holds it until it hands the
instance back and from then on follows the registered functional input,
which may change in any cycle, with or without a functional operation.

An abort inside a gap, held or not, follows the abort rule. A held
controller aborts at once (section 11.4), and its collars count their exit
gap while held. The scheduler's done after an abort waits for the exit gap
of every collar, which ends at most 3 + 4 cycles after the abort's edge,
so the limits of section 11.4 are unchanged. A normal group done also waits
for the exit gap of every member collar. It ends in cycle e+G-1 at the
latest, inside the done delay of 8 cycles.

A diagnosis stop, a log credit hold, a hold or a wait inside a gap
freezes the lane's gap slots with the lane. When the freeze ends, the lane
continues with exactly the next slot, and the next operation runs at the
setting of its own step.

``mbist_test_active[i]`` stays high until the collar takes functional
requests again (section 22.8). After an abort of a sweep it falls G-1
cycles after the exit change, in the cycle whose functional request reaches
the pins G cycles after the change.

25.5 Cycle count and bound
--------------------------

Let S be the number of set bits in MARGIN and C the cost of one run of the
lane's program (section 10.3, both passes). The first instruction of the
first step starts in cycle s, G cycles later than it would in a group
without a sweep, because the entry gap comes first. The lane's last
main-pass END is at the pins in cycle

``e = s + S x C + (S - 1) x (G - 1) - 1``

because each step switch adds G-1 cycles to the END that carries the
change. ``mbist_done`` rises in cycle e + 8 for the last group of a run, as
in section 10.3, since the exit gap (G cycles from e) is never longer than
the done delay. A group with several lanes ends at the largest e. A ROM
lane, the two-port program and ECC groups follow the same formula with their
own C.

For example, March C+ on shape C (no spare pass) at 512 words with one
background costs C = 14 x 512 + 1 + 1 = 7,170 cycles. MARGIN 1111 with G 4
gives e = s + 4 x 7,170 + 3 x 3 - 1 = s + 28,688, and done in s + 28,696.

The bound of section 10.4 holds with Cmax = S x C + (S - 1) x (G - 1) and F
counting the instructions of every step. Frozen cycles in a gap count in H.

25.6 Fails, records and step-fail bits
--------------------------------------

The lane tags every operation with its step, the bit index k of the
running step (0 for a group without a sweep), next to the pass and
background index. Every log record and bitmap stream record carries the
step in beat 2 bits 53:52, so a record has 182 bits (section 18.2). A ROM
signature record carries the step whose end compared.

Every detected fail of instance i at step k (a mismatch in the main array or
the spare rows and I/O, or a signature mismatch) sets MARGIN_FAIL bit k of
the instance, besides INST_FAIL or SPARE_FAIL as section 13.3 states. A
group without a sweep sets bit 0 for every fail.

Every fail of every step reaches the instance's RA slice as usual. A weak
cell is a defect to repair, and a spare row or column that fails at any step
is bad and is never allocated. Software clears the RA state (RA_CMD.CLEAR)
after a sweep that was only meant to map margins.

25.7 ROM signature per step
---------------------------

A ROM member of a sweep compares its signature at the end of every step.
The reads at the pins up to the step's main-pass END (cycle x) belong to
that step, and those after it to the next. The MISR is copied to SIG and
compared with EXP_SIG in cycle x + 3, and a mismatch sets INST_FAIL and
step-fail bit k, pulses ``mbist_dyn_fail`` in cycle x + 4 and sends one
signature record with step k, as section 19 states for the group's end. The
MISR then restarts from zero with the first read of the next step. After
the last step SIG holds the last step's signature. An abort skips the
compare of the step it interrupts.

25.8 Reset
----------

A clk-domain reset returns every margin pin to the functional path with the
collar: in reset the pins carry the functional margin input delayed by one
cycle, and ownership, gap counts and step-fail bits are cleared. Functional
requests are dropped until ``repair_ready`` rises, which is far more than 4
cycles after the reset, so a change forced by the reset is followed by the
gap like any other.

25.9 Unit interfaces
--------------------

The lanes of every shape add the signals of the following table to the lane
bus (section 14.2). The markers ride idle slots only, with ``lane_valid``
low, and are gated by the freeze like ``lane_valid``.

================  ====  =====================================================
Signal            Bits  Meaning
================  ====  =====================================================
lane_mgn_set      1     the slot changes the margin pins to ``lane_mgn_value``
                        (entry and step switch); the collar takes ownership
                        with the first one
lane_mgn_exit     1     the slot returns the margin pins to the functional
                        value and starts the exit gap
lane_mgn_value    4     setting of the next step, valid with lane_mgn_set
lane_step         2     step of the slot's operation, for the tag line
================  ====  =====================================================

The scheduler gives each controller the group's MARGIN mask with ``start``.
Each controller reads MARGIN[s] and MARGIN_GAP, and every collar reads
MARGIN_GAP. Each collar returns ``mgn_busy``, high while it owns its margin
pins, and the controllers and the scheduler hold their done while a member
collar's ``mgn_busy`` is high. The step of a signature record comes from the
ROM's MISR with its ``dyn_fail``.
