// ============================================================================
// smb_defs.vh : widths, fields and encodings of Smithers-MBIST
// ============================================================================
`ifndef SMB_DEFS_VH
`define SMB_DEFS_VH

// ----------------------------------------------------------------------------
// Tile organisation
// ----------------------------------------------------------------------------
`define SMB_NUM_SHAPES        4
`define SMB_SHAPE_A           0
`define SMB_SHAPE_B           1
`define SMB_SHAPE_C           2
`define SMB_SHAPE_D           3

`define SMB_NUM_CTRL          4
`define SMB_CTRL_W            2
`define SMB_NUM_GROUPS        16
`define SMB_GROUP_W           4
`define SMB_INST_W            6
`define SMB_WEIGHT_W          8
`define SMB_BUDGET_W          16

// full tile instance counts
`define SMB_FULL_NUM_A        24
`define SMB_FULL_NUM_B        16
`define SMB_FULL_NUM_C        6
`define SMB_FULL_NUM_D        2

// reduced test configuration
`define SMB_RED_NUM_A         4
`define SMB_RED_NUM_B         2
`define SMB_RED_NUM_C         2
`define SMB_RED_NUM_D         2

// ----------------------------------------------------------------------------
// Shape geometry
// ----------------------------------------------------------------------------
// A file list can set the geometry of shapes A and B with +define+. Address,
// macro, RA table and repair segment widths follow from it.

// shape A: 8192 x 72 single-port SRAM
`ifndef SMB_A_DATA_W
`define SMB_A_DATA_W          72
`endif
`ifndef SMB_A_ROW_BITS
`define SMB_A_ROW_BITS        10
`endif
`ifndef SMB_A_COL_BITS
`define SMB_A_COL_BITS        3
`endif
`ifndef SMB_A_IO_IDX_W
`define SMB_A_IO_IDX_W        7
`endif
`define SMB_A_SPARE_IO        2
`define SMB_A_SPARE_ROWS      2
`ifndef SMB_A_ADDR_W
`define SMB_A_ADDR_W          (`SMB_A_ROW_BITS + `SMB_A_COL_BITS)
`endif
`ifndef SMB_A_MACRO_W
`define SMB_A_MACRO_W         (`SMB_A_DATA_W + `SMB_A_SPARE_IO)
`endif

// shape B: 2048 x 144 single-port SRAM
`ifndef SMB_B_DATA_W
`define SMB_B_DATA_W          144
`endif
`ifndef SMB_B_ROW_BITS
`define SMB_B_ROW_BITS        9
`endif
`ifndef SMB_B_COL_BITS
`define SMB_B_COL_BITS        2
`endif
`ifndef SMB_B_IO_IDX_W
`define SMB_B_IO_IDX_W        8
`endif
`define SMB_B_SPARE_IO        2
`define SMB_B_SPARE_ROWS      1
`ifndef SMB_B_ADDR_W
`define SMB_B_ADDR_W          (`SMB_B_ROW_BITS + `SMB_B_COL_BITS)
`endif
`ifndef SMB_B_MACRO_W
`define SMB_B_MACRO_W         (`SMB_B_DATA_W + `SMB_B_SPARE_IO)
`endif

// shape C: 512 x 128 two-port register file
`define SMB_C_DATA_W          128
`define SMB_C_ADDR_W          9
`define SMB_C_ROW_BITS        7
`define SMB_C_COL_BITS        2

// shape D: 4096 x 64 ROM
`define SMB_D_DATA_W          64
`define SMB_D_ADDR_W          12
`define SMB_D_ROW_BITS        9
`define SMB_D_COL_BITS        3

// Ports and buses of a shape keep one instance slot when the shape has no
// instance, so that no range turns negative.
`define SMB_SLOTS(n)          (((n) > 0) ? (n) : 1)

// widest lane address
`define SMB_ADDR_MAX_W        13

// ----------------------------------------------------------------------------
// Lane bus
// ----------------------------------------------------------------------------
// data code: value = (lfsr_sel & lfsr[b % 32]) ^ (b[0] ? x_odd : x_even)
`define SMB_LFSR_W            32
`define SMB_LFSR_TAPS         32'h0040_0007
`define SMB_LFSR_ZERO_SEED    32'h0000_0001

// ----------------------------------------------------------------------------
// Programs
// ----------------------------------------------------------------------------
`define SMB_PROG_W            2
`define SMB_PROG_MARCH_CP     2'd0
`define SMB_PROG_ROM_READ     2'd1
`define SMB_PROG_USER         2'd2
`define SMB_PROG_TWO_PORT     2'd3

// ----------------------------------------------------------------------------
// Microcode instruction
// ----------------------------------------------------------------------------
`define SMB_UC_DEPTH          64
`define SMB_UC_ADDR_W         6
`define SMB_UC_W              32

`define SMB_UC_KIND_HI        31
`define SMB_UC_KIND_LO        29
`define SMB_UC_MARK           28
`define SMB_UC_ORDER_HI       27
`define SMB_UC_ORDER_LO       26
`define SMB_UC_DIR            25
`define SMB_UC_NOPS_HI        24
`define SMB_UC_NOPS_LO        22
`define SMB_UC_CONC           21
`define SMB_UC_CPOL           20
`define SMB_UC_OPS_HI         15
`define SMB_UC_OPS_LO         0
`define SMB_UC_PAUSE_HI       23
`define SMB_UC_PAUSE_LO       0

`define SMB_KIND_W            3
`define SMB_KIND_ELEM         3'd0
`define SMB_KIND_LOOP         3'd1
`define SMB_KIND_PAUSE        3'd2
`define SMB_KIND_WAIT         3'd3
`define SMB_KIND_END          3'd4

`define SMB_ORDER_W           2
`define SMB_ORDER_COL_FAST    2'd0
`define SMB_ORDER_ROW_FAST    2'd1
`define SMB_ORDER_ADDR_COMP   2'd2

`define SMB_DIR_UP            1'b0
`define SMB_DIR_DOWN          1'b1

// op k of an element sits at [2k+1:2k]
`define SMB_OP_WRITE_BIT      0
`define SMB_OP_INVERT_BIT     1
`define SMB_MAX_OPS           8
`define SMB_OP_IDX_W          3

// ----------------------------------------------------------------------------
// Backgrounds
// ----------------------------------------------------------------------------
`define SMB_MAX_BG            8
`define SMB_BG_IDX_W          3
`define SMB_BG_KIND_W         3
`define SMB_BG_SOLID          3'd0
`define SMB_BG_CHECKER        3'd1
`define SMB_BG_ROW_STRIPE     3'd2
`define SMB_BG_COL_STRIPE     3'd3
`define SMB_BG_LFSR           3'd4

// ----------------------------------------------------------------------------
// Passes
// ----------------------------------------------------------------------------
`define SMB_PASS_SPARE        1'b0
`define SMB_PASS_MAIN         1'b1

// ----------------------------------------------------------------------------
// Timing constants of the specification
// ----------------------------------------------------------------------------
// mbist_done rises this many cycles after the end cycle of the slowest lane
`define SMB_DONE_DELAY        8
// dyn_fail follows the read at the macro pins by this many cycles
`define SMB_FAIL_DELAY        3
// lanes_end follows the end cycle at the pins by this many cycles
`define SMB_LANES_END_DELAY   3
// a user program runs without fetch stalls when every two consecutive
// executed instructions together last at least this many cycles
`define SMB_FETCH_WINDOW      8
// worst-case fetch stall of one user instruction
`define SMB_FETCH_STALL_MAX   8
// release to first operation after a wait, upper bound
`define SMB_RELEASE_MAX       8
// abort to done, upper bound
`define SMB_ABORT_MAX         16
// invoke to start of a group that can start at once, beyond the weight scan
`define SMB_START_MAX         16

// ----------------------------------------------------------------------------
// Log record (bitmap stream beats)
// ----------------------------------------------------------------------------
`define SMB_FAIL_VEC_W        146
`define SMB_BITMAP_W          64
`define SMB_BITMAP_BEATS      3
`define SMB_LOG_DEPTH         32
`define SMB_LOG_COUNT_W       6
`define SMB_OVERFLOW_W        32
`define SMB_STOP_COUNT_W      16
// record to log, upper bound from the dyn_fail pulse
`define SMB_LOG_LATENCY_MAX   8

// record fields in beat 0
`define SMB_REC_INST_LO       0
`define SMB_REC_INST_HI       5
`define SMB_REC_CTRL_LO       6
`define SMB_REC_CTRL_HI       7
`define SMB_REC_PASS          8
`define SMB_REC_BG_LO         9
`define SMB_REC_BG_HI         11
`define SMB_REC_INSTR_LO      12
`define SMB_REC_INSTR_HI      17
`define SMB_REC_OP_LO         18
`define SMB_REC_OP_HI         20
`define SMB_REC_ADDR_LO       21
`define SMB_REC_ADDR_HI       33
`define SMB_REC_BITS0_LO      34
`define SMB_REC_BITS0_W       30

// record field in beat 2, bit index in the 192-bit record
`define SMB_REC_STEP_LO       180
`define SMB_REC_STEP_HI       181

// ----------------------------------------------------------------------------
// Timing-margin sweep
// ----------------------------------------------------------------------------
`define SMB_MARGIN_W          4
`define SMB_MARGIN_STEPS      4
`define SMB_STEP_W            2
`define SMB_MARGIN_TABLE_W    (`SMB_MARGIN_STEPS * `SMB_MARGIN_W)
`define SMB_MGN_GAP_W         3
`define SMB_MGN_GAP_MIN       3'd1
`define SMB_MGN_GAP_MAX       3'd4
`define SMB_MGN_GAP_RESET     3'd4

// ----------------------------------------------------------------------------
// ROM signature
// ----------------------------------------------------------------------------
`define SMB_MISR_W            64
`define SMB_MISR_POLY         64'h0000_0000_0000_001b
// fixed tag of a signature record
`define SMB_SIG_TAG_INSTR     6'd63
`define SMB_SIG_TAG_OP        3'd7
`define SMB_SIG_TAG_ADDR      12'hfff

// ----------------------------------------------------------------------------
// ECC code words
// ----------------------------------------------------------------------------
// A data width of 72 holds one (72,64) code word and 144 holds two, check
// bits in the top eight bits of each. Any other width has none.
`define SMB_ECC_WORD_W        72
`define SMB_ECC_DATA_BITS     64
`define SMB_ECC_CHECK_W       8
`define SMB_ECC_MAX_WORDS     2
`define SMB_ECC_WORDS(w)      (((w) == 72) ? 1 : (((w) == 144) ? 2 : 0))
`define SMB_ECC_CLASS_W       2
`define SMB_ECC_CLEAN         2'd0
`define SMB_ECC_CORRECTABLE   2'd1
`define SMB_ECC_UNCORRECTABLE 2'd2
`define SMB_ECC_COUNT_W       16
`define SMB_ECC_TOL_ENTRIES   4
`define SMB_ECC_TOL_COUNT_W   3
`define SMB_ECC_BIT_IDX_W     7
// ----------------------------------------------------------------------------
// Redundancy analysis
// ----------------------------------------------------------------------------
// fail table cells, 2 x R x C + C
`ifndef SMB_A_RA_CELLS
`define SMB_A_RA_CELLS        (2 * `SMB_A_SPARE_ROWS * `SMB_A_SPARE_IO + `SMB_A_SPARE_IO)
`endif
`ifndef SMB_B_RA_CELLS
`define SMB_B_RA_CELLS        (2 * `SMB_B_SPARE_ROWS * `SMB_B_SPARE_IO + `SMB_B_SPARE_IO)
`endif
// lanes_end to final result, upper bound
`define SMB_RA_FINAL_MAX      96

// ----------------------------------------------------------------------------
// Repair chain and fuse image
// ----------------------------------------------------------------------------
// segment width: row enables, rows, column enables, column I/O indices
`ifndef SMB_A_SEG_W
`define SMB_A_SEG_W           (`SMB_A_SPARE_ROWS * (1 + `SMB_A_ROW_BITS) + \
                               `SMB_A_SPARE_IO * (1 + `SMB_A_IO_IDX_W))
`endif
`ifndef SMB_B_SEG_W
`define SMB_B_SEG_W           (`SMB_B_SPARE_ROWS * (1 + `SMB_B_ROW_BITS) + \
                               `SMB_B_SPARE_IO * (1 + `SMB_B_IO_IDX_W))
`endif
`define SMB_FUSE_ADDR_W       10
`define SMB_FUSE_DATA_W       32
`define SMB_FUSE_MAGIC        16'h5342
`define SMB_FUSE_CHECK_SEED   32'h5a5a_5a5a
`define SMB_FUSE_READ_TIMEOUT 64
`define SMB_FUSE_PULSE_W      16
`define SMB_FUSE_RETRY_W      4

// record word 0
`define SMB_FREC_INST_LO      0
`define SMB_FREC_INST_HI      5
`define SMB_FREC_ROW_EN_LO    6
`define SMB_FREC_ROW_EN_HI    7
`define SMB_FREC_COL_EN_LO    8
`define SMB_FREC_COL_EN_HI    9
`define SMB_FREC_COL0_LO      10
`define SMB_FREC_COL1_LO      18
`define SMB_FREC_COL_W        8
// record word 1
`define SMB_FREC_ROW0_LO      0
`define SMB_FREC_ROW1_LO      16
`define SMB_FREC_ROW_W        10
// multi-tile image fields
`define SMB_FREC_TILE_LO      26
`define SMB_FREC_TILE_HI      29
`define SMB_FHDR_COUNT_W      9
`define SMB_FUSE_MAX_RECORDS  511
`define SMB_FUSE_WORDS_W      11

// ----------------------------------------------------------------------------
// Fuse link
// ----------------------------------------------------------------------------
`define SMB_TILE_W            4
`define SMB_ROLE_W            2
`define SMB_ROLE_STANDALONE   2'd0
`define SMB_ROLE_PRIMARY      2'd1
`define SMB_ROLE_SECONDARY    2'd2
`define SMB_LINK_W            34
`define SMB_LINK_KIND_LO      32
`define SMB_LINK_KIND_HI      33
`define SMB_LINK_FRAME        2'd0
`define SMB_LINK_START        2'd1
`define SMB_LINK_CTRL         2'd2
`define SMB_LINK_RECORD       2'd3
// control word fields
`define SMB_LCTL_OP_LO        28
`define SMB_LCTL_OP_HI        31
`define SMB_LCTL_TILE_LO      24
`define SMB_LCTL_TILE_HI      27
`define SMB_LCTL_READY        23
`define SMB_LCTL_COUNT_LO     0
`define SMB_LCTL_COUNT_HI     8
// control opcodes
`define SMB_LOP_REQUEST       4'd1
`define SMB_LOP_INVALID       4'd2
`define SMB_LOP_POLL          4'd3
`define SMB_LOP_STATUS        4'd4
`define SMB_LOP_COLLECT       4'd5
`define SMB_LOP_ABORT         4'd6
`define SMB_LOP_RELEASE       4'd7
// failed attempts before a secondary gives up
`define SMB_LINK_ATTEMPTS     4
`define SMB_LINK_LIMIT_W_TILE 20
// programming end codes
`define SMB_PERR_W            3
`define SMB_PERR_NONE         3'd0
`define SMB_PERR_TILES        3'd1
`define SMB_PERR_NOT_READY    3'd2
`define SMB_PERR_TOO_LARGE    3'd3
`define SMB_PERR_ABORT        3'd4
`define SMB_PERR_COUNT        3'd5
`define SMB_PERR_TIMEOUT      3'd6

// ----------------------------------------------------------------------------
// Scan isolation modes
// ----------------------------------------------------------------------------
`define SMB_ISO_BLACK_BOX     2'd0
`define SMB_ISO_TRANSPARENT   2'd1
`define SMB_ISO_FAKE_WORD     2'd2

// ----------------------------------------------------------------------------
// TAP
// ----------------------------------------------------------------------------
`define SMB_IR_W              5
`define SMB_IR_IDCODE         5'h01
`define SMB_IR_MBIST_ACCESS   5'h08
`define SMB_IR_MBIST_STATUS   5'h09
`define SMB_IR_BYPASS         5'h1f
`define SMB_TAP_REQ_W         50
`define SMB_TAP_RSP_W         50
`define SMB_TAP_ST_IDLE       3'd0
`define SMB_TAP_ST_DONE       3'd1
`define SMB_TAP_ST_BUSY       3'd2
`define SMB_TAP_ST_REFUSED    3'd3
`define SMB_TAP_ST_OVERRUN    3'd4
`define SMB_IDCODE_DEFAULT    32'h1534_d0a3
// Run-Test/Idle TCK cycles for a response at the next capture at 100 MHz
`define SMB_TAP_RTI_MIN       8

`endif
