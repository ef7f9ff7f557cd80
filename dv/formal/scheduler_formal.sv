// ============================================================================
// scheduler_formal.sv : formal properties of the group scheduler budget
// ============================================================================
`include "smb_defs.vh"

module scheduler_formal #(
    parameter NUM_A = 1,
    parameter NUM_B = 1,
    parameter NUM_C = 1,
    parameter NUM_D = 1
) (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire [                          `SMB_BUDGET_W-1:0] cfg_budget,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_enable,
    input wire [            `SMB_NUM_GROUPS*`SMB_CTRL_W-1:0] cfg_group_ctrl,
    input wire [            `SMB_NUM_GROUPS*`SMB_PROG_W-1:0] cfg_group_prog,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    input wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,
    input wire                                               cmd_invoke,
    input wire                                               cmd_abort,
    input wire                                               run_busy,
    input wire [                          `SMB_BUDGET_W-1:0] active_weight,
    input wire [                          `SMB_NUM_CTRL-1:0] ctl_start,
    input wire [                                        2:0] state,
    input wire [                          `SMB_BUDGET_W-1:0] headroom,
    input wire [            `SMB_NUM_CTRL*`SMB_BUDGET_W-1:0] ctrl_weight,
    input wire [                          `SMB_NUM_CTRL-1:0] ctrl_hold,
    input wire [                          `SMB_NUM_CTRL-1:0] ctrl_run,
    input wire [                          `SMB_NUM_CTRL-1:0] release_pending,
    input wire [                          `SMB_NUM_CTRL-1:0] win
);

  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NG = `SMB_NUM_GROUPS;
  localparam NC = `SMB_NUM_CTRL;
  localparam BW = `SMB_BUDGET_W;

  localparam [2:0] ST_IDLE  = 3'd0;
  localparam [2:0] ST_HELD  = 3'd1;
  localparam [2:0] ST_RUN   = 3'd4;
  localparam [2:0] ST_DRAIN = 3'd5;

  localparam CFG_W = `SMB_BUDGET_W + NG * (1 + `SMB_CTRL_W + `SMB_PROG_W) +
                     NI * (1 + `SMB_GROUP_W + `SMB_WEIGHT_W);

  wire [CFG_W-1:0] cfg = {
    cfg_budget,
    cfg_group_enable,
    cfg_group_ctrl,
    cfg_group_prog,
    cfg_inst_en,
    cfg_inst_group,
    cfg_inst_weight
  };

  // ==========================================================================
  // History
  // ==========================================================================
  reg             init_reg = 1'b1;
  reg [CFG_W-1:0] cfg_reg;
  reg             start_reg;

  always @(posedge clk) begin
    init_reg  <= 1'b0;
    cfg_reg   <= cfg;
    start_reg <= rst_n & (|ctl_start);
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The configuration is locked while the run is busy, and the register
  // file never gives invoke and abort in one cycle.
  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end else begin
      assume (!run_busy || cfg == cfg_reg);
      assume (!(cmd_invoke && cmd_abort));
    end
  end

  // ==========================================================================
  // Held weight
  // ==========================================================================
  reg [BW+1:0] held_weight;

  always @(*) begin : held_sum
    integer c;
    held_weight = {(BW + 2) {1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (ctrl_hold[c]) begin
        held_weight = held_weight + {2'b00, ctrl_weight[c*BW+:BW]};
      end
    end
  end

  wire accounting = (state >= ST_HELD) && (state <= ST_RUN);

  // ==========================================================================
  // Admission
  // ==========================================================================
  // The budget task takes the one-winner result of the admission task as
  // an assumption, with the candidate registers cut free, so that it needs
  // none of the group scan and candidate logic.
  always @(*) begin
    if (!init_reg && rst_n) begin
`ifdef BUDGET_CHECK
      assume ((win & (win - 1'b1)) == 0);
`else
      h_win_onehot : assert ((win & (win - 1'b1)) == 0);
      a_start_onehot : assert ((ctl_start & (ctl_start - 1'b1)) == 0);
      a_start_spacing : assert (!(start_reg && |ctl_start));
`endif
    end
  end

  // ==========================================================================
  // Budget
  // ==========================================================================
  // The h_ assertions tie the headroom register to the weights it holds
  // back, which the induction needs.
`ifdef BUDGET_CHECK
  always @(*) begin
    if (!init_reg && rst_n) begin
      h_busy_state : assert (run_busy == (state != ST_IDLE));
      h_state_range : assert (state <= ST_DRAIN);
      h_headroom : assert (!run_busy || headroom <= cfg_budget);
      h_held_sum : assert (!accounting || held_weight + {2'b00, headroom} == {2'b00, cfg_budget});
      h_idle_free : assert (accounting || (ctrl_hold == 0 && ctrl_run == 0 && release_pending == 0));
      h_run_held : assert ((ctrl_run & ~ctrl_hold) == 0);
      h_release_held : assert ((release_pending & ~ctrl_hold) == 0);
      h_run_release : assert ((ctrl_run & release_pending) == 0);
      a_active_in_budget : assert (!(run_busy && active_weight > cfg_budget));
    end
  end
`endif

endmodule

bind smb_scheduler scheduler_formal #(
    .NUM_A(NUM_A),
    .NUM_B(NUM_B),
    .NUM_C(NUM_C),
    .NUM_D(NUM_D)
) u_scheduler_formal (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_budget      (cfg_budget),
    .cfg_group_enable(cfg_group_enable),
    .cfg_group_ctrl  (cfg_group_ctrl),
    .cfg_group_prog  (cfg_group_prog),
    .cfg_inst_en     (cfg_inst_en),
    .cfg_inst_group  (cfg_inst_group),
    .cfg_inst_weight (cfg_inst_weight),
    .cmd_invoke      (cmd_invoke),
    .cmd_abort       (cmd_abort),
    .run_busy        (run_busy),
    .active_weight   (active_weight),
    .ctl_start       (ctl_start),
    .state           (state_reg),
    .headroom        (headroom_reg),
    .ctrl_weight     (ctrl_weight_reg),
    .ctrl_hold       (ctrl_hold_reg),
    .ctrl_run        (ctrl_run_reg),
    .release_pending (release_reg),
    .win             (win)
);
