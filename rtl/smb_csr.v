// ============================================================================
// smb_csr.v : register file behind the command port
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_csr #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input wire clk,
    input wire rst_n,

    // command port
    input  wire                    s_cmd_valid,
    output wire                    s_cmd_ready,
    input  wire                    s_cmd_write,
    // address bits 1:0 are ignored, every register is a whole word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SMB_PADDR_W-1:0] s_cmd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            31:0] s_cmd_wdata,
    input  wire [             3:0] s_cmd_wstrb,
    output wire                    s_cmd_rvalid,
    output wire [            31:0] s_cmd_rdata,
    output wire                    s_cmd_rerr,

    input wire run_lock,

    // configuration
    output wire [                          `SMB_BUDGET_W-1:0] cfg_budget,
    output wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_enable,
    output wire [            `SMB_NUM_GROUPS*`SMB_CTRL_W-1:0] cfg_group_ctrl,
    output wire [            `SMB_NUM_GROUPS*`SMB_PROG_W-1:0] cfg_group_prog,
    output wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_tp,
    output wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc,
    output wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc_corr,
    output wire [      `SMB_NUM_GROUPS*`SMB_MARGIN_STEPS-1:0] cfg_group_margin,
    output wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    output wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    output wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,
    output wire [                             NUM_CTRL*4-1:0] cfg_bg_count,
    output wire [                            NUM_CTRL*32-1:0] cfg_bg_list,
    output wire [                   NUM_CTRL*`SMB_LFSR_W-1:0] cfg_lfsr_seed,
    output wire [                     `SMB_NUM_SHAPES*12-1:0] cfg_topo,
    output wire [                               NUM_CTRL-1:0] cfg_sw_hold,
    output wire [    `SMB_NUM_SHAPES*`SMB_MARGIN_TABLE_W-1:0] cfg_margin,
    output wire [                         `SMB_MGN_GAP_W-1:0] cfg_margin_gap,

    // command pulses
    output wire                cmd_invoke,
    output wire                cmd_abort,
    output wire [NUM_CTRL-1:0] cmd_release,
    output wire [NUM_CTRL-1:0] cmd_resume,

    // register blocks of the log, repair, ROM signature and ECC units
    output wire [       `SMB_NUM_BLK-1:0] blk_req,
    output wire                           blk_write,
    output wire [`SMB_ECC_BLK_ADDR_W-1:0] blk_addr,
    output wire [                   31:0] blk_wdata,
    output wire [                    3:0] blk_wstrb,
    output wire                           blk_lock,
    input  wire [       `SMB_NUM_BLK-1:0] blk_err,
    input  wire [    `SMB_NUM_BLK*32-1:0] blk_rdata,

    // microcode stores
    output wire [          NUM_CTRL-1:0] ucode_wr_en,
    output wire [    `SMB_UC_ADDR_W-1:0] ucode_wr_addr,
    output wire [         `SMB_UC_W-1:0] ucode_wr_data,
    output wire [          NUM_CTRL-1:0] ucode_rd_en,
    output wire [    `SMB_UC_ADDR_W-1:0] ucode_rd_addr,
    input  wire [NUM_CTRL*`SMB_UC_W-1:0] ucode_rd_data,

    // status
    input wire                               st_busy,
    input wire                               st_done,
    input wire                               st_fail,
    input wire                               st_aborted,
    input wire                               st_error,
    input wire                               st_invoke_pending,
    input wire                               st_repair_ready,
    input wire                               st_repair_error,
    input wire                               st_spare_fail,
    input wire [               NUM_CTRL-1:0] st_paused,
    input wire [               NUM_CTRL-1:0] st_waiting,
    input wire [               NUM_CTRL-1:0] st_stopped,
    input wire [               NUM_CTRL-1:0] st_ctrl_busy,
    input wire [          `SMB_BUDGET_W-1:0] st_active_weight,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_done,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_fail,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_error,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_aborted,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_started,
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] st_inst_fail,
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] st_inst_spare_fail,
    input wire [            NUM_CTRL*16-1:0] st_ctrl_status,
    // step-fail bits, instance i at 4i+3:4i
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_MARGIN_STEPS-1:0] st_margin_fail
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI         = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NUM_GROUPS = `SMB_NUM_GROUPS;
  localparam NUM_SHAPES = `SMB_NUM_SHAPES;
  localparam CTRL_W     = `SMB_CTRL_W;
  localparam SHAPE_W    = $clog2(NUM_SHAPES);
  localparam INST_IDX_W = `SMB_INST_W;
  localparam LFSR_W     = `SMB_LFSR_W;
  localparam WORD_W     = 32;
  localparam STRB_W     = WORD_W / 8;
  localparam FAIL_W     = 2 * WORD_W;
  localparam TOPO_W     = `SMB_TOPO_SCR_COL + 1;
  localparam ROW_BITS_W = `SMB_TOPO_ROW_BITS_HI - `SMB_TOPO_ROW_BITS_LO + 1;
  localparam COL_BITS_W = `SMB_TOPO_COL_BITS_HI - `SMB_TOPO_COL_BITS_LO + 1;
  localparam BG_COUNT_W = 4;
  localparam BG_SLOT_W  = 4;
  localparam BG_LIST_W  = `SMB_MAX_BG * BG_SLOT_W;
  localparam CST_W      = `SMB_CST_GROUP_HI + 1;
  localparam STEPS      = `SMB_MARGIN_STEPS;

  // ==========================================================================
  // Address map
  // ==========================================================================
  // Bit positions are byte address bits. A region is hit when the address
  // bits from its span upwards equal those of its base.
  localparam ADDR_W      = `SMB_PADDR_W;
  localparam WORD_LO     = 2;
  localparam G_IDX_W     = 4;
  localparam CREG_W      = 2;
  localparam CTRL_LO     = $clog2(`SMB_REG_CTRL_STRIDE);
  localparam UC_CTRL_LO  = $clog2(`SMB_REG_UCODE_STRIDE);
  localparam GLOBAL_SPAN = WORD_LO + G_IDX_W;
  localparam CTRL_SPAN   = CTRL_LO + CTRL_W;
  localparam TOPO_SPAN   = WORD_LO + SHAPE_W;
  localparam UCODE_SPAN  = UC_CTRL_LO + CTRL_W;
  localparam BLK_SPAN    = WORD_LO + `SMB_BLK_ADDR_W;
  localparam ECC_ADDR_W  = `SMB_ECC_BLK_ADDR_W;
  localparam NUM_BLK     = `SMB_NUM_BLK;

  localparam [ADDR_W-1:0] GLOBAL_BASE = `SMB_REG_ID;
  localparam [ADDR_W-1:0] GCFG_BASE   = `SMB_REG_GROUP_CFG;
  localparam [ADDR_W-1:0] ICFG_BASE   = `SMB_REG_INST_CFG;
  localparam [ADDR_W-1:0] CTRL_BASE   = `SMB_REG_CTRL_BASE;
  localparam [ADDR_W-1:0] TOPO_BASE   = `SMB_REG_TOPO_BASE;
  localparam [ADDR_W-1:0] UCODE_BASE  = `SMB_REG_UCODE_BASE;
  localparam [ADDR_W-1:0] LOG_BASE    = `SMB_REG_LOG_BASE;
  localparam [ADDR_W-1:0] REPAIR_BASE = `SMB_REG_REPAIR_BASE;
  localparam [ADDR_W-1:0] ROM_BASE    = `SMB_REG_ROM_BASE;
  localparam [ADDR_W-1:0] ECC_BASE    = `SMB_REG_ECC_BASE;

  // ECC block words, from its base up to the log block
  localparam [ADDR_W-1:WORD_LO] ECC_FIRST = ECC_BASE[ADDR_W-1:WORD_LO];
  localparam [ADDR_W-1:WORD_LO] ECC_END   = LOG_BASE[ADDR_W-1:WORD_LO];

  // INST_CFG word range, one word per instance
  localparam [ADDR_W-1:WORD_LO] ICFG_COUNT = NI[ADDR_W-WORD_LO-1:0];
  localparam [ADDR_W-1:WORD_LO] ICFG_FIRST = ICFG_BASE[ADDR_W-1:WORD_LO];
  localparam [ADDR_W-1:WORD_LO] ICFG_LAST  = ICFG_FIRST + ICFG_COUNT - 1'b1;

  // global register index
  localparam [G_IDX_W-1:0] G_ID            = 4'd0;
  localparam [G_IDX_W-1:0] G_CMD           = 4'd1;
  localparam [G_IDX_W-1:0] G_HOLD          = 4'd2;
  localparam [G_IDX_W-1:0] G_STATUS        = 4'd3;
  localparam [G_IDX_W-1:0] G_BUDGET        = 4'd4;
  localparam [G_IDX_W-1:0] G_ACTIVE_WEIGHT = 4'd5;
  localparam [G_IDX_W-1:0] G_GROUP_ENABLE  = 4'd6;
  localparam [G_IDX_W-1:0] G_GROUP_DONE    = 4'd7;
  localparam [G_IDX_W-1:0] G_GROUP_FAIL    = 4'd8;
  localparam [G_IDX_W-1:0] G_GROUP_ERROR   = 4'd9;
  localparam [G_IDX_W-1:0] G_GROUP_ABORTED = 4'd10;
  localparam [G_IDX_W-1:0] G_GROUP_STARTED = 4'd11;
  localparam [G_IDX_W-1:0] G_INST_FAIL_LO  = 4'd12;
  localparam [G_IDX_W-1:0] G_INST_FAIL_HI  = 4'd13;
  localparam [G_IDX_W-1:0] G_SPARE_FAIL_LO = 4'd14;
  localparam [G_IDX_W-1:0] G_SPARE_FAIL_HI = 4'd15;

  // controller block register index
  localparam [CREG_W-1:0] C_BG_COUNT  = 2'd0;
  localparam [CREG_W-1:0] C_LFSR_SEED = 2'd1;
  localparam [CREG_W-1:0] C_BG_LIST   = 2'd2;
  localparam [CREG_W-1:0] C_STATUS    = 2'd3;

  // ==========================================================================
  // Field values
  // ==========================================================================
  localparam [BG_COUNT_W-1:0]     BG_COUNT_RESET = 4'd1;
  localparam [BG_COUNT_W-1:0]     BG_COUNT_MAX   = `SMB_MAX_BG;
  localparam [`SMB_BG_KIND_W-1:0] BG_KIND_MAX    = `SMB_BG_LFSR;
  localparam [BG_LIST_W-1:0]      BG_LIST_MASK   = 32'h7777_7777;
  localparam [`SMB_BUDGET_W-1:0]  BUDGET_RESET   = 16'hffff;

  // TOPO row limits and reset values, the scramble flags of the tile's
  // macros above the shape geometry
  localparam TOPO_FLAG_W = TOPO_W - `SMB_TOPO_TWIST;

  localparam [ROW_BITS_W-1:0]  ROW_MAX_A    = `SMB_A_ROW_BITS;
  localparam [ROW_BITS_W-1:0]  ROW_MAX_B    = `SMB_B_ROW_BITS;
  localparam [ROW_BITS_W-1:0]  ROW_MAX_C    = `SMB_C_ROW_BITS;
  localparam [ROW_BITS_W-1:0]  ROW_MAX_D    = `SMB_D_ROW_BITS;
  localparam [COL_BITS_W-1:0]  COL_A        = `SMB_A_COL_BITS;
  localparam [COL_BITS_W-1:0]  COL_B        = `SMB_B_COL_BITS;
  localparam [COL_BITS_W-1:0]  COL_C        = `SMB_C_COL_BITS;
  localparam [COL_BITS_W-1:0]  COL_D        = `SMB_D_COL_BITS;
  localparam [TOPO_FLAG_W-1:0] TOPO_FLAGS_A = 4'h6;
  localparam [TOPO_FLAG_W-1:0] TOPO_FLAGS_B = 4'hb;
  localparam [TOPO_FLAG_W-1:0] TOPO_FLAGS_C = 4'h2;
  localparam [TOPO_FLAG_W-1:0] TOPO_FLAGS_D = 4'h0;
  localparam [TOPO_W-1:0]      TOPO_RESET_A = {TOPO_FLAGS_A, COL_A, ROW_MAX_A};
  localparam [TOPO_W-1:0]      TOPO_RESET_B = {TOPO_FLAGS_B, COL_B, ROW_MAX_B};
  localparam [TOPO_W-1:0]      TOPO_RESET_C = {TOPO_FLAGS_C, COL_C, ROW_MAX_C};
  localparam [TOPO_W-1:0]      TOPO_RESET_D = {TOPO_FLAGS_D, COL_D, ROW_MAX_D};

  localparam [NUM_SHAPES*TOPO_W-1:0] TOPO_RESET = {
    TOPO_RESET_D, TOPO_RESET_C, TOPO_RESET_B, TOPO_RESET_A
  };
  localparam [NUM_SHAPES*ROW_BITS_W-1:0] ROW_BITS_MAX = {
    ROW_MAX_D, ROW_MAX_C, ROW_MAX_B, ROW_MAX_A
  };

  // writable TOPO bits: ROW_BITS and TWIST, MIRROR, SCR_ROW, SCR_COL
  localparam [TOPO_W-1:0] TOPO_WR_MASK = 12'hf0f;

  // controller numbers that the configuration builds
  localparam                  CTRL_SLOTS = 1 << CTRL_W;
  localparam [CTRL_SLOTS-1:0] CTRL_BUILT = (1 << NUM_CTRL) - 1;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [WORD_W-1:0] byte_mask;
    input [STRB_W-1:0] strobes;
    integer b;
    begin
      byte_mask = {WORD_W{1'b0}};
      for (b = 0; b < STRB_W; b = b + 1) begin
        byte_mask[8*b+:8] = {8{strobes[b]}};
      end
    end
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire [  ADDR_W-1:WORD_LO] addr    = s_cmd_addr[ADDR_W-1:WORD_LO];
  wire [       G_IDX_W-1:0] g_idx   = addr[WORD_LO+:G_IDX_W];
  wire [        CTRL_W-1:0] c_idx   = addr[CTRL_LO+:CTRL_W];
  wire [        CREG_W-1:0] c_reg   = addr[WORD_LO+:CREG_W];
  wire [       SHAPE_W-1:0] s_idx   = addr[WORD_LO+:SHAPE_W];
  wire [        CTRL_W-1:0] uc_ctrl = addr[UC_CTRL_LO+:CTRL_W];
  wire [`SMB_UC_ADDR_W-1:0] uc_word = addr[WORD_LO+:`SMB_UC_ADDR_W];

  // Only the low bits of the offset are kept, which is exact for every
  // address inside the INST_CFG range.
  wire [INST_IDX_W-1:0] i_idx = addr[WORD_LO+:INST_IDX_W] - ICFG_FIRST[WORD_LO+:INST_IDX_W];

  // INST_CFG entries past the instance count, controller block words past
  // STATUS and the blocks and microcode windows of controllers that are not
  // built are unmapped
  wire ctrl_unused = |addr[CTRL_LO-1:WORD_LO+CREG_W] | ~CTRL_BUILT[c_idx];
  wire hit_global  = (addr[ADDR_W-1:GLOBAL_SPAN] == GLOBAL_BASE[ADDR_W-1:GLOBAL_SPAN]);
  wire hit_gcfg    = (addr[ADDR_W-1:GLOBAL_SPAN] == GCFG_BASE[ADDR_W-1:GLOBAL_SPAN]);
  wire hit_icfg    = (addr >= ICFG_FIRST) & (addr <= ICFG_LAST);
  wire hit_ctrl    = (addr[ADDR_W-1:CTRL_SPAN] == CTRL_BASE[ADDR_W-1:CTRL_SPAN]) & ~ctrl_unused;
  wire hit_topo    = (addr[ADDR_W-1:TOPO_SPAN] == TOPO_BASE[ADDR_W-1:TOPO_SPAN]);
  wire hit_ucode   = (addr[ADDR_W-1:UCODE_SPAN] == UCODE_BASE[ADDR_W-1:UCODE_SPAN]) &
                     CTRL_BUILT[uc_ctrl];
  wire [NUM_BLK-1:0] hit_blk;

  assign hit_blk[`SMB_BLK_LOG]    = (addr[ADDR_W-1:BLK_SPAN] == LOG_BASE[ADDR_W-1:BLK_SPAN]);
  assign hit_blk[`SMB_BLK_REPAIR] = (addr[ADDR_W-1:BLK_SPAN] == REPAIR_BASE[ADDR_W-1:BLK_SPAN]);
  assign hit_blk[`SMB_BLK_ROM]    = (addr[ADDR_W-1:BLK_SPAN] == ROM_BASE[ADDR_W-1:BLK_SPAN]);
  assign hit_blk[`SMB_BLK_ECC]    = (addr >= ECC_FIRST) & (addr < ECC_END);

  // MARGIN_FAIL, MARGIN and MARGIN_GAP are decoded by their own unit
  wire hit_margin;
  wire margin_read_only;
  wire margin_lockable;
  wire bad_margin_value;

  wire mapped = hit_global | hit_gcfg | hit_icfg | hit_ctrl | hit_topo | hit_ucode | hit_margin |
                (|hit_blk);

  // A block decides its own refusals from the request fields
  wire blk_refused = |(hit_blk & blk_err);

  wire [NUM_GROUPS-1:0] g_onehot = {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << g_idx;
  wire [  NUM_CTRL-1:0] c_onehot = {{(NUM_CTRL - 1) {1'b0}}, 1'b1} << c_idx;
  wire [NUM_SHAPES-1:0] s_onehot = {{(NUM_SHAPES - 1) {1'b0}}, 1'b1} << s_idx;
  wire [        NI-1:0] i_onehot = {{(NI - 1) {1'b0}}, 1'b1} << i_idx;

  // ==========================================================================
  // Access checks
  // ==========================================================================
  reg invoke_pulse_reg;

  // Scheduler busy rises one cycle after the invoke pulse, so that cycle is
  // locked here.
  wire lock_now = run_lock | invoke_pulse_reg;

  wire global_writable = (g_idx == G_CMD) | (g_idx == G_HOLD) |
                         (g_idx == G_BUDGET) | (g_idx == G_GROUP_ENABLE);
  wire global_lockable = (g_idx == G_BUDGET) | (g_idx == G_GROUP_ENABLE);

  wire read_only = (hit_global & ~global_writable) | (hit_ctrl & (c_reg == C_STATUS)) |
                   margin_read_only;
  wire lockable  = (hit_global & global_lockable) | hit_gcfg | hit_icfg | hit_ctrl |
                   hit_topo | hit_ucode | margin_lockable;

  // Range checks look only at strobed bytes. Every checked field sits in one
  // byte and the stored value is always legal, so an unstrobed field passes.
  // The PROG and TRANSPARENT pair, the ECC pair and the MARGIN and
  // TRANSPARENT pair are the exceptions and are checked below.
  wire [WORD_W-1:0] wdata = s_cmd_wdata;
  wire [STRB_W-1:0] strb  = s_cmd_wstrb;

  wire [BG_COUNT_W-1:0] bg_count_new = wdata[BG_COUNT_W-1:0];

  wire bad_group_ctrl = hit_gcfg & strb[0] &
                        ~CTRL_BUILT[wdata[`SMB_GCFG_CTRL_HI:`SMB_GCFG_CTRL_LO]];

  // PROG and TRANSPARENT sit in different bytes, so the write is merged with
  // the stored entry of its group before the two-port check.
  reg  [`SMB_PROG_W-1:0] group_prog_old;
  reg                    group_tp_old;
  reg                    group_ecc_old;
  reg                    group_ecc_corr_old;
  reg  [      STEPS-1:0] group_margin_old;

  wire [`SMB_PROG_W-1:0] group_prog_new = strb[0] ? wdata[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO] :
                                                    group_prog_old;
  wire                   group_tp_new   = strb[1] ? wdata[`SMB_GCFG_TP] : group_tp_old;

  wire bad_group_tp = hit_gcfg & group_tp_new & (group_prog_new == `SMB_PROG_TWO_PORT);

  // ECC_CORRECT needs ECC. Both share byte 1 with TRANSPARENT, and the merge
  // keeps the check exact should the fields ever be split across bytes.
  wire group_ecc_new      = strb[`SMB_GCFG_ECC/8] ? wdata[`SMB_GCFG_ECC] : group_ecc_old;
  wire group_ecc_corr_new = strb[`SMB_GCFG_ECC_CORR/8] ? wdata[`SMB_GCFG_ECC_CORR] :
                                                         group_ecc_corr_old;

  wire bad_group_ecc = hit_gcfg & group_ecc_corr_new & ~group_ecc_new;

  // A transparent group never sweeps, because its restoring writes would run
  // at a stressed setting.
  wire [STEPS-1:0] group_margin_new = strb[`SMB_GCFG_MARGIN_LO/8] ?
                                      wdata[`SMB_GCFG_MARGIN_HI:`SMB_GCFG_MARGIN_LO] :
                                      group_margin_old;

  wire bad_group_margin = hit_gcfg & group_tp_new & (|group_margin_new);

  wire bad_bg_count = hit_ctrl & (c_reg == C_BG_COUNT) & strb[0] &
                      ((bg_count_new == {BG_COUNT_W{1'b0}}) | (bg_count_new > BG_COUNT_MAX));

  reg bad_bg_list;

  always @(*) begin : bg_list_check
    integer k;
    bad_bg_list = 1'b0;
    for (k = 0; k < `SMB_MAX_BG; k = k + 1) begin
      if (strb[(k*BG_SLOT_W)/8] && (wdata[k*BG_SLOT_W+:`SMB_BG_KIND_W] > BG_KIND_MAX)) begin
        bad_bg_list = 1'b1;
      end
    end
    bad_bg_list = bad_bg_list & hit_ctrl & (c_reg == C_BG_LIST);
  end

  wire [ROW_BITS_W-1:0] row_bits_max = ROW_BITS_MAX[s_idx*ROW_BITS_W+:ROW_BITS_W];
  wire [COL_BITS_W-1:0] col_bits     = TOPO_RESET[s_idx*TOPO_W+`SMB_TOPO_COL_BITS_LO+:COL_BITS_W];
  wire [ROW_BITS_W-1:0] row_bits_new = wdata[`SMB_TOPO_ROW_BITS_HI:`SMB_TOPO_ROW_BITS_LO];
  wire [COL_BITS_W-1:0] col_bits_new = wdata[`SMB_TOPO_COL_BITS_HI:`SMB_TOPO_COL_BITS_LO];

  wire bad_topo = hit_topo & strb[0] &
                  ((row_bits_new == {ROW_BITS_W{1'b0}}) |
                   (row_bits_new > row_bits_max) |
                   (col_bits_new != col_bits));

  // CMD fields in unstrobed bytes are taken as zero, and the RELEASE and
  // RESUME bits of controllers that are not built are ignored
  wire is_cmd      = hit_global & (g_idx == G_CMD);
  wire cmd_inv_bit = wdata[`SMB_CMD_INVOKE] & strb[0];
  wire cmd_abt_bit = wdata[`SMB_CMD_ABORT] & strb[0];
  wire [NUM_CTRL-1:0] cmd_rel_bits = wdata[`SMB_CMD_RELEASE_LO+:NUM_CTRL] & {NUM_CTRL{strb[1]}};
  wire [NUM_CTRL-1:0] cmd_res_bits = wdata[`SMB_CMD_RESUME_LO+:NUM_CTRL] & {NUM_CTRL{strb[1]}};

  wire bad_cmd = is_cmd & ((cmd_inv_bit & (lock_now | cmd_abt_bit)) |
                           (|(cmd_rel_bits & ~st_waiting)) |
                           (|(cmd_res_bits & ~st_stopped)));

  wire accepted = s_cmd_valid & s_cmd_ready;

  wire write_err = ~mapped | read_only | (lockable & lock_now) | bad_group_ctrl | bad_group_tp |
                   bad_group_ecc | bad_group_margin | bad_bg_count | bad_bg_list | bad_topo |
                   bad_margin_value | bad_cmd | blk_refused;
  wire read_err = ~mapped | (hit_ucode & lock_now) | blk_refused;
  wire req_err  = s_cmd_write ? write_err : read_err;

  wire wr_ok = accepted & s_cmd_write & ~write_err;
  wire rd_ok = accepted & ~s_cmd_write & ~read_err;

  // Inside the microcode window both error terms reduce to the lock, so the
  // store request is decoded from the lock alone. This keeps the range
  // checks of the other registers off the read enable of the stores.
  wire ucode_ok = accepted & hit_ucode & ~lock_now;

  wire [WORD_W-1:0] wmask = byte_mask(strb);

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg [`SMB_BUDGET_W-1:0] budget_reg;
  reg [   NUM_GROUPS-1:0] group_enable_reg;
  reg [     NUM_CTRL-1:0] hold_reg;
  reg                     abort_pulse_reg;
  reg [     NUM_CTRL-1:0] release_pulse_reg;
  reg [     NUM_CTRL-1:0] resume_pulse_reg;

  wire wr_global = wr_ok & hit_global;

  always @(posedge clk) begin
    if (!rst_n) begin
      budget_reg        <= BUDGET_RESET;
      group_enable_reg  <= {NUM_GROUPS{1'b0}};
      hold_reg          <= {NUM_CTRL{1'b0}};
      invoke_pulse_reg  <= 1'b0;
      abort_pulse_reg   <= 1'b0;
      release_pulse_reg <= {NUM_CTRL{1'b0}};
      resume_pulse_reg  <= {NUM_CTRL{1'b0}};
    end else begin
      if (wr_global & (g_idx == G_BUDGET)) begin
        budget_reg <= (budget_reg & ~wmask[`SMB_BUDGET_W-1:0]) |
                      (wdata[`SMB_BUDGET_W-1:0] & wmask[`SMB_BUDGET_W-1:0]);
      end
      if (wr_global & (g_idx == G_GROUP_ENABLE)) begin
        group_enable_reg <= (group_enable_reg & ~wmask[NUM_GROUPS-1:0]) |
                            (wdata[NUM_GROUPS-1:0] & wmask[NUM_GROUPS-1:0]);
      end
      if (wr_global & (g_idx == G_HOLD)) begin
        hold_reg <= (hold_reg & ~wmask[NUM_CTRL-1:0]) | (wdata[NUM_CTRL-1:0] & wmask[NUM_CTRL-1:0]);
      end
      // Abort is passed on only while a run holds the lock, so an idle abort
      // leaves no trace.
      invoke_pulse_reg  <= wr_global & is_cmd & cmd_inv_bit;
      abort_pulse_reg   <= wr_global & is_cmd & cmd_abt_bit & (lock_now | st_invoke_pending);
      release_pulse_reg <= (wr_global & is_cmd) ? cmd_rel_bits : {NUM_CTRL{1'b0}};
      resume_pulse_reg  <= (wr_global & is_cmd) ? cmd_res_bits : {NUM_CTRL{1'b0}};
    end
  end

  assign cfg_budget       = budget_reg;
  assign cfg_group_enable = group_enable_reg;
  assign cfg_sw_hold      = hold_reg;
  assign cmd_invoke       = invoke_pulse_reg;
  assign cmd_abort        = abort_pulse_reg;
  assign cmd_release      = release_pulse_reg;
  assign cmd_resume       = resume_pulse_reg;

  // ==========================================================================
  // Register blocks
  // ==========================================================================
  // A block acts on blk_req when its own blk_err is low, and returns read
  // data in the next cycle. The other blocks take the low bits of the word
  // index, which the ECC base offset leaves alone.
  wire [ECC_ADDR_W-1:0] blk_index    = addr[WORD_LO+:ECC_ADDR_W];
  wire [ECC_ADDR_W-1:0] ecc_first_lo = ECC_FIRST[WORD_LO+:ECC_ADDR_W];

  assign blk_req   = {NUM_BLK{accepted}} & hit_blk;
  assign blk_write = s_cmd_write;
  assign blk_addr  = blk_index - ({ECC_ADDR_W{hit_blk[`SMB_BLK_ECC]}} & ecc_first_lo);
  assign blk_wdata = wdata;
  assign blk_wstrb = strb;
  assign blk_lock  = lock_now;

  // ==========================================================================
  // GROUP_CFG
  // ==========================================================================
  reg [NUM_GROUPS*`SMB_CTRL_W-1:0] group_ctrl_reg;
  reg [NUM_GROUPS*`SMB_PROG_W-1:0] group_prog_reg;
  reg [            NUM_GROUPS-1:0] group_tp_reg;
  reg [            NUM_GROUPS-1:0] group_ecc_reg;
  reg [            NUM_GROUPS-1:0] group_ecc_corr_reg;
  reg [      NUM_GROUPS*STEPS-1:0] group_margin_reg;

  always @(posedge clk) begin : group_cfg_write
    integer g;
    if (!rst_n) begin
      group_ctrl_reg     <= {(NUM_GROUPS * `SMB_CTRL_W) {1'b0}};
      group_prog_reg     <= {(NUM_GROUPS * `SMB_PROG_W) {1'b0}};
      group_tp_reg       <= {NUM_GROUPS{1'b0}};
      group_ecc_reg      <= {NUM_GROUPS{1'b0}};
      group_ecc_corr_reg <= {NUM_GROUPS{1'b0}};
      group_margin_reg   <= {(NUM_GROUPS * STEPS) {1'b0}};
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (wr_ok & hit_gcfg & g_onehot[g] & strb[0]) begin
          group_ctrl_reg[g*`SMB_CTRL_W+:`SMB_CTRL_W] <= wdata[`SMB_GCFG_CTRL_HI:`SMB_GCFG_CTRL_LO];
          group_prog_reg[g*`SMB_PROG_W+:`SMB_PROG_W] <= wdata[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO];
        end
        if (wr_ok & hit_gcfg & g_onehot[g] & strb[1]) begin
          group_tp_reg[g]                  <= wdata[`SMB_GCFG_TP];
          group_ecc_reg[g]                 <= wdata[`SMB_GCFG_ECC];
          group_ecc_corr_reg[g]            <= wdata[`SMB_GCFG_ECC_CORR];
          group_margin_reg[g*STEPS+:STEPS] <= wdata[`SMB_GCFG_MARGIN_HI:`SMB_GCFG_MARGIN_LO];
        end
      end
    end
  end

  // stored entry of the addressed group, for the merged range check
  always @(*) begin : group_cfg_old
    integer g;
    group_prog_old     = {`SMB_PROG_W{1'b0}};
    group_tp_old       = 1'b0;
    group_ecc_old      = 1'b0;
    group_ecc_corr_old = 1'b0;
    group_margin_old   = {STEPS{1'b0}};
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      if (g_onehot[g]) begin
        group_prog_old     = group_prog_reg[g*`SMB_PROG_W+:`SMB_PROG_W];
        group_tp_old       = group_tp_reg[g];
        group_ecc_old      = group_ecc_reg[g];
        group_ecc_corr_old = group_ecc_corr_reg[g];
        group_margin_old   = group_margin_reg[g*STEPS+:STEPS];
      end
    end
  end

  assign cfg_group_ctrl     = group_ctrl_reg;
  assign cfg_group_prog     = group_prog_reg;
  assign cfg_group_tp       = group_tp_reg;
  assign cfg_group_ecc      = group_ecc_reg;
  assign cfg_group_ecc_corr = group_ecc_corr_reg;
  assign cfg_group_margin   = group_margin_reg;

  // ==========================================================================
  // INST_CFG
  // ==========================================================================
  reg [              NI-1:0] inst_en_reg;
  reg [ NI*`SMB_GROUP_W-1:0] inst_group_reg;
  reg [NI*`SMB_WEIGHT_W-1:0] inst_weight_reg;

  always @(posedge clk) begin : inst_cfg_write
    integer i;
    if (!rst_n) begin
      inst_en_reg     <= {NI{1'b0}};
      inst_group_reg  <= {(NI * `SMB_GROUP_W) {1'b0}};
      inst_weight_reg <= {(NI * `SMB_WEIGHT_W) {1'b0}};
    end else begin
      for (i = 0; i < NI; i = i + 1) begin
        if (wr_ok & hit_icfg & i_onehot[i]) begin
          if (strb[0]) begin
            inst_en_reg[i] <= wdata[`SMB_ICFG_EN];
            inst_group_reg[i*`SMB_GROUP_W +: `SMB_GROUP_W] <=
                wdata[`SMB_ICFG_GROUP_HI:`SMB_ICFG_GROUP_LO];
          end
          if (strb[1]) begin
            inst_weight_reg[i*`SMB_WEIGHT_W +: `SMB_WEIGHT_W] <=
                wdata[`SMB_ICFG_WEIGHT_HI:`SMB_ICFG_WEIGHT_LO];
          end
        end
      end
    end
  end

  assign cfg_inst_en     = inst_en_reg;
  assign cfg_inst_group  = inst_group_reg;
  assign cfg_inst_weight = inst_weight_reg;

  // ==========================================================================
  // Controller blocks
  // ==========================================================================
  reg [NUM_CTRL*BG_COUNT_W-1:0] bg_count_reg;
  reg [ NUM_CTRL*BG_LIST_W-1:0] bg_list_reg;
  reg [    NUM_CTRL*LFSR_W-1:0] lfsr_seed_reg;

  always @(posedge clk) begin : ctrl_write
    integer c;
    if (!rst_n) begin
      bg_count_reg  <= {NUM_CTRL{BG_COUNT_RESET}};
      bg_list_reg   <= {(NUM_CTRL * BG_LIST_W) {1'b0}};
      lfsr_seed_reg <= {NUM_CTRL{`SMB_LFSR_ZERO_SEED}};
    end else begin
      for (c = 0; c < NUM_CTRL; c = c + 1) begin
        if (wr_ok & hit_ctrl & c_onehot[c]) begin
          if ((c_reg == C_BG_COUNT) & strb[0]) begin
            bg_count_reg[c*BG_COUNT_W+:BG_COUNT_W] <= bg_count_new;
          end
          if (c_reg == C_LFSR_SEED) begin
            lfsr_seed_reg[c*LFSR_W+:LFSR_W] <= (lfsr_seed_reg[c*LFSR_W+:LFSR_W] & ~wmask) |
                                               (wdata & wmask);
          end
          if (c_reg == C_BG_LIST) begin
            bg_list_reg[c*BG_LIST_W+:BG_LIST_W] <= (bg_list_reg[c*BG_LIST_W+:BG_LIST_W] & ~wmask) |
                                                   (wdata & wmask & BG_LIST_MASK);
          end
        end
      end
    end
  end

  assign cfg_bg_count  = bg_count_reg;
  assign cfg_bg_list   = bg_list_reg;
  assign cfg_lfsr_seed = lfsr_seed_reg;

  // ==========================================================================
  // TOPO
  // ==========================================================================
  reg [NUM_SHAPES*TOPO_W-1:0] topo_reg;

  always @(posedge clk) begin : topo_write
    integer s;
    if (!rst_n) begin
      topo_reg <= TOPO_RESET;
    end else begin
      for (s = 0; s < NUM_SHAPES; s = s + 1) begin
        if (wr_ok & hit_topo & s_onehot[s]) begin
          topo_reg[s*TOPO_W +: TOPO_W] <=
              (topo_reg[s*TOPO_W +: TOPO_W] & ~(wmask[TOPO_W-1:0] & TOPO_WR_MASK)) |
              (wdata[TOPO_W-1:0] & wmask[TOPO_W-1:0] & TOPO_WR_MASK);
        end
      end
    end
  end

  assign cfg_topo = topo_reg;

  // ==========================================================================
  // Margin registers
  // ==========================================================================
  wire [WORD_W-1:0] margin_word;

  smb_csr_margin #(
      .NUM_INST(NI)
  ) u_margin (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_addr      (addr),
      .req_wdata     (wdata),
      .req_wstrb     (strb),
      .hit           (hit_margin),
      .read_only     (margin_read_only),
      .lockable      (margin_lockable),
      .bad_value     (bad_margin_value),
      .req_read      (rd_ok & hit_margin),
      .req_write     (wr_ok & hit_margin),
      .rd_word       (margin_word),
      .cfg_margin    (cfg_margin),
      .cfg_margin_gap(cfg_margin_gap),
      .st_margin_fail(st_margin_fail)
  );

  // ==========================================================================
  // Microcode
  // ==========================================================================
  wire                 ucode_busy;
  wire [`SMB_UC_W-1:0] ucode_word;

  smb_csr_ucode #(
      .NUM_CTRL(NUM_CTRL)
  ) u_ucode (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_read     (ucode_ok & ~s_cmd_write),
      .req_write    (ucode_ok & s_cmd_write),
      .req_ctrl     (uc_ctrl),
      .req_word     (uc_word),
      .req_wdata    (wdata),
      .req_wstrb    (strb),
      .busy         (ucode_busy),
      .rd_word      (ucode_word),
      .ucode_wr_en  (ucode_wr_en),
      .ucode_wr_addr(ucode_wr_addr),
      .ucode_wr_data(ucode_wr_data),
      .ucode_rd_en  (ucode_rd_en),
      .ucode_rd_addr(ucode_rd_addr),
      .ucode_rd_data(ucode_rd_data)
  );

  // A microcode write holds the port for one cycle while it merges. A log
  // write holds it too, because LOG_CMD acts one edge after its write and a
  // read in between would still see the old head record and count.
  reg log_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      log_write_reg <= 1'b0;
    end else begin
      log_write_reg <= blk_req[`SMB_BLK_LOG] & s_cmd_write;
    end
  end

  assign s_cmd_ready = ~ucode_busy & ~log_write_reg;

  // ==========================================================================
  // Response stage 1
  // ==========================================================================
  localparam SEL_W      = 7 + NUM_BLK;
  localparam SEL_GLOBAL = 0;
  localparam SEL_GCFG   = 1;
  localparam SEL_ICFG   = 2;
  localparam SEL_CTRL   = 3;
  localparam SEL_TOPO   = 4;
  localparam SEL_UCODE  = 5;
  localparam SEL_MARGIN = 6;
  localparam SEL_BLK    = 7;

  reg                       rsp_valid_reg;
  reg                       rsp_err_reg;
  reg [          SEL_W-1:0] rsp_sel_reg;
  reg [CTRL_SPAN-1:WORD_LO] rsp_addr_reg;
  reg [             NI-1:0] rsp_inst_reg;

  wire [SEL_W-1:0] rsp_sel_next = {SEL_W{rd_ok}} &
                                  {hit_blk, hit_margin, hit_ucode, hit_topo, hit_ctrl, hit_icfg,
                                   hit_gcfg, hit_global};

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_err_reg   <= 1'b0;
      rsp_sel_reg   <= {SEL_W{1'b0}};
    end else begin
      rsp_valid_reg <= accepted;
      rsp_err_reg   <= accepted & req_err;
      rsp_sel_reg   <= rsp_sel_next;
    end
  end

  always @(posedge clk) begin
    if (accepted) begin
      rsp_addr_reg <= addr[CTRL_SPAN-1:WORD_LO];
      rsp_inst_reg <= i_onehot;
    end
  end

  wire [G_IDX_W-1:0] rsp_g_idx = rsp_addr_reg[WORD_LO+:G_IDX_W];
  wire [ CTRL_W-1:0] rsp_c_idx = rsp_addr_reg[CTRL_LO+:CTRL_W];
  wire [ CREG_W-1:0] rsp_c_reg = rsp_addr_reg[WORD_LO+:CREG_W];
  wire [SHAPE_W-1:0] rsp_s_idx = rsp_addr_reg[WORD_LO+:SHAPE_W];

  wire [NUM_GROUPS-1:0] rsp_g_onehot = {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << rsp_g_idx;
  wire [  NUM_CTRL-1:0] rsp_c_onehot = {{(NUM_CTRL - 1) {1'b0}}, 1'b1} << rsp_c_idx;
  wire [NUM_SHAPES-1:0] rsp_s_onehot = {{(NUM_SHAPES - 1) {1'b0}}, 1'b1} << rsp_s_idx;

  // ==========================================================================
  // Read mux
  // ==========================================================================
  wire [FAIL_W-1:0] inst_fail_word  = {{(FAIL_W - NI) {1'b0}}, st_inst_fail};
  wire [FAIL_W-1:0] spare_fail_word = {{(FAIL_W - NI) {1'b0}}, st_inst_spare_fail};

  reg [WORD_W-1:0] status_word;

  always @(*) begin
    status_word                                            = 32'd0;
    status_word[`SMB_ST_BUSY]                              = st_busy;
    status_word[`SMB_ST_DONE]                              = st_done;
    status_word[`SMB_ST_FAIL]                              = st_fail;
    status_word[`SMB_ST_ABORTED]                           = st_aborted;
    status_word[`SMB_ST_ERROR]                             = st_error;
    status_word[`SMB_ST_INVOKE_PENDING]                    = st_invoke_pending;
    status_word[`SMB_ST_REPAIR_READY]                      = st_repair_ready;
    status_word[`SMB_ST_REPAIR_ERROR]                      = st_repair_error;
    status_word[`SMB_ST_SPARE_FAIL]                        = st_spare_fail;
    status_word[`SMB_ST_PAUSED_LO+:NUM_CTRL]               = st_paused;
    status_word[`SMB_ST_CTRL_BUSY_LO+:NUM_CTRL]            = st_ctrl_busy;
  end

  reg [WORD_W-1:0] hold_word;

  always @(*) begin
    hold_word               = {WORD_W{1'b0}};
    hold_word[NUM_CTRL-1:0] = hold_reg;
  end

  reg [WORD_W-1:0] global_word;

  always @(*) begin
    case (rsp_g_idx)
      G_ID:            global_word = `SMB_ID_VALUE;
      G_HOLD:          global_word = hold_word;
      G_STATUS:        global_word = status_word;
      G_BUDGET:        global_word = {16'd0, budget_reg};
      G_ACTIVE_WEIGHT: global_word = {16'd0, st_active_weight};
      G_GROUP_ENABLE:  global_word = {16'd0, group_enable_reg};
      G_GROUP_DONE:    global_word = {16'd0, st_group_done};
      G_GROUP_FAIL:    global_word = {16'd0, st_group_fail};
      G_GROUP_ERROR:   global_word = {16'd0, st_group_error};
      G_GROUP_ABORTED: global_word = {16'd0, st_group_aborted};
      G_GROUP_STARTED: global_word = {16'd0, st_group_started};
      G_INST_FAIL_LO:  global_word = inst_fail_word[31:0];
      G_INST_FAIL_HI:  global_word = inst_fail_word[63:32];
      G_SPARE_FAIL_LO: global_word = spare_fail_word[31:0];
      G_SPARE_FAIL_HI: global_word = spare_fail_word[63:32];
      default:         global_word = 32'd0;
    endcase
  end

  reg [WORD_W-1:0] gcfg_word;

  always @(*) begin : group_cfg_read
    integer g;
    gcfg_word = {WORD_W{1'b0}};
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      if (rsp_g_onehot[g]) begin
        gcfg_word[`SMB_GCFG_CTRL_HI:`SMB_GCFG_CTRL_LO] = group_ctrl_reg[g*`SMB_CTRL_W+:`SMB_CTRL_W];
        gcfg_word[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO] = group_prog_reg[g*`SMB_PROG_W+:`SMB_PROG_W];
        gcfg_word[`SMB_GCFG_TP]                        = group_tp_reg[g];
        gcfg_word[`SMB_GCFG_ECC]                       = group_ecc_reg[g];
        gcfg_word[`SMB_GCFG_ECC_CORR]                  = group_ecc_corr_reg[g];
        gcfg_word[`SMB_GCFG_MARGIN_HI:`SMB_GCFG_MARGIN_LO] = group_margin_reg[g*STEPS+:STEPS];
      end
    end
  end

  reg [WORD_W-1:0] icfg_word;

  always @(*) begin : inst_cfg_read
    integer i;
    icfg_word = {WORD_W{1'b0}};
    for (i = 0; i < NI; i = i + 1) begin
      if (rsp_inst_reg[i]) begin
        icfg_word[`SMB_ICFG_EN] = inst_en_reg[i];
        icfg_word[`SMB_ICFG_GROUP_HI:`SMB_ICFG_GROUP_LO] =
            inst_group_reg[i*`SMB_GROUP_W +: `SMB_GROUP_W];
        icfg_word[`SMB_ICFG_WEIGHT_HI:`SMB_ICFG_WEIGHT_LO] =
            inst_weight_reg[i*`SMB_WEIGHT_W +: `SMB_WEIGHT_W];
      end
    end
  end

  reg [WORD_W-1:0] ctrl_word;

  always @(*) begin : ctrl_read
    integer c;
    ctrl_word = {WORD_W{1'b0}};
    for (c = 0; c < NUM_CTRL; c = c + 1) begin
      if (rsp_c_onehot[c]) begin
        case (rsp_c_reg)
          C_BG_COUNT:  ctrl_word[BG_COUNT_W-1:0] = bg_count_reg[c*BG_COUNT_W+:BG_COUNT_W];
          C_LFSR_SEED: ctrl_word[LFSR_W-1:0]     = lfsr_seed_reg[c*LFSR_W+:LFSR_W];
          C_BG_LIST:   ctrl_word[BG_LIST_W-1:0]  = bg_list_reg[c*BG_LIST_W+:BG_LIST_W];
          default:     ctrl_word[CST_W-1:0]      = st_ctrl_status[c*CST_W+:CST_W];
        endcase
      end
    end
  end

  reg [WORD_W-1:0] topo_word;

  always @(*) begin : topo_read
    integer s;
    topo_word = {WORD_W{1'b0}};
    for (s = 0; s < NUM_SHAPES; s = s + 1) begin
      if (rsp_s_onehot[s]) begin
        topo_word[TOPO_W-1:0] = topo_reg[s*TOPO_W+:TOPO_W];
      end
    end
  end

  reg [WORD_W-1:0] blk_word;

  always @(*) begin : blk_read
    integer k;
    blk_word = {WORD_W{1'b0}};
    for (k = 0; k < NUM_BLK; k = k + 1) begin
      blk_word = blk_word | ({WORD_W{rsp_sel_reg[SEL_BLK+k]}} & blk_rdata[k*WORD_W+:WORD_W]);
    end
  end

  wire [WORD_W-1:0] read_word = ({WORD_W{rsp_sel_reg[SEL_GLOBAL]}} & global_word) |
                                ({WORD_W{rsp_sel_reg[SEL_GCFG]}}   & gcfg_word)   |
                                ({WORD_W{rsp_sel_reg[SEL_ICFG]}}   & icfg_word)   |
                                ({WORD_W{rsp_sel_reg[SEL_CTRL]}}   & ctrl_word)   |
                                ({WORD_W{rsp_sel_reg[SEL_TOPO]}}   & topo_word)   |
                                ({WORD_W{rsp_sel_reg[SEL_UCODE]}}  & ucode_word)  |
                                ({WORD_W{rsp_sel_reg[SEL_MARGIN]}} & margin_word) |
                                blk_word;

  // ==========================================================================
  // Response stage 2
  // ==========================================================================
  reg              rvalid_reg;
  reg              rerr_reg;
  reg [WORD_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rerr_reg   <= 1'b0;
      rdata_reg  <= {WORD_W{1'b0}};
    end else begin
      rvalid_reg <= rsp_valid_reg;
      rerr_reg   <= rsp_err_reg;
      rdata_reg  <= read_word;
    end
  end

  assign s_cmd_rvalid = rvalid_reg;
  assign s_cmd_rerr   = rerr_reg;
  assign s_cmd_rdata  = rdata_reg;

endmodule
