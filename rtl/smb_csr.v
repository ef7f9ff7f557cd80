// ============================================================================
// smb_csr.v : register file behind the command port
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_csr #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B,
    parameter NUM_C = `SMB_FULL_NUM_C,
    parameter NUM_D = `SMB_FULL_NUM_D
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
    output wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    output wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    output wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,
    output wire [                        `SMB_NUM_CTRL*4-1:0] cfg_bg_count,
    output wire [                       `SMB_NUM_CTRL*32-1:0] cfg_bg_list,
    output wire [              `SMB_NUM_CTRL*`SMB_LFSR_W-1:0] cfg_lfsr_seed,
    output wire [                     `SMB_NUM_SHAPES*12-1:0] cfg_topo,
    output wire [                          `SMB_NUM_CTRL-1:0] cfg_sw_hold,

    // command pulses
    output wire                     cmd_invoke,
    output wire                     cmd_abort,
    output wire [`SMB_NUM_CTRL-1:0] cmd_release,

    // microcode stores
    output wire [          `SMB_NUM_CTRL-1:0] ucode_wr_en,
    output wire [         `SMB_UC_ADDR_W-1:0] ucode_wr_addr,
    output wire [              `SMB_UC_W-1:0] ucode_wr_data,
    output wire [          `SMB_NUM_CTRL-1:0] ucode_rd_en,
    output wire [         `SMB_UC_ADDR_W-1:0] ucode_rd_addr,
    input  wire [`SMB_NUM_CTRL*`SMB_UC_W-1:0] ucode_rd_data,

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
    input wire [          `SMB_NUM_CTRL-1:0] st_paused,
    input wire [          `SMB_NUM_CTRL-1:0] st_ctrl_busy,
    input wire [          `SMB_BUDGET_W-1:0] st_active_weight,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_done,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_fail,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_error,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_aborted,
    input wire [        `SMB_NUM_GROUPS-1:0] st_group_started,
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] st_inst_fail,
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] st_inst_spare_fail,
    input wire [       `SMB_NUM_CTRL*16-1:0] st_ctrl_status
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI         = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NUM_CTRL   = `SMB_NUM_CTRL;
  localparam NUM_GROUPS = `SMB_NUM_GROUPS;
  localparam NUM_SHAPES = `SMB_NUM_SHAPES;
  localparam TOPO_W     = 12;
  localparam FAIL_W     = 64;
  localparam INST_IDX_W = 7;

  // global register index, address bits 5:2
  localparam [3:0] G_ID            = 4'd0;
  localparam [3:0] G_CMD           = 4'd1;
  localparam [3:0] G_HOLD          = 4'd2;
  localparam [3:0] G_STATUS        = 4'd3;
  localparam [3:0] G_BUDGET        = 4'd4;
  localparam [3:0] G_ACTIVE_WEIGHT = 4'd5;
  localparam [3:0] G_GROUP_ENABLE  = 4'd6;
  localparam [3:0] G_GROUP_DONE    = 4'd7;
  localparam [3:0] G_GROUP_FAIL    = 4'd8;
  localparam [3:0] G_GROUP_ERROR   = 4'd9;
  localparam [3:0] G_GROUP_ABORTED = 4'd10;
  localparam [3:0] G_GROUP_STARTED = 4'd11;
  localparam [3:0] G_INST_FAIL_LO  = 4'd12;
  localparam [3:0] G_INST_FAIL_HI  = 4'd13;
  localparam [3:0] G_SPARE_FAIL_LO = 4'd14;
  localparam [3:0] G_SPARE_FAIL_HI = 4'd15;

  // controller block register index, address bits 3:2
  localparam [1:0] C_BG_COUNT  = 2'd0;
  localparam [1:0] C_LFSR_SEED = 2'd1;
  localparam [1:0] C_BG_LIST   = 2'd2;
  localparam [1:0] C_STATUS    = 2'd3;

  localparam [3:0]               BG_COUNT_RESET = 4'd1;
  localparam [3:0]               BG_COUNT_MAX   = `SMB_MAX_BG;
  localparam [2:0]               BG_KIND_MAX    = `SMB_BG_LFSR;
  localparam [31:0]              BG_LIST_MASK   = 32'h7777_7777;
  localparam [`SMB_BUDGET_W-1:0] BUDGET_RESET   = 16'hffff;

  // TOPO reset values, shape A in the low bits
  localparam [NUM_SHAPES*TOPO_W-1:0] TOPO_RESET   = {12'h039, 12'h227, 12'hb29, 12'h63a};
  localparam [3:0]                   ROW_MAX_A    = `SMB_A_ROW_BITS;
  localparam [3:0]                   ROW_MAX_B    = `SMB_B_ROW_BITS;
  localparam [3:0]                   ROW_MAX_C    = `SMB_C_ROW_BITS;
  localparam [3:0]                   ROW_MAX_D    = `SMB_D_ROW_BITS;
  localparam [NUM_SHAPES*4-1:0]      ROW_BITS_MAX = {ROW_MAX_D, ROW_MAX_C, ROW_MAX_B, ROW_MAX_A};
  // writable TOPO bits: ROW_BITS and TWIST, MIRROR, SCR_ROW, SCR_COL
  localparam [TOPO_W-1:0] TOPO_WR_MASK = 12'hf0f;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [31:0] byte_mask;
    input [3:0] strobes;
    begin
      byte_mask = {{8{strobes[3]}}, {8{strobes[2]}}, {8{strobes[1]}}, {8{strobes[0]}}};
    end
  endfunction

  // ==========================================================================
  // Address decode
  // ==========================================================================
  wire [`SMB_PADDR_W-1:2] addr  = s_cmd_addr[`SMB_PADDR_W-1:2];
  wire [3:0]              g_idx = addr[5:2];
  wire [1:0]              c_idx = addr[7:6];
  wire [1:0]              c_reg = addr[3:2];
  wire [1:0]              s_idx = addr[3:2];

  // INST_CFG spans 0x080 to 0x1fc; entries past the instance count are unmapped
  wire [INST_IDX_W-1:0] i_idx = addr[8:2] - 7'd32;

  wire hit_global = (addr[15:6] == 10'h000);
  wire hit_gcfg   = (addr[15:6] == 10'h001);
  wire hit_icfg   = (addr[15:9] == 7'h00) & (addr[8:7] != 2'b00) & ({25'd0, i_idx} < NI);
  wire hit_ctrl   = (addr[15:8] == 8'h02) & (addr[5:4] == 2'b00);
  wire hit_topo   = (addr[15:4] == 12'h040);
  wire hit_ucode  = (addr[15:10] == 6'b000100);
  wire mapped     = hit_global | hit_gcfg | hit_icfg | hit_ctrl | hit_topo | hit_ucode;

  wire [NUM_GROUPS-1:0] g_onehot = {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << g_idx;
  wire [NUM_CTRL-1:0]   c_onehot = {{(NUM_CTRL - 1) {1'b0}}, 1'b1} << c_idx;
  wire [NUM_SHAPES-1:0] s_onehot = {{(NUM_SHAPES - 1) {1'b0}}, 1'b1} << s_idx;
  wire [NI-1:0]         i_onehot = {{(NI - 1) {1'b0}}, 1'b1} << i_idx;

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

  wire read_only = (hit_global & ~global_writable) | (hit_ctrl & (c_reg == C_STATUS));
  wire lockable  = (hit_global & global_lockable) | hit_gcfg | hit_icfg | hit_ctrl |
                   hit_topo | hit_ucode;

  // Range checks look only at strobed bytes. Every checked field sits in one
  // byte and the stored value is always legal, so an unstrobed field passes.
  wire [31:0] wdata = s_cmd_wdata;
  wire [3:0]  strb  = s_cmd_wstrb;

  wire bad_prog = hit_gcfg & strb[0] & (wdata[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO] == 2'd3);

  wire bad_bg_count = hit_ctrl & (c_reg == C_BG_COUNT) & strb[0] &
                      ((wdata[3:0] == 4'd0) | (wdata[3:0] > BG_COUNT_MAX));

  reg bad_bg_list;

  always @(*) begin : bg_list_check
    integer k;
    bad_bg_list = 1'b0;
    for (k = 0; k < `SMB_MAX_BG; k = k + 1) begin
      if (strb[k/2] && (wdata[4*k+:3] > BG_KIND_MAX)) begin
        bad_bg_list = 1'b1;
      end
    end
    bad_bg_list = bad_bg_list & hit_ctrl & (c_reg == C_BG_LIST);
  end

  wire [3:0] row_bits_max = ROW_BITS_MAX[s_idx*4+:4];
  wire [3:0] col_bits     = TOPO_RESET[s_idx*TOPO_W+`SMB_TOPO_COL_BITS_LO+:4];

  wire bad_topo = hit_topo & strb[0] &
                  ((wdata[`SMB_TOPO_ROW_BITS_HI:`SMB_TOPO_ROW_BITS_LO] == 4'd0) |
                   (wdata[`SMB_TOPO_ROW_BITS_HI:`SMB_TOPO_ROW_BITS_LO] > row_bits_max) |
                   (wdata[`SMB_TOPO_COL_BITS_HI:`SMB_TOPO_COL_BITS_LO] != col_bits));

  // CMD fields in unstrobed bytes are taken as zero
  wire is_cmd      = hit_global & (g_idx == G_CMD);
  wire cmd_inv_bit = wdata[`SMB_CMD_INVOKE] & strb[0];
  wire cmd_abt_bit = wdata[`SMB_CMD_ABORT] & strb[0];
  wire [NUM_CTRL-1:0] cmd_rel_bits = wdata[`SMB_CMD_RELEASE_HI:`SMB_CMD_RELEASE_LO] &
                                     {NUM_CTRL{strb[1]}};
  wire [NUM_CTRL-1:0] cmd_res_bits = wdata[`SMB_CMD_RESUME_HI:`SMB_CMD_RESUME_LO] &
                                     {NUM_CTRL{strb[1]}};

  wire bad_cmd = is_cmd & ((cmd_inv_bit & (lock_now | cmd_abt_bit)) |
                           (|(cmd_rel_bits & ~st_paused)) |
                           (|cmd_res_bits));

  wire accepted = s_cmd_valid & s_cmd_ready;

  wire write_err = ~mapped | read_only | (lockable & lock_now) |
                   bad_prog | bad_bg_count | bad_bg_list | bad_topo | bad_cmd;
  wire read_err = ~mapped | (hit_ucode & lock_now);
  wire req_err  = s_cmd_write ? write_err : read_err;

  wire wr_ok = accepted & s_cmd_write & ~write_err;
  wire rd_ok = accepted & ~s_cmd_write & ~read_err;

  wire [31:0] wmask = byte_mask(strb);

  // ==========================================================================
  // Global registers
  // ==========================================================================
  reg [`SMB_BUDGET_W-1:0] budget_reg;
  reg [NUM_GROUPS-1:0]    group_enable_reg;
  reg [NUM_CTRL-1:0]      hold_reg;
  reg                     abort_pulse_reg;
  reg [NUM_CTRL-1:0]      release_pulse_reg;

  wire wr_global = wr_ok & hit_global;

  always @(posedge clk) begin
    if (!rst_n) begin
      budget_reg        <= BUDGET_RESET;
      group_enable_reg  <= {NUM_GROUPS{1'b0}};
      hold_reg          <= {NUM_CTRL{1'b0}};
      invoke_pulse_reg  <= 1'b0;
      abort_pulse_reg   <= 1'b0;
      release_pulse_reg <= {NUM_CTRL{1'b0}};
    end else begin
      if (wr_global & (g_idx == G_BUDGET)) begin
        budget_reg <= (budget_reg & ~wmask[15:0]) | (wdata[15:0] & wmask[15:0]);
      end
      if (wr_global & (g_idx == G_GROUP_ENABLE)) begin
        group_enable_reg <= (group_enable_reg & ~wmask[15:0]) | (wdata[15:0] & wmask[15:0]);
      end
      if (wr_global & (g_idx == G_HOLD)) begin
        hold_reg <= (hold_reg & ~wmask[3:0]) | (wdata[3:0] & wmask[3:0]);
      end
      // Abort is passed on only while a run holds the lock, so an idle abort
      // leaves no trace.
      invoke_pulse_reg  <= wr_global & is_cmd & cmd_inv_bit;
      abort_pulse_reg   <= wr_global & is_cmd & cmd_abt_bit & (lock_now | st_invoke_pending);
      release_pulse_reg <= (wr_global & is_cmd) ? cmd_rel_bits : {NUM_CTRL{1'b0}};
    end
  end

  assign cfg_budget       = budget_reg;
  assign cfg_group_enable = group_enable_reg;
  assign cfg_sw_hold      = hold_reg;
  assign cmd_invoke       = invoke_pulse_reg;
  assign cmd_abort        = abort_pulse_reg;
  assign cmd_release      = release_pulse_reg;

  // ==========================================================================
  // GROUP_CFG
  // ==========================================================================
  reg [NUM_GROUPS*`SMB_CTRL_W-1:0] group_ctrl_reg;
  reg [NUM_GROUPS*`SMB_PROG_W-1:0] group_prog_reg;

  always @(posedge clk) begin : group_cfg_write
    integer g;
    if (!rst_n) begin
      group_ctrl_reg <= {(NUM_GROUPS * `SMB_CTRL_W) {1'b0}};
      group_prog_reg <= {(NUM_GROUPS * `SMB_PROG_W) {1'b0}};
    end else begin
      for (g = 0; g < NUM_GROUPS; g = g + 1) begin
        if (wr_ok & hit_gcfg & g_onehot[g] & strb[0]) begin
          group_ctrl_reg[g*`SMB_CTRL_W+:`SMB_CTRL_W] <= wdata[`SMB_GCFG_CTRL_HI:`SMB_GCFG_CTRL_LO];
          group_prog_reg[g*`SMB_PROG_W+:`SMB_PROG_W] <= wdata[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO];
        end
      end
    end
  end

  assign cfg_group_ctrl = group_ctrl_reg;
  assign cfg_group_prog = group_prog_reg;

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
  reg [          NUM_CTRL*4-1:0] bg_count_reg;
  reg [         NUM_CTRL*32-1:0] bg_list_reg;
  reg [NUM_CTRL*`SMB_LFSR_W-1:0] lfsr_seed_reg;

  always @(posedge clk) begin : ctrl_write
    integer c;
    if (!rst_n) begin
      bg_count_reg  <= {NUM_CTRL{BG_COUNT_RESET}};
      bg_list_reg   <= {(NUM_CTRL * 32) {1'b0}};
      lfsr_seed_reg <= {NUM_CTRL{`SMB_LFSR_ZERO_SEED}};
    end else begin
      for (c = 0; c < NUM_CTRL; c = c + 1) begin
        if (wr_ok & hit_ctrl & c_onehot[c]) begin
          if ((c_reg == C_BG_COUNT) & strb[0]) begin
            bg_count_reg[c*4+:4] <= wdata[3:0];
          end
          if (c_reg == C_LFSR_SEED) begin
            lfsr_seed_reg[c*32+:32] <= (lfsr_seed_reg[c*32+:32] & ~wmask) | (wdata & wmask);
          end
          if (c_reg == C_BG_LIST) begin
            bg_list_reg[c*32 +: 32] <= (bg_list_reg[c*32 +: 32] & ~wmask) |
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
  // Microcode
  // ==========================================================================
  wire                 ucode_busy;
  wire [`SMB_UC_W-1:0] ucode_word;

  smb_csr_ucode u_ucode (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_read     (rd_ok & hit_ucode),
      .req_write    (wr_ok & hit_ucode),
      .req_ctrl     (addr[9:8]),
      .req_word     (addr[7:2]),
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

  // A microcode write holds the port for one cycle while it merges
  assign s_cmd_ready = ~ucode_busy;

  // ==========================================================================
  // Response stage 1
  // ==========================================================================
  localparam SEL_W      = 6;
  localparam SEL_GLOBAL = 0;
  localparam SEL_GCFG   = 1;
  localparam SEL_ICFG   = 2;
  localparam SEL_CTRL   = 3;
  localparam SEL_TOPO   = 4;
  localparam SEL_UCODE  = 5;

  reg             rsp_valid_reg;
  reg             rsp_err_reg;
  reg [SEL_W-1:0] rsp_sel_reg;
  reg [      7:2] rsp_addr_reg;
  reg [   NI-1:0] rsp_inst_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid_reg <= 1'b0;
      rsp_err_reg   <= 1'b0;
      rsp_sel_reg   <= {SEL_W{1'b0}};
    end else begin
      rsp_valid_reg <= accepted;
      rsp_err_reg   <= accepted & req_err;
      rsp_sel_reg   <= {SEL_W{rd_ok}} & {hit_ucode, hit_topo, hit_ctrl, hit_icfg, hit_gcfg,
                                         hit_global};
    end
  end

  always @(posedge clk) begin
    if (accepted) begin
      rsp_addr_reg <= addr[7:2];
      rsp_inst_reg <= i_onehot;
    end
  end

  wire [NUM_GROUPS-1:0] rsp_g_onehot = {{(NUM_GROUPS - 1) {1'b0}}, 1'b1} << rsp_addr_reg[5:2];
  wire [  NUM_CTRL-1:0] rsp_c_onehot = {{(NUM_CTRL - 1) {1'b0}}, 1'b1} << rsp_addr_reg[7:6];
  wire [NUM_SHAPES-1:0] rsp_s_onehot = {{(NUM_SHAPES - 1) {1'b0}}, 1'b1} << rsp_addr_reg[3:2];

  // ==========================================================================
  // Read mux
  // ==========================================================================
  wire [FAIL_W-1:0] inst_fail_word  = {{(FAIL_W - NI) {1'b0}}, st_inst_fail};
  wire [FAIL_W-1:0] spare_fail_word = {{(FAIL_W - NI) {1'b0}}, st_inst_spare_fail};

  reg  [31:0]       status_word;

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
    status_word[`SMB_ST_PAUSED_HI:`SMB_ST_PAUSED_LO]       = st_paused;
    status_word[`SMB_ST_CTRL_BUSY_HI:`SMB_ST_CTRL_BUSY_LO] = st_ctrl_busy;
  end

  reg [31:0] global_word;

  always @(*) begin
    case (rsp_addr_reg[5:2])
      G_ID:            global_word = `SMB_ID_VALUE;
      G_HOLD:          global_word = {28'd0, hold_reg};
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

  reg [31:0] gcfg_word;

  always @(*) begin : group_cfg_read
    integer g;
    gcfg_word = 32'd0;
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin
      if (rsp_g_onehot[g]) begin
        gcfg_word[`SMB_GCFG_CTRL_HI:`SMB_GCFG_CTRL_LO] = group_ctrl_reg[g*`SMB_CTRL_W+:`SMB_CTRL_W];
        gcfg_word[`SMB_GCFG_PROG_HI:`SMB_GCFG_PROG_LO] = group_prog_reg[g*`SMB_PROG_W+:`SMB_PROG_W];
      end
    end
  end

  reg [31:0] icfg_word;

  always @(*) begin : inst_cfg_read
    integer i;
    icfg_word = 32'd0;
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

  reg [31:0] ctrl_word;

  always @(*) begin : ctrl_read
    integer c;
    ctrl_word = 32'd0;
    for (c = 0; c < NUM_CTRL; c = c + 1) begin
      if (rsp_c_onehot[c]) begin
        case (rsp_addr_reg[3:2])
          C_BG_COUNT:  ctrl_word = {28'd0, bg_count_reg[c*4+:4]};
          C_LFSR_SEED: ctrl_word = lfsr_seed_reg[c*32+:32];
          C_BG_LIST:   ctrl_word = bg_list_reg[c*32+:32];
          default:     ctrl_word = {16'd0, st_ctrl_status[c*16+:16]};
        endcase
      end
    end
  end

  reg [31:0] topo_word;

  always @(*) begin : topo_read
    integer s;
    topo_word = 32'd0;
    for (s = 0; s < NUM_SHAPES; s = s + 1) begin
      if (rsp_s_onehot[s]) begin
        topo_word[TOPO_W-1:0] = topo_reg[s*TOPO_W+:TOPO_W];
      end
    end
  end

  wire [31:0] read_word = ({32{rsp_sel_reg[SEL_GLOBAL]}} & global_word) |
                          ({32{rsp_sel_reg[SEL_GCFG]}}   & gcfg_word)   |
                          ({32{rsp_sel_reg[SEL_ICFG]}}   & icfg_word)   |
                          ({32{rsp_sel_reg[SEL_CTRL]}}   & ctrl_word)   |
                          ({32{rsp_sel_reg[SEL_TOPO]}}   & topo_word)   |
                          ({32{rsp_sel_reg[SEL_UCODE]}}  & ucode_word);

  // ==========================================================================
  // Response stage 2
  // ==========================================================================
  reg        rvalid_reg;
  reg        rerr_reg;
  reg [31:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rvalid_reg <= 1'b0;
      rerr_reg   <= 1'b0;
      rdata_reg  <= 32'd0;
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
