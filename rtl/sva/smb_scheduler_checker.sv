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
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_tp,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc_corr,
    input wire [      `SMB_NUM_GROUPS*`SMB_MARGIN_STEPS-1:0] cfg_group_margin,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    input wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,
    input wire                                               cmd_abort,
    input wire                                               mgn_busy,
    input wire [                               NUM_CTRL-1:0] ctl_start,
    input wire [                  NUM_CTRL*`SMB_GROUP_W-1:0] ctl_group,
    input wire [                               NUM_CTRL-1:0] ctl_tp,
    input wire [                               NUM_CTRL-1:0] ctl_ecc,
    input wire [                               NUM_CTRL-1:0] ctl_ecc_corr,
    input wire [             NUM_CTRL*`SMB_MARGIN_STEPS-1:0] ctl_margin,
    input wire [               NUM_CTRL*`SMB_NUM_SHAPES-1:0] ctl_lane_en,
    input wire                                               ctl_abort,
    input wire [                               NUM_CTRL-1:0] ctl_busy,
    input wire [                               NUM_CTRL-1:0] ctl_done,
    input wire [                               NUM_CTRL-1:0] ctl_error,
    input wire [                               NUM_CTRL-1:0] ctl_defer,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_active,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_sel,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_restored,
    input wire                                               clear_fail,
    input wire                                               run_busy,
    input wire                                               run_done,
    input wire                                               run_fail,
    input wire                                               invoke_pending,
    input wire [                          `SMB_BUDGET_W-1:0] active_weight,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_done,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_fail,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_error,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_aborted,
    input wire [                        `SMB_NUM_GROUPS-1:0] group_started
);

  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NG = `SMB_NUM_GROUPS;
  localparam NC = NUM_CTRL;
  localparam GW = `SMB_GROUP_W;
  localparam CW = `SMB_CTRL_W;
  localparam NS = `SMB_NUM_SHAPES;
  localparam WW = `SMB_WEIGHT_W;
  localparam MW = `SMB_MARGIN_STEPS;

  // ==========================================================================
  // Reference bookkeeping
  // ==========================================================================
  // Group weights are summed here straight from the instance table, and a
  // group holds its weight from its start until its controller reports done.
  reg [  31:0] group_weight [0:NG-1];
  reg [NI-1:0] group_member [0:NG-1];
  reg [  31:0] held_weight;

  reg [NI-1:0] tp_member;
  reg [NI-1:0] standard_member;

  reg [NC-1:0] outstanding_reg;
  reg [GW-1:0] outstanding_group_reg [0:NC-1];
  reg [   4:0] abort_age_reg;
  reg          abort_wait_reg;

  // Controllers that kept their transparent group past the abort. A
  // controller takes defer from the cycle before it sees the abort.
  reg [NC-1:0] deferred_reg;
  reg [NC-1:0] defer_last_reg;
  reg [NI-1:0] deferred_member;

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

    for (i = 0; i < NI; i = i + 1) begin
      tp_member[i]       = cfg_inst_en[i] && cfg_group_tp[cfg_inst_group[i*GW+:GW]];
      standard_member[i] = cfg_inst_en[i] && !cfg_group_tp[cfg_inst_group[i*GW+:GW]];
    end

    deferred_member = {NI{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (deferred_reg[c]) begin
        deferred_member = deferred_member | group_member[outstanding_group_reg[c]];
      end
    end
  end

  always @(posedge clk) begin : reference_state
    integer c;

    if (!rst_n) begin
      outstanding_reg <= {NC{1'b0}};
      abort_wait_reg  <= 1'b0;
      abort_age_reg   <= 5'd0;
      deferred_reg    <= {NC{1'b0}};
      defer_last_reg  <= {NC{1'b0}};
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (ctl_start[c]) begin
          outstanding_reg[c]       <= 1'b1;
          outstanding_group_reg[c] <= ctl_group[c*GW+:GW];
        end else if (ctl_done[c] || !run_busy || (cmd_abort && run_busy)) begin
          outstanding_reg[c] <= 1'b0;
        end
      end

      // The abort bound counts from the later of the abort and the cycle in
      // which the last deferred controller drops busy.
      if (run_done) begin
        abort_wait_reg <= 1'b0;
        abort_age_reg  <= 5'd0;
      end else if (cmd_abort && run_busy) begin
        abort_wait_reg <= 1'b1;
        abort_age_reg  <= 5'd1;
      end else if (abort_wait_reg && |(deferred_reg & ctl_busy)) begin
        abort_age_reg <= 5'd1;
      end else if (abort_wait_reg && abort_age_reg != 5'd31) begin
        abort_age_reg <= abort_age_reg + 5'd1;
      end

      deferred_reg   <= (deferred_reg & ctl_busy) |
                        ({NC{ctl_abort && abort_wait_reg}} & defer_last_reg & ctl_busy);
      defer_last_reg <= ctl_defer;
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

      a_start_test_active :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> (inst_test_active & start_members) == start_members);

      a_start_tp :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> ctl_tp[gc] == cfg_group_tp[start_group]);

      a_start_ecc :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> ctl_ecc[gc] == cfg_group_ecc[start_group] &&
                            ctl_ecc_corr[gc] == cfg_group_ecc_corr[start_group]);

      a_start_margin :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] |-> ctl_margin[gc*MW+:MW] == cfg_group_margin[start_group*MW+:MW]);

      // the start fields stay with the controller until its next start
      a_start_fields_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_start[gc] || $stable({ctl_tp[gc], ctl_ecc[gc], ctl_ecc_corr[gc],
                                    ctl_margin[gc*MW+:MW]}));

      a_done_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_done[gc] && !ctl_error[gc] && outstanding_reg[gc] && !ctl_start[gc] && run_busy
          |=> group_done[outstanding_group_reg[gc]]);

      a_error_reported :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_done[gc] && ctl_error[gc] && outstanding_reg[gc] && !ctl_start[gc] && run_busy
          |=> group_error[outstanding_group_reg[gc]] && group_done[outstanding_group_reg[gc]]);

      a_done_clears_test_active :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_done[gc] && outstanding_reg[gc] && !ctl_start[gc] && run_busy
          |=> (inst_test_active & group_member[outstanding_group_reg[gc]]) == 0);

      // only a transparent group reports a rule error, and only with done
      a_error_with_done :
      assert property (@(posedge clk) disable iff (!rst_n) ctl_error[gc] |-> ctl_done[gc]);

      a_error_transparent :
      assert property (@(posedge clk) disable iff (!rst_n)
          ctl_error[gc] && outstanding_reg[gc] |-> ctl_tp[gc]);

      // a deferred controller keeps its members in test until busy drops
      a_defer_keeps_members :
      assert property (@(posedge clk) disable iff (!rst_n)
          deferred_reg[gc] && ctl_busy[gc] |->
          (inst_test_active & inst_test_sel & group_member[outstanding_group_reg[gc]]) ==
          group_member[outstanding_group_reg[gc]] && run_busy && !run_done);

      a_defer_ends_with_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          deferred_reg[gc] && !ctl_busy[gc]
          |=> (inst_test_active & group_member[outstanding_group_reg[gc]]) == 0);
    end
  endgenerate

  // ==========================================================================
  // Test active, collar select and restored
  // ==========================================================================
  // The collar select rises one cycle after test_active and falls with it.
  a_sel_within_active :
  assert property (@(posedge clk) disable iff (!rst_n) (inst_test_sel & ~inst_test_active) == 0);

  a_sel_follows_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) |-> inst_test_sel == (inst_test_active & $past(inst_test_active)));

  a_active_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run_busy |-> inst_test_active == 0);

  // Standard members leave test in the abort cycle as before, transparent
  // members one cycle later unless their controller deferred.
  a_abort_standard :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctl_abort |-> (inst_test_active & standard_member) == 0);

  a_abort_transparent :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(ctl_abort) && $past(rst_n) |-> (inst_test_active & ~deferred_member) == 0);

  genvar gi;
  generate
    for (gi = 0; gi < NI; gi = gi + 1) begin : g_inst
      a_restored_member :
      assert property (@(posedge clk) disable iff (!rst_n)
          inst_restored[gi] |-> $past(rst_n) && $past(tp_member[gi]) &&
                                $past(inst_test_active[gi]) && !inst_test_active[gi]);

      a_restored_pulse :
      assert property (@(posedge clk) disable iff (!rst_n)
          $past(rst_n) && $past(tp_member[gi]) && $fell(inst_test_active[gi])
          |-> inst_restored[gi]);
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

  // done waits for the margin exit gap of every collar
  a_done_after_margin :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(run_done) && $past(rst_n) |-> !$past(mgn_busy));

  a_busy_not_done :
  assert property (@(posedge clk) disable iff (!rst_n) run_busy |-> !run_done);

  a_fail_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      run_done && $past(run_done) |-> run_fail == $past(run_fail));

  a_pending_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) invoke_pending |-> run_busy);

  a_test_sel_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !run_busy |-> inst_test_sel == 0);

  // A rule error is done and never failed or aborted. An over-budget group
  // never starts and is never done.
  a_error_not_aborted :
  assert property (@(posedge clk) disable iff (!rst_n) (group_error & group_aborted) == 0);

  a_error_not_failed :
  assert property (@(posedge clk) disable iff (!rst_n) (group_error & group_fail) == 0);

  a_error_done_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      (group_error & group_done & ~group_started) == 0);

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
    .cfg_group_tp    (cfg_group_tp),
    .cfg_group_ecc   (cfg_group_ecc),
    .cfg_group_ecc_corr(cfg_group_ecc_corr),
    .cfg_group_margin(cfg_group_margin),
    .cfg_inst_en     (cfg_inst_en),
    .cfg_inst_group  (cfg_inst_group),
    .cfg_inst_weight (cfg_inst_weight),
    .cmd_abort       (cmd_abort),
    .mgn_busy        (mgn_busy),
    .ctl_start       (ctl_start),
    .ctl_group       (ctl_group),
    .ctl_tp          (ctl_tp),
    .ctl_ecc         (ctl_ecc),
    .ctl_ecc_corr    (ctl_ecc_corr),
    .ctl_margin      (ctl_margin),
    .ctl_lane_en     (ctl_lane_en),
    .ctl_abort       (ctl_abort),
    .ctl_busy        (ctl_busy),
    .ctl_done        (ctl_done),
    .ctl_error       (ctl_error),
    .ctl_defer       (ctl_defer),
    .inst_test_active(inst_test_active),
    .inst_test_sel   (inst_test_sel),
    .inst_restored   (inst_restored),
    .clear_fail      (clear_fail),
    .run_busy        (run_busy),
    .run_done        (run_done),
    .run_fail        (run_fail),
    .invoke_pending  (invoke_pending),
    .active_weight   (active_weight),
    .group_done      (group_done),
    .group_fail      (group_fail),
    .group_error     (group_error),
    .group_aborted   (group_aborted),
    .group_started   (group_started)
);
