// ============================================================================
// smb_regs.vh : register offsets and fields of Smithers-MBIST
// ============================================================================
`ifndef SMB_REGS_VH
`define SMB_REGS_VH

`define SMB_PADDR_W              16

// ----------------------------------------------------------------------------
// Global registers
// ----------------------------------------------------------------------------
`define SMB_REG_ID               16'h0000
`define SMB_REG_CMD              16'h0004
`define SMB_REG_HOLD             16'h0008
`define SMB_REG_STATUS           16'h000c
`define SMB_REG_BUDGET           16'h0010
`define SMB_REG_ACTIVE_WEIGHT    16'h0014
`define SMB_REG_GROUP_ENABLE     16'h0018
`define SMB_REG_GROUP_DONE       16'h001c
`define SMB_REG_GROUP_FAIL       16'h0020
`define SMB_REG_GROUP_ERROR      16'h0024
`define SMB_REG_GROUP_ABORTED    16'h0028
`define SMB_REG_GROUP_STARTED    16'h002c
`define SMB_REG_INST_FAIL_LO     16'h0030
`define SMB_REG_INST_FAIL_HI     16'h0034
`define SMB_REG_SPARE_FAIL_LO    16'h0038
`define SMB_REG_SPARE_FAIL_HI    16'h003c
`define SMB_REG_GROUP_CFG        16'h0040
`define SMB_REG_INST_CFG         16'h0080
`define SMB_REG_CTRL_BASE        16'h0200
`define SMB_REG_CTRL_STRIDE      16'h0040
`define SMB_REG_TOPO_BASE        16'h0400
`define SMB_REG_TOPO_STRIDE      16'h0004
`define SMB_REG_MARGIN_FAIL      16'h0300
`define SMB_REG_MARGIN_FAIL_N    8
`define SMB_REG_MARGIN_BASE      16'h0410
`define SMB_REG_MARGIN_STRIDE    16'h0004
`define SMB_REG_MARGIN_GAP       16'h0420
`define SMB_REG_ECC_BASE         16'h0500
`define SMB_REG_ECC_STRIDE       16'h0010
`define SMB_REG_LOG_BASE         16'h0800
`define SMB_REG_REPAIR_BASE      16'h0a00
`define SMB_REG_ROM_BASE         16'h0c00
`define SMB_REG_UCODE_BASE       16'h1000

// register blocks behind the CSR block port, 512 bytes each except the ECC
// block, which spans 0x500 to the log block
`define SMB_NUM_BLK              4
`define SMB_BLK_LOG              0
`define SMB_BLK_REPAIR           1
`define SMB_BLK_ROM              2
`define SMB_BLK_ECC              3
`define SMB_BLK_ADDR_W           7
`define SMB_REG_UCODE_STRIDE     16'h0100

`define SMB_ID_VALUE             32'h534d_4201

// CMD fields (write-only pulses)
`define SMB_CMD_INVOKE           0
`define SMB_CMD_ABORT            1
`define SMB_CMD_RELEASE_LO       8
`define SMB_CMD_RELEASE_HI       11
`define SMB_CMD_RESUME_LO        12
`define SMB_CMD_RESUME_HI        15

// STATUS fields
`define SMB_ST_BUSY              0
`define SMB_ST_DONE              1
`define SMB_ST_FAIL              2
`define SMB_ST_ABORTED           3
`define SMB_ST_ERROR             4
`define SMB_ST_INVOKE_PENDING    5
`define SMB_ST_REPAIR_READY      6
`define SMB_ST_REPAIR_ERROR      7
`define SMB_ST_SPARE_FAIL        8
`define SMB_ST_PAUSED_LO         12
`define SMB_ST_PAUSED_HI         15
`define SMB_ST_CTRL_BUSY_LO      16
`define SMB_ST_CTRL_BUSY_HI      19

// GROUP_CFG[g] at GROUP_CFG + 4g
`define SMB_GCFG_CTRL_LO         0
`define SMB_GCFG_CTRL_HI         1
`define SMB_GCFG_PROG_LO         4
`define SMB_GCFG_PROG_HI         5
`define SMB_GCFG_TP              8
`define SMB_GCFG_ECC             9
`define SMB_GCFG_ECC_CORR        10
`define SMB_GCFG_MARGIN_LO       12
`define SMB_GCFG_MARGIN_HI       15

// ECC block, four words per instance of shape A or B
`define SMB_ECC_REG_COUNT        2'd0
`define SMB_ECC_REG_CAPTURE      2'd1
`define SMB_ECC_REG_SYNDROME     2'd2
`define SMB_ECC_REG_TOLERATED    2'd3
`define SMB_ECC_BLK_ADDR_W       8
`define SMB_ECC_REG_W            2
`define SMB_ECC_TOL_LO           0
`define SMB_ECC_TOL_HI           2

// ECC_COUNT and ECC_CAPTURE fields
`define SMB_ECC_CORR_LO          0
`define SMB_ECC_CORR_HI          15
`define SMB_ECC_UNCORR_LO        16
`define SMB_ECC_UNCORR_HI        31
`define SMB_ECC_CAPT_ADDR_LO     0
`define SMB_ECC_CAPT_ADDR_HI     12
`define SMB_ECC_CAPT_PASS        13
`define SMB_ECC_CAPT_CLASS0_LO   16
`define SMB_ECC_CAPT_CLASS1_LO   18
`define SMB_ECC_SYN0_LO          0
`define SMB_ECC_SYN1_LO          8
`define SMB_ECC_CAPT_VALID       31

// INST_CFG[i] at INST_CFG + 4i
`define SMB_ICFG_EN              0
`define SMB_ICFG_GROUP_LO        4
`define SMB_ICFG_GROUP_HI        7
`define SMB_ICFG_WEIGHT_LO       8
`define SMB_ICFG_WEIGHT_HI       15

// ----------------------------------------------------------------------------
// Controller block c at CTRL_BASE + c * CTRL_STRIDE
// ----------------------------------------------------------------------------
`define SMB_CREG_BG_COUNT        16'h0000
`define SMB_CREG_LFSR_SEED       16'h0004
`define SMB_CREG_BG_LIST         16'h0008
`define SMB_CREG_STATUS          16'h000c

// controller STATUS fields
`define SMB_CST_LANE_ACTIVE_LO   0
`define SMB_CST_LANE_ACTIVE_HI   3
`define SMB_CST_LANE_DONE_LO     4
`define SMB_CST_LANE_DONE_HI     7
`define SMB_CST_BUSY             8
`define SMB_CST_PAUSED           9
`define SMB_CST_FROZEN           10
`define SMB_CST_GROUP_LO         12
`define SMB_CST_GROUP_HI         15

// ----------------------------------------------------------------------------
// Topology table entry of shape s at TOPO_BASE + 4s
// ----------------------------------------------------------------------------
`define SMB_TOPO_ROW_BITS_LO     0
`define SMB_TOPO_ROW_BITS_HI     3
`define SMB_TOPO_COL_BITS_LO     4
`define SMB_TOPO_COL_BITS_HI     7
`define SMB_TOPO_TWIST           8
`define SMB_TOPO_MIRROR          9
`define SMB_TOPO_SCR_ROW         10
`define SMB_TOPO_SCR_COL         11

// ----------------------------------------------------------------------------
// Log block at LOG_BASE
// ----------------------------------------------------------------------------
`define SMB_LREG_MODE            16'h0000
`define SMB_LREG_DIAG_INST       16'h0004
`define SMB_LREG_STOP_COUNT      16'h0008
`define SMB_LREG_STATUS          16'h000c
`define SMB_LREG_OVERFLOW        16'h0010
`define SMB_LREG_CMD             16'h0014
`define SMB_LREG_ENTRY0          16'h0020
`define SMB_LREG_ENTRY5          16'h0034

`define SMB_LOG_MODE_COUNT       2'd0
`define SMB_LOG_MODE_STOP        2'd1
`define SMB_LOG_MODE_STREAM      2'd2

// LOG_STATUS fields
`define SMB_LST_COUNT_LO         0
`define SMB_LST_COUNT_HI         5
`define SMB_LST_EMPTY            8
`define SMB_LST_FULL             9
`define SMB_LST_OVF_SAT          10
`define SMB_LST_STOPPED_LO       12
`define SMB_LST_STOPPED_HI       15
`define SMB_LST_HOLD_LO          16
`define SMB_LST_HOLD_HI          19

// LOG_CMD fields
`define SMB_LCMD_POP             0
`define SMB_LCMD_CLEAR           1

// ----------------------------------------------------------------------------
// Repair block at REPAIR_BASE
// ----------------------------------------------------------------------------
`define SMB_RREG_RA_CMD          16'h0000
`define SMB_RREG_RA_REPAIRED_LO  16'h0004
`define SMB_RREG_RA_REPAIRED_HI  16'h0008
`define SMB_RREG_RA_UNREP_LO     16'h000c
`define SMB_RREG_RA_UNREP_HI     16'h0010
`define SMB_RREG_RA_SEL          16'h0014
`define SMB_RREG_RA_RESULT       16'h0018
`define SMB_RREG_RA_ROWS         16'h001c
`define SMB_RREG_RA_COLS         16'h0020
`define SMB_RREG_FUSE_CMD        16'h0030
`define SMB_RREG_FUSE_STATUS     16'h0034
`define SMB_RREG_FUSE_PULSE      16'h0038
`define SMB_RREG_FUSE_RETRY      16'h003c
`define SMB_RREG_FUSE_TILES      16'h0040
`define SMB_RREG_FUSE_LINK       16'h0044

// RA_CMD and FUSE_CMD fields
`define SMB_RACMD_CLEAR          0
`define SMB_RACMD_APPLY          1
`define SMB_FCMD_PROGRAM         0

// RA_RESULT fields
`define SMB_RAR_STATE_LO         0
`define SMB_RAR_STATE_HI         1
`define SMB_RAR_BUSY             4
`define SMB_RAR_ROW_EN_LO        8
`define SMB_RAR_ROW_EN_HI        9
`define SMB_RAR_COL_EN_LO        12
`define SMB_RAR_COL_EN_HI        13
`define SMB_RAR_ROW_BAD_LO       16
`define SMB_RAR_ROW_BAD_HI       17
`define SMB_RAR_COL_BAD_LO       20
`define SMB_RAR_COL_BAD_HI       21
`define SMB_RAR_ROW_USED_LO      24
`define SMB_RAR_ROW_USED_HI      25
`define SMB_RAR_COL_USED_LO      28
`define SMB_RAR_COL_USED_HI      29

`define SMB_RA_CLEAN             2'd0
`define SMB_RA_REPAIRED          2'd1
`define SMB_RA_UNREPAIRABLE      2'd2
`define SMB_RA_INCOMPLETE        2'd3

// FUSE_STATUS fields
`define SMB_FST_BUSY             0
`define SMB_FST_IMAGE            1
`define SMB_FST_BOOT_ERR         2
`define SMB_FST_LINK_ERR         3
`define SMB_FST_PROG_DONE        8
`define SMB_FST_VERIFY_ERR       9
`define SMB_FST_PROG_ERR_LO      10
`define SMB_FST_PROG_ERR_HI      12
`define SMB_FST_WORDS_HI_LO      13
`define SMB_FST_WORDS_HI_HI      15
`define SMB_FST_WORDS_LO         16
`define SMB_FST_WORDS_HI         23
`define SMB_FST_RECORDS_LO       24
`define SMB_FST_RECORDS_HI       31

// FUSE_LINK fields
`define SMB_FLK_FRAMES_LO        0
`define SMB_FLK_FRAMES_HI        7
`define SMB_FLK_ATTEMPTS_LO      8
`define SMB_FLK_ATTEMPTS_HI      10
`define SMB_FLK_WAITING          16
`define SMB_FLK_LOCKED           17
`define SMB_FLK_PENDING          18

`define SMB_FUSE_PULSE_RESET     16'h0100
`define SMB_FUSE_RETRY_RESET     4'd2

// ----------------------------------------------------------------------------
// ROM signature block at ROM_BASE, one stride per ROM instance
// ----------------------------------------------------------------------------
`define SMB_MREG_EXP_SIG_LO      16'h0000
`define SMB_MREG_EXP_SIG_HI      16'h0004
`define SMB_MREG_SIG_LO          16'h0008
`define SMB_MREG_SIG_HI          16'h000c
`define SMB_MREG_STRIDE          16'h0010

`endif
