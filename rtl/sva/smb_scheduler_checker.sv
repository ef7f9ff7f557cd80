// ============================================================================
// smb_scheduler_checker.sv : bound assertions for the group scheduler
// ============================================================================
`include "smb_defs.vh"

module smb_scheduler_checker #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input wire                                               clk,
    input wire                                               rst_n,
    input wire [                          `SMB_BUDGET_W-1:0] cfg_budget,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_enable,
    input wire [            `SMB_NUM_GROUPS*`SMB_CTRL_W-1:0] cfg_group_ctrl,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    input wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,
    input wire                                               cmd_abort,
    input wire [                               NUM_CTRL-1:0] ctl_start,
    input wire [                  NUM_CTRL*`SMB_GROUP_W-1:0] ctl_group,
    input wire [               NUM_CTRL*`SMB_NUM_SHAPES-1:0] ctl_lane_en,
    input wire                                               ctl_abort,
    input wire [                               NUM_CTRL-1:0] ctl_busy,
    input wire [                               NUM_CTRL-1:0] ctl_done,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_sel,
    input wire                                               clear_fail,
    input wire                                               run_busy,
    input wire                                               run_done,
    input wire                                               run_fail,
    input wire                                               invoke_pending,
    input wire [                          `SMB_BUDGET_W-1:0] active_weight,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_done,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_error
);

  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NG = `SMB_NUM_GROUPS;
  localparam NC = NUM_CTRL;
  localparam GW = `SMB_GROUP_W;
  localparam CW = `SMB_CTRL_W;
  localparam NS = `SMB_NUM_SHAPES;
  localparam WW = `SMB_WEIGHT_W;

  // ==========================================================================
  // Reference bookkeeping
  // ==========================================================================
  // Group weights are summed here straight from the instance table, and a
  // group holds its weight from its start until its controller reports done.
  reg [  31:0] group_weight [0:NG-1];
  reg [NI-1:0] group_member [0:NG-1];
  reg [  31:0] held_weight;

  reg [NC-1:0] outstanding_reg;
  reg [GW-1:0] outstanding_group_reg [0:NC-1];
  reg [   4:0] abort_age_reg;
  reg          abort_wait_reg;

  always @(*) begin : reference_weights
    integer g;
    integer i;
    integer c;

    for (g = 0; g < NG; g = g + 1) begin
      group_weight[g] = 32'd0;
      for (i = 0; i < NI; i = i + 1) begin
        group_member[g][i] = cfg_inst_en[i] && (cfg_inst_group[i*GW+:GW] == g[GW-1:0]);
        if (group_member[g][i]) begin
          group_weight[g] = group_weight[g] + {{(32 - WW) {1'b0}}, cfg_inst_weight[i*WW+:WW]};
        end
      end
    end

    held_weight = 32'd0;
    for (c = 0; c < NC; c = c + 1) begin
      if (outstanding_reg[c]) begin
        held_weight = held_weight + group_weight[outstanding_group_reg[c]];
      end
    end
  end

  always @(posedge clk) begin : reference_state
    integer c;

    if (!rst_n) begin
      outstanding_reg <= {NC{1'b0}};
      abort_wait_reg  <= 1'b0;
      abort_age_reg   <= 5'd0;
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (ctl_start[c]) begin
          outstanding_reg[c]       <= 1'b1;
          outstanding_group_reg[c] <= ctl_group[c*GW+:GW];
        end else if (ctl_done[c] || !run_busy || (cmd_abort && run_busy)) begin
          outstanding_reg[c] <= 1'b0;
        end
      end

      if (run_done) begin
        abort_wait_reg <= 1'b0;
        abort_age_reg  <= 5'd0;
      end else if (cmd_abort && run_busy) begin
        abort_wait_reg <= 1'b1;
        abort_age_reg  <= 5'd1;
      end else if (abort_wait_reg && abort_age_reg != 5'd31) begin
        abort_age_reg <= abort_age_reg + 5'd1;
      end
    end
  end

  // ==========================================================================
  // Budget
  // ==========================================================================
  a_active_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy |-> active_weight <= cfg_budget);

  a_active_zero_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run_busy |-> active_weight == 0);

  a_held_in_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_busy |-> held_weight <= {{(32 - `SMB_BUDGET_W) {1'b0}}, cfg_budget});

  // ==========================================================================
  // Starts
  // ==========================================================================
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctl_start));

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) |ctl_start |=> ~|ctl_start);

  a_start_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) |ctl_start |-> run_busy && !invoke_pending);

  // GROUP_CFG refuses a controller that is not built
  genvar gg;
  generate
    for (gg = 0; gg < NG; gg = gg + 1) begin : g_group
      a_group_ctrl_built :
      assert property (@(posedge clk) disable iff (!rst_n)
          {{(32 - CW) {1'b0}}, cfg_group_ctrl[gg*CW+:CW]} < NC);
    end
  endgenerate

  genvar gc;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_ctrl
      wire [GW-1:0] start_group   = ctl_group[gc*GW+:GW];
      wire [NI-1:0] start_members = group_member[start_group];

      a_start_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> !ctl_busy[gc] && !outstanding_reg[gc]);

      a_start_group_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> cfg_group_enable[start_group] && !group_error[start_group]
                            && cfg_group_ctrl[start_group*CW+:CW] == gc);

      a_start_lanes :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> ctl_lane_en[gc*NS+:NS] != 0);

      a_start_test_sel :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> (inst_test_sel & start_members) == start_members);

      a_done_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_done[gc] && outstanding_reg[gc] && !ctl_start[gc] && run_busy
          |=> group_done[outstanding_group_reg[gc]]);

      a_done_clears_test_sel :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_done[gc] && outstanding_reg[gc] && !ctl_start[gc] && run_busy
          |=> (inst_test_sel & group_member[outstanding_group_reg[gc]]) == 0);
    end
  endgenerate

  // ==========================================================================
  // Run status
  // ==========================================================================
  // a one-cycle reset clears busy without done, so the cycle after a reset
  // is left out
  a_busy_falls_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $fell(run_busy) && $past(rst_n) |-> $rose(run_done));

  a_done_rises_with_busy_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(run_done) |-> $fell(run_busy));

  a_busy_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy |-> !run_done);

  a_fail_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done && $past(run_done) |-> run_fail == $past(run_fail));

  a_pending_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) invoke_pending |-> run_busy);

  a_test_sel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run_busy |-> inst_test_sel == 0);

  a_clear_fail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) clear_fail |=> !clear_fail);

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort);

  a_abort_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_wait_reg |-> abort_age_reg <= `SMB_ABORT_MAX);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_scheduler smb_scheduler_checker #(
    .NUM_CTRL(NUM_CTRL),
    .NUM_A   (NUM_A),
    .NUM_B   (NUM_B),
    .NUM_C   (NUM_C),
    .NUM_D   (NUM_D)
) u_scheduler_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .cfg_budget      (cfg_budget),
    .cfg_group_enable(cfg_group_enable),
    .cfg_group_ctrl  (cfg_group_ctrl),
    .cfg_inst_en     (cfg_inst_en),
    .cfg_inst_group  (cfg_inst_group),
    .cfg_inst_weight (cfg_inst_weight),
    .cmd_abort       (cmd_abort),
    .ctl_start       (ctl_start),
    .ctl_group       (ctl_group),
    .ctl_lane_en     (ctl_lane_en),
    .ctl_abort       (ctl_abort),
    .ctl_busy        (ctl_busy),
    .ctl_done        (ctl_done),
    .inst_test_sel   (inst_test_sel),
    .clear_fail      (clear_fail),
    .run_busy        (run_busy),
    .run_done        (run_done),
    .run_fail        (run_fail),
    .invoke_pending  (invoke_pending),
    .active_weight   (active_weight),
    .group_done      (group_done),
    .group_error     (group_error)
);
