// ============================================================================
// smb_csr_checker.sv : bound assertions for the register file
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_csr_checker #(
    parameter NUM_CTRL   = `SMB_NUM_CTRL,
    parameter CFG_W      = 1,
    parameter TOPO_W     = 12,
    parameter BG_COUNT_W = 4,
    parameter GCFG_W     = 1
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_cmd_valid,
    input wire                                   s_cmd_ready,
    input wire                                   s_cmd_write,
    input wire                                   s_cmd_rvalid,
    input wire [                           31:0] s_cmd_rdata,
    input wire                                   s_cmd_rerr,
    input wire                                   run_lock,
    input wire                                   cmd_invoke,
    input wire                                   cmd_abort,
    input wire [                   NUM_CTRL-1:0] cmd_release,
    input wire [                   NUM_CTRL-1:0] st_paused,
    input wire [                      CFG_W-1:0] locked_cfg,
    // only the COL_BITS fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [     `SMB_NUM_SHAPES*TOPO_W-1:0] cfg_topo,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [        NUM_CTRL*BG_COUNT_W-1:0] cfg_bg_count,
    input wire [`SMB_NUM_GROUPS*`SMB_PROG_W-1:0] cfg_group_prog,
    input wire [            `SMB_NUM_GROUPS-1:0] cfg_group_tp,
    input wire [            `SMB_NUM_GROUPS-1:0] cfg_group_ecc,
    input wire [            `SMB_NUM_GROUPS-1:0] cfg_group_ecc_corr,
    input wire [`SMB_NUM_GROUPS*`SMB_MARGIN_STEPS-1:0] cfg_group_margin,
    input wire [             `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    input wire [                     GCFG_W-1:0] group_cfg,
    input wire                                   group_cfg_refused,
    input wire [                   NUM_CTRL-1:0] ucode_rd_en,
    input wire                                   ucode_merge,
    input wire                                   ucode_write_accepted,
    input wire                                   log_write_accepted
);

  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire accepted  = s_cmd_valid & s_cmd_ready;
  wire write_acc = accepted & s_cmd_write;
  wire lock_now  = run_lock | cmd_invoke;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // ==========================================================================
  // Lock
  // ==========================================================================
  a_locked_cfg_stable :
  assert property (lock_now |=> $stable(locked_cfg));

  a_no_ucode_read_locked :
  assert property (lock_now |-> ucode_rd_en == '0);

  a_no_ucode_merge_locked :
  assert property (ucode_merge |-> !lock_now);

  // ==========================================================================
  // Command pulses
  // ==========================================================================
  a_invoke_one_cycle :
  assert property (cmd_invoke |=> !cmd_invoke);

  a_invoke_from_write :
  assert property (cmd_invoke |-> $past(write_acc && !run_lock));

  a_abort_from_write :
  assert property (cmd_abort |-> $past(write_acc));

  a_release_from_write :
  assert property ((|cmd_release) |-> $past(write_acc));

  a_release_when_paused :
  assert property ((|cmd_release) |-> (cmd_release & ~$past(st_paused)) == '0);

  a_invoke_abort_apart :
  assert property (!(cmd_invoke && cmd_abort));

  // ==========================================================================
  // Response
  // ==========================================================================
  a_response_after_two :
  assert property (accepted |-> ##2 s_cmd_rvalid);

  a_response_has_request :
  assert property (s_cmd_rvalid |-> $past(accepted, 2));

  a_rerr_with_rvalid :
  assert property (s_cmd_rerr |-> s_cmd_rvalid);

  a_rdata_zero_on_error :
  assert property (s_cmd_rerr |-> s_cmd_rdata == 32'd0);

  a_rdata_zero_idle :
  assert property (!s_cmd_rvalid |-> s_cmd_rdata == 32'd0);

  a_stall_after_ucode_write :
  assert property (ucode_write_accepted |=> !s_cmd_ready);

  a_stall_after_log_write :
  assert property (log_write_accepted |=> !s_cmd_ready);

  // ==========================================================================
  // Field ranges
  // ==========================================================================
  localparam COL_BITS_W = `SMB_TOPO_COL_BITS_HI - `SMB_TOPO_COL_BITS_LO + 1;

  localparam [COL_BITS_W-1:0] COL_A = `SMB_A_COL_BITS;
  localparam [COL_BITS_W-1:0] COL_B = `SMB_B_COL_BITS;
  localparam [COL_BITS_W-1:0] COL_C = `SMB_C_COL_BITS;
  localparam [COL_BITS_W-1:0] COL_D = `SMB_D_COL_BITS;

  localparam [`SMB_NUM_SHAPES*COL_BITS_W-1:0] COL_BITS = {COL_D, COL_C, COL_B, COL_A};

  genvar c;
  generate
    for (c = 0; c < NUM_CTRL; c = c + 1) begin : g_bg_count
      wire [BG_COUNT_W-1:0] bg_count = cfg_bg_count[c*BG_COUNT_W+:BG_COUNT_W];

      a_bg_count_range :
      assert property (bg_count >= 1 && bg_count <= `SMB_MAX_BG);
    end
  endgenerate

  // the two-port program starts with a write, so it never runs transparent
  genvar g;
  generate
    for (g = 0; g < `SMB_NUM_GROUPS; g = g + 1) begin : g_group
      a_no_transparent_two_port :
      assert property (!(cfg_group_tp[g] &&
                         cfg_group_prog[g*`SMB_PROG_W+:`SMB_PROG_W] == `SMB_PROG_TWO_PORT));

      a_ecc_correct_needs_ecc :
      assert property (!(cfg_group_ecc_corr[g] && !cfg_group_ecc[g]));

      // a transparent group never sweeps
      a_no_transparent_margin :
      assert property (!(cfg_group_tp[g] &&
                         cfg_group_margin[g*`SMB_MARGIN_STEPS+:`SMB_MARGIN_STEPS] != '0));
    end
  endgenerate

  a_margin_gap_range :
  assert property (cfg_margin_gap >= `SMB_MGN_GAP_MIN && cfg_margin_gap <= `SMB_MGN_GAP_MAX);

  // a refused GROUP_CFG write leaves every field of every group as it was
  a_group_cfg_refused_no_effect :
  assert property (group_cfg_refused |=> $stable(group_cfg));

  genvar s;
  generate
    for (s = 0; s < `SMB_NUM_SHAPES; s = s + 1) begin : g_topo
      a_col_bits_fixed :
      assert property (cfg_topo[s*TOPO_W+`SMB_TOPO_COL_BITS_LO+:COL_BITS_W] ==
                       COL_BITS[s*COL_BITS_W+:COL_BITS_W]);
    end
  endgenerate

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_csr smb_csr_checker #(
    .NUM_CTRL  (NUM_CTRL),
    .CFG_W     (`SMB_BUDGET_W + `SMB_NUM_GROUPS * (4 + `SMB_CTRL_W + `SMB_PROG_W + STEPS) +
                NI * (1 + `SMB_GROUP_W + `SMB_WEIGHT_W) +
                NUM_CTRL * (BG_COUNT_W + BG_LIST_W + LFSR_W) + `SMB_NUM_SHAPES * TOPO_W +
                `SMB_NUM_SHAPES * `SMB_MARGIN_TABLE_W + `SMB_MGN_GAP_W),
    .TOPO_W    (TOPO_W),
    .BG_COUNT_W(BG_COUNT_W),
    .GCFG_W    (`SMB_NUM_GROUPS * (3 + `SMB_CTRL_W + `SMB_PROG_W + STEPS))
) u_csr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_ready(s_cmd_ready),
    .s_cmd_write(s_cmd_write),
    .s_cmd_rvalid(s_cmd_rvalid),
    .s_cmd_rdata(s_cmd_rdata),
    .s_cmd_rerr(s_cmd_rerr),
    .run_lock(run_lock),
    .cmd_invoke(cmd_invoke),
    .cmd_abort(cmd_abort),
    .cmd_release(cmd_release),
    .st_paused(st_paused),
    .locked_cfg({
      cfg_budget,
      cfg_group_enable,
      cfg_group_ctrl,
      cfg_group_prog,
      cfg_group_tp,
      cfg_group_ecc,
      cfg_group_ecc_corr,
      cfg_inst_en,
      cfg_inst_group,
      cfg_inst_weight,
      cfg_bg_count,
      cfg_bg_list,
      cfg_lfsr_seed,
      cfg_topo,
      cfg_group_margin,
      cfg_margin,
      cfg_margin_gap
    }),
    .cfg_topo(cfg_topo),
    .cfg_bg_count(cfg_bg_count),
    .cfg_group_prog(cfg_group_prog),
    .cfg_group_tp(cfg_group_tp),
    .cfg_group_ecc(cfg_group_ecc),
    .cfg_group_ecc_corr(cfg_group_ecc_corr),
    .cfg_group_margin(cfg_group_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .group_cfg({
      cfg_group_ctrl,
      cfg_group_prog,
      cfg_group_tp,
      cfg_group_ecc,
      cfg_group_ecc_corr,
      cfg_group_margin
    }),
    .group_cfg_refused(s_cmd_valid & s_cmd_ready & s_cmd_write & hit_gcfg & write_err),
    .ucode_rd_en(ucode_rd_en),
    .ucode_merge(u_ucode.pend_write_reg),
    .ucode_write_accepted(s_cmd_valid & s_cmd_ready & s_cmd_write & (|ucode_rd_en)),
    .log_write_accepted(blk_req[`SMB_BLK_LOG] & s_cmd_write)
);
