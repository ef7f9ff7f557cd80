// ============================================================================
// smb_scheduler.v : group scheduler, power budget and run status
// ============================================================================
`include "smb_defs.vh"

module smb_scheduler #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input wire clk,
    input wire rst_n,

    // configuration, locked while run_busy is high
    input wire [                          `SMB_BUDGET_W-1:0] cfg_budget,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_enable,
    input wire [            `SMB_NUM_GROUPS*`SMB_CTRL_W-1:0] cfg_group_ctrl,
    input wire [            `SMB_NUM_GROUPS*`SMB_PROG_W-1:0] cfg_group_prog,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_tp,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc,
    input wire [                        `SMB_NUM_GROUPS-1:0] cfg_group_ecc_corr,
    input wire [      `SMB_NUM_GROUPS*`SMB_MARGIN_STEPS-1:0] cfg_group_margin,
    input wire [                NUM_A+NUM_B+NUM_C+NUM_D-1:0] cfg_inst_en,
    input wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0] cfg_inst_group,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_WEIGHT_W-1:0] cfg_inst_weight,

    // commands
    input wire cmd_invoke,
    input wire cmd_abort,
    input wire repair_ready,

    // collar fail flags
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_fail,
    input wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_spare_fail,

    // a fail is still on its way to the log or the overflow count
    input wire log_busy,

    // a collar owns its margin pins
    input wire mgn_busy,

    // controllers
    output wire [                  NUM_CTRL-1:0] ctl_start,
    output wire [     NUM_CTRL*`SMB_GROUP_W-1:0] ctl_group,
    output wire [      NUM_CTRL*`SMB_PROG_W-1:0] ctl_prog,
    output wire [                  NUM_CTRL-1:0] ctl_tp,
    output wire [                  NUM_CTRL-1:0] ctl_ecc,
    output wire [                  NUM_CTRL-1:0] ctl_ecc_corr,
    output wire [NUM_CTRL*`SMB_MARGIN_STEPS-1:0] ctl_margin,
    output wire [  NUM_CTRL*`SMB_NUM_SHAPES-1:0] ctl_lane_en,
    output wire                                  ctl_abort,
    input  wire [                  NUM_CTRL-1:0] ctl_busy,
    input  wire [                  NUM_CTRL-1:0] ctl_done,
    input  wire [                  NUM_CTRL-1:0] ctl_error,
    input  wire [                  NUM_CTRL-1:0] ctl_defer,

    // collars
    output wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_active,
    output wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_sel,
    output wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0] inst_ctrl_sel,
    output wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_restored,
    output wire                                             clear_fail,

    // status
    output wire                       run_busy,
    output wire                       run_done,
    output wire                       run_fail,
    output wire                       run_aborted,
    output wire                       run_error,
    output wire                       invoke_pending,
    output wire                       spare_fail_any,
    output wire [  `SMB_BUDGET_W-1:0] active_weight,
    output wire [`SMB_NUM_GROUPS-1:0] group_done,
    output wire [`SMB_NUM_GROUPS-1:0] group_fail,
    output wire [`SMB_NUM_GROUPS-1:0] group_error,
    output wire [`SMB_NUM_GROUPS-1:0] group_aborted,
    output wire [`SMB_NUM_GROUPS-1:0] group_started
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NG = `SMB_NUM_GROUPS;
  localparam NC = NUM_CTRL;
  localparam NS = `SMB_NUM_SHAPES;
  localparam GW = `SMB_GROUP_W;
  localparam CW = `SMB_CTRL_W;
  localparam PW = `SMB_PROG_W;
  localparam WW = `SMB_WEIGHT_W;
  localparam BW = `SMB_BUDGET_W;
  localparam MW = `SMB_MARGIN_STEPS;
  localparam IW = (NI > 1) ? $clog2(NI) : 1;
  // a group names only a built controller, so the bits that address one
  // pick its flags
  localparam SLOT_W = (NC > 1) ? $clog2(NC) : 1;

  localparam integer  LAST_INST = NI - 1;
  localparam [NS-1:0] SHAPE_ONE = 1;

  // Eight drain cycles cover the last test read at the pins (abort + 1), its
  // comparator stages and the fail OR register, with three cycles to spare.
  localparam               DRAIN_W    = 4;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 4'd7;

  localparam               STATE_W  = 3;
  localparam [STATE_W-1:0] ST_IDLE  = 3'd0;
  localparam [STATE_W-1:0] ST_HELD  = 3'd1;
  localparam [STATE_W-1:0] ST_SCAN  = 3'd2;
  localparam [STATE_W-1:0] ST_EVAL  = 3'd3;
  localparam [STATE_W-1:0] ST_RUN   = 3'd4;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd5;

  // ==========================================================================
  // Configuration views
  // ==========================================================================
  reg [GW-1:0] inst_group   [0:NI-1];
  reg [WW-1:0] inst_weight  [0:NI-1];
  reg [NS-1:0] inst_shape   [0:NI-1];
  reg [CW-1:0] group_ctrl   [0:NG-1];
  reg [PW-1:0] group_prog   [0:NG-1];
  reg          group_tp     [0:NG-1];
  reg [NI-1:0] group_member [0:NG-1];
  reg [NG-1:0] ctrl_groups  [0:NC-1];

  always @(*) begin : config_fields
    integer i;
    integer g;

    for (i = 0; i < NI; i = i + 1) begin
      inst_group[i]  = cfg_inst_group[i*GW+:GW];
      inst_weight[i] = cfg_inst_weight[i*WW+:WW];
      if (i < NUM_A) begin
        inst_shape[i] = SHAPE_ONE << `SMB_SHAPE_A;
      end else if (i < NUM_A + NUM_B) begin
        inst_shape[i] = SHAPE_ONE << `SMB_SHAPE_B;
      end else if (i < NUM_A + NUM_B + NUM_C) begin
        inst_shape[i] = SHAPE_ONE << `SMB_SHAPE_C;
      end else begin
        inst_shape[i] = SHAPE_ONE << `SMB_SHAPE_D;
      end
    end
    for (g = 0; g < NG; g = g + 1) begin
      group_ctrl[g] = cfg_group_ctrl[g*CW+:CW];
      group_prog[g] = cfg_group_prog[g*PW+:PW];
      group_tp[g]   = cfg_group_tp[g];
    end
  end

  always @(*) begin : config_masks
    integer i;
    integer g;
    integer c;

    for (g = 0; g < NG; g = g + 1) begin
      for (i = 0; i < NI; i = i + 1) begin
        group_member[g][i] = cfg_inst_en[i] & (inst_group[i] == g[GW-1:0]);
      end
    end
    for (c = 0; c < NC; c = c + 1) begin
      for (g = 0; g < NG; g = g + 1) begin
        ctrl_groups[c][g] = (group_ctrl[g] == c[CW-1:0]);
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [DRAIN_W-1:0] drain_count_reg;
  reg [DRAIN_W-1:0] drain_count_next;

  reg run_busy_reg;
  reg run_busy_next;
  reg run_done_reg;
  reg run_done_next;
  reg run_fail_reg;
  reg run_fail_next;
  reg run_aborted_reg;
  reg run_aborted_next;
  reg run_error_reg;
  reg run_error_next;
  reg invoke_pending_reg;
  reg invoke_pending_next;
  reg clear_fail_reg;
  reg clear_fail_next;
  reg ctl_abort_reg;
  reg ctl_abort_next;
  reg spare_fail_any_reg;
  reg spare_fail_any_next;

  // weight scan
  reg [IW-1:0] scan_index_reg;
  reg [IW-1:0] scan_index_next;
  reg          scan_issue_reg;
  reg          scan_issue_next;
  reg          scan_valid_reg;
  reg          scan_last_reg;
  reg          scan_en_reg;
  reg [GW-1:0] scan_group_reg;
  reg [WW-1:0] scan_weight_reg;
  reg [NS-1:0] scan_shape_reg;

  reg [NG*BW-1:0] group_weight_reg;
  reg [NG*BW-1:0] group_weight_next;
  reg [NG*NS-1:0] group_lanes_reg;
  reg [NG*NS-1:0] group_lanes_next;

  // group status
  reg [NG-1:0] pending_reg;
  reg [NG-1:0] pending_next;
  reg [NG-1:0] group_done_reg;
  reg [NG-1:0] group_done_next;
  reg [NG-1:0] group_fail_reg;
  reg [NG-1:0] group_fail_next;
  reg [NG-1:0] group_fail_live_reg;
  reg [NG-1:0] group_fail_live_next;
  reg [NG-1:0] group_error_reg;
  reg [NG-1:0] group_error_next;
  reg [NG-1:0] group_aborted_reg;
  reg [NG-1:0] group_aborted_next;
  reg [NG-1:0] group_started_reg;
  reg [NG-1:0] group_started_next;

  // admission candidates, one per controller
  reg [   NC-1:0] cand_valid_reg;
  reg [   NC-1:0] cand_valid_next;
  reg [NC*NG-1:0] cand_onehot_reg;
  reg [NC*NG-1:0] cand_onehot_next;
  reg [NC*GW-1:0] cand_group_reg;
  reg [NC*GW-1:0] cand_group_next;
  reg [NC*BW-1:0] cand_weight_reg;
  reg [NC*BW-1:0] cand_weight_next;
  reg [NC*PW-1:0] cand_prog_reg;
  reg [NC*PW-1:0] cand_prog_next;
  reg [   NC-1:0] cand_tp_reg;
  reg [   NC-1:0] cand_tp_next;
  reg [   NC-1:0] cand_ecc_reg;
  reg [   NC-1:0] cand_ecc_next;
  reg [   NC-1:0] cand_ecc_corr_reg;
  reg [   NC-1:0] cand_ecc_corr_next;
  reg [NC*MW-1:0] cand_margin_reg;
  reg [NC*MW-1:0] cand_margin_next;
  reg [NC*NS-1:0] cand_lanes_reg;
  reg [NC*NS-1:0] cand_lanes_next;
  reg [   NI-1:0] cand_member_reg;
  reg [   NI-1:0] cand_member_next;

  // budget
  reg [BW-1:0] headroom_reg;
  reg [BW-1:0] headroom_next;
  reg [BW-1:0] active_weight_reg;
  reg [BW-1:0] active_weight_next;

  // controller slots
  reg [   NC-1:0] start_reg;
  reg [   NC-1:0] start_next;
  reg [NC*GW-1:0] ctl_group_reg;
  reg [NC*GW-1:0] ctl_group_next;
  reg [NC*PW-1:0] ctl_prog_reg;
  reg [NC*PW-1:0] ctl_prog_next;
  reg [   NC-1:0] ctl_tp_reg;
  reg [   NC-1:0] ctl_tp_next;
  reg [   NC-1:0] ctl_ecc_reg;
  reg [   NC-1:0] ctl_ecc_next;
  reg [   NC-1:0] ctl_ecc_corr_reg;
  reg [   NC-1:0] ctl_ecc_corr_next;
  reg [NC*MW-1:0] ctl_margin_reg;
  reg [NC*MW-1:0] ctl_margin_next;
  reg [NC*NS-1:0] ctl_lanes_reg;
  reg [NC*NS-1:0] ctl_lanes_next;
  reg [NC*BW-1:0] ctrl_weight_reg;
  reg [NC*BW-1:0] ctrl_weight_next;
  reg [   NC-1:0] ctrl_run_reg;
  reg [   NC-1:0] ctrl_run_next;
  reg [   NC-1:0] ctrl_hold_reg;
  reg [   NC-1:0] ctrl_hold_next;
  reg [   NC-1:0] release_reg;
  reg [   NC-1:0] release_next;
  reg [   NC-1:0] defer_reg;
  reg [   NC-1:0] defer_next;

  // collar selects
  reg [   NI-1:0] test_active_reg;
  reg [   NI-1:0] test_active_next;
  reg [   NI-1:0] test_sel_reg;
  reg [   NI-1:0] test_sel_next;
  reg [NI*CW-1:0] inst_ctrl_reg;
  reg [NI*CW-1:0] inst_ctrl_next;
  reg [   NI-1:0] inst_tp_reg;
  reg [   NI-1:0] inst_tp_next;
  reg [   NI-1:0] restored_reg;
  reg [   NI-1:0] restored_next;

  // ==========================================================================
  // Commands and run state
  // ==========================================================================
  wire in_idle  = (state_reg == ST_IDLE);
  wire in_held  = (state_reg == ST_HELD);
  wire in_scan  = (state_reg == ST_SCAN);
  wire in_eval  = (state_reg == ST_EVAL);
  wire in_run   = (state_reg == ST_RUN);
  wire in_drain = (state_reg == ST_DRAIN);

  wire invoke_accept = in_idle & cmd_invoke;
  wire abort_request = cmd_abort & (in_held | in_scan | in_eval | in_run);
  wire scan_begin    = (invoke_accept & repair_ready) | (in_held & repair_ready & ~cmd_abort);

  reg [NC-1:0] done_valid;
  reg [NG-1:0] done_set;
  reg [NG-1:0] error_set;
  reg          groups_complete;
  reg          run_complete;
  reg          abort_act;
  reg          run_end;

  // A done with error is a transparent group that broke a program rule. It
  // is done and also in GROUP_ERROR, and never failed.
  always @(*) begin : completion
    integer c;

    done_set  = {NG{1'b0}};
    error_set = {NG{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      done_valid[c] = ctl_done[c] & ctrl_run_reg[c] & in_run;
      if (done_valid[c]) begin
        done_set = done_set | ({{(NG - 1) {1'b0}}, 1'b1} << ctl_group_reg[c*GW+:GW]);
      end
      if (done_valid[c] & ctl_error[c]) begin
        error_set = error_set | ({{(NG - 1) {1'b0}}, 1'b1} << ctl_group_reg[c*GW+:GW]);
      end
    end

    // A completion that finishes the run wins over an abort in the same
    // cycle, and an abort has nothing left to stop while done waits for the
    // log. Done never rises ahead of a fail still on its way to the log.
    // After an abort, done also waits for every deferred controller. Done
    // waits for the margin exit gap of every collar too.
    groups_complete = in_run & ~|(cfg_group_enable & ~(group_done_reg | done_set | group_error_reg));
    run_complete    = groups_complete & ~log_busy & ~mgn_busy;
    abort_act       = abort_request & ~groups_complete;
    run_end         = run_complete |
                      (in_drain & (drain_count_reg == DRAIN_LAST) & ~log_busy & ~mgn_busy &
                       ~|defer_reg);
  end

  always @(*) begin : run_state
    state_next       = state_reg;
    drain_count_next = drain_count_reg;

    case (state_reg)
      ST_IDLE: begin
        if (cmd_invoke) begin
          state_next = repair_ready ? ST_SCAN : ST_HELD;
        end
      end
      ST_HELD: begin
        if (repair_ready) begin
          state_next = ST_SCAN;
        end
      end
      ST_SCAN: begin
        if (scan_last_reg) begin
          state_next = ST_EVAL;
        end
      end
      ST_EVAL: begin
        state_next = ST_RUN;
      end
      ST_RUN: begin
        if (run_complete) begin
          state_next = ST_IDLE;
        end
      end
      ST_DRAIN: begin
        if (drain_count_reg != DRAIN_LAST) begin
          drain_count_next = drain_count_reg + 1'b1;
        end
        if (run_end) begin
          state_next = ST_IDLE;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (abort_act) begin
      state_next       = ST_DRAIN;
      drain_count_next = {DRAIN_W{1'b0}};
    end
  end

  always @(*) begin : run_flags
    run_busy_next       = run_busy_reg;
    run_done_next       = run_done_reg;
    run_aborted_next    = run_aborted_reg;
    invoke_pending_next = invoke_pending_reg;

    if (invoke_accept) begin
      run_busy_next       = 1'b1;
      run_done_next       = 1'b0;
      run_aborted_next    = 1'b0;
      invoke_pending_next = ~repair_ready;
    end
    if (scan_begin | abort_act) begin
      invoke_pending_next = 1'b0;
    end
    if (run_end) begin
      run_busy_next    = 1'b0;
      run_done_next    = 1'b1;
      run_aborted_next = in_drain;
    end

    clear_fail_next = scan_begin;
    ctl_abort_next  = abort_act;

    // Hide the old sticky spare fails until the collars have seen clear_fail.
    spare_fail_any_next = |inst_spare_fail & ~(invoke_accept | invoke_pending_reg | clear_fail_reg);
  end

  // ==========================================================================
  // Weight scan
  // ==========================================================================
  // One instance per cycle. Stage 1 registers the instance fields, stage 2
  // adds the weight into the accumulator of its group through one adder.
  reg [BW-1:0] scan_sum;

  always @(*) begin : scan_control
    scan_index_next = scan_index_reg;
    scan_issue_next = scan_issue_reg;

    if (scan_begin) begin
      scan_index_next = {IW{1'b0}};
      scan_issue_next = 1'b1;
    end else if (scan_issue_reg) begin
      scan_index_next = scan_index_reg + 1'b1;
      if (scan_index_reg == LAST_INST[IW-1:0]) begin
        scan_issue_next = 1'b0;
      end
    end
    if (abort_act) begin
      scan_issue_next = 1'b0;
    end
  end

  always @(*) begin : scan_accumulate
    group_weight_next = group_weight_reg;
    group_lanes_next  = group_lanes_reg;
    scan_sum          = group_weight_reg[scan_group_reg*BW+:BW] +
                        {{(BW - WW) {1'b0}}, scan_weight_reg};

    if (invoke_accept) begin
      group_weight_next = {(NG * BW) {1'b0}};
      group_lanes_next  = {(NG * NS) {1'b0}};
    end else if (scan_valid_reg & scan_en_reg) begin
      group_weight_next[scan_group_reg*BW+:BW] = scan_sum;
      group_lanes_next[scan_group_reg*NS+:NS]  = group_lanes_reg[scan_group_reg*NS+:NS] |
                                                 scan_shape_reg;
    end
  end

  // ==========================================================================
  // Admission stage 1 : candidate per controller
  // ==========================================================================
  // The candidate of a controller is its lowest-numbered pending group, which
  // gives banked invocation in ascending group order.
  reg [NG-1:0] cand_mask;
  reg [NG-1:0] cand_first;
  reg [NG-1:0] cand_all;

  always @(*) begin : candidate
    integer i;
    integer g;
    integer c;

    cand_valid_next    = {NC{1'b0}};
    cand_onehot_next   = {(NC * NG) {1'b0}};
    cand_group_next    = {(NC * GW) {1'b0}};
    cand_weight_next   = {(NC * BW) {1'b0}};
    cand_prog_next     = {(NC * PW) {1'b0}};
    cand_tp_next       = {NC{1'b0}};
    cand_ecc_next      = {NC{1'b0}};
    cand_ecc_corr_next = {NC{1'b0}};
    cand_margin_next   = {(NC * MW) {1'b0}};
    cand_lanes_next    = {(NC * NS) {1'b0}};
    cand_all           = {NG{1'b0}};

    for (c = 0; c < NC; c = c + 1) begin
      cand_mask  = pending_reg & ctrl_groups[c];
      cand_first = cand_mask & (~cand_mask + 1'b1);

      cand_valid_next[c]         = |cand_mask;
      cand_onehot_next[c*NG+:NG] = cand_first;
      cand_tp_next[c]            = |(cand_first & cfg_group_tp);
      cand_ecc_next[c]           = |(cand_first & cfg_group_ecc);
      cand_ecc_corr_next[c]      = |(cand_first & cfg_group_ecc_corr);
      cand_all                   = cand_all | cand_first;
      for (g = 0; g < NG; g = g + 1) begin
        cand_group_next[c*GW+:GW]  = cand_group_next[c*GW+:GW] |
                                     ({GW{cand_first[g]}} & g[GW-1:0]);
        cand_weight_next[c*BW+:BW] = cand_weight_next[c*BW+:BW] |
                                     ({BW{cand_first[g]}} & group_weight_reg[g*BW+:BW]);
        cand_prog_next[c*PW+:PW]   = cand_prog_next[c*PW+:PW] |
                                     ({PW{cand_first[g]}} & group_prog[g]);
        cand_margin_next[c*MW+:MW] = cand_margin_next[c*MW+:MW] |
                                     ({MW{cand_first[g]}} & cfg_group_margin[g*MW+:MW]);
        cand_lanes_next[c*NS+:NS]  = cand_lanes_next[c*NS+:NS] |
                                     ({NS{cand_first[g]}} & group_lanes_reg[g*NS+:NS]);
      end
    end

    for (i = 0; i < NI; i = i + 1) begin
      cand_member_next[i] = cfg_inst_en[i] & cand_all[inst_group[i]];
    end
  end

  // ==========================================================================
  // Admission stage 2 : budget check and start
  // ==========================================================================
  // The headroom minus each candidate weight is formed in parallel. Its
  // borrow is the fit test and its value is the new headroom of a start.
  reg [  BW:0] fit_diff       [0:NC-1];
  reg [NC-1:0] eligible;
  reg [NC-1:0] win;
  reg [NG-1:0] start_set;
  reg [BW-1:0] start_headroom;
  reg [NC-1:0] release_first;
  reg [BW-1:0] release_weight;

  always @(*) begin : admission
    integer c;
    integer d;

    for (c = 0; c < NC; c = c + 1) begin
      fit_diff[c] = {1'b0, headroom_reg} - {1'b0, cand_weight_reg[c*BW+:BW]};
      eligible[c] = in_run & ~cmd_abort & ~|start_reg & cand_valid_reg[c]
                  & ~ctl_busy[c] & ~ctrl_hold_reg[c] & ~fit_diff[c][BW];
    end

    // lowest group number among the eligible candidates
    for (c = 0; c < NC; c = c + 1) begin
      win[c] = eligible[c];
      for (d = 0; d < NC; d = d + 1) begin
        if ((d != c) && eligible[d] && (cand_group_reg[d*GW+:GW] < cand_group_reg[c*GW+:GW])) begin
          win[c] = 1'b0;
        end
      end
    end

    start_set      = {NG{1'b0}};
    start_headroom = {BW{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (win[c]) begin
        start_set      = start_set | cand_onehot_reg[c*NG+:NG];
        start_headroom = start_headroom | fit_diff[c][BW-1:0];
      end
    end

    release_first  = release_reg & (~release_reg + 1'b1);
    release_weight = {BW{1'b0}};
    for (c = 0; c < NC; c = c + 1) begin
      if (release_first[c]) begin
        release_weight = release_weight | ctrl_weight_reg[c*BW+:BW];
      end
    end
  end

  // ==========================================================================
  // Budget and controller slots
  // ==========================================================================
  // A start and a weight release never update the headroom in the same
  // cycle, so one adder serves each. A release waits while a start is taken,
  // and starts are two cycles apart, so a release is never held off for long.
  always @(*) begin : budget
    integer c;

    headroom_next     = headroom_reg;
    start_next        = win;
    ctl_group_next    = ctl_group_reg;
    ctl_prog_next     = ctl_prog_reg;
    ctl_tp_next       = ctl_tp_reg;
    ctl_ecc_next      = ctl_ecc_reg;
    ctl_ecc_corr_next = ctl_ecc_corr_reg;
    ctl_margin_next   = ctl_margin_reg;
    ctl_lanes_next    = ctl_lanes_reg;
    ctrl_weight_next  = ctrl_weight_reg;
    ctrl_run_next     = ctrl_run_reg & ~done_valid;
    ctrl_hold_next    = ctrl_hold_reg;
    release_next      = release_reg | done_valid;

    for (c = 0; c < NC; c = c + 1) begin
      if (win[c]) begin
        ctl_group_next[c*GW+:GW]   = cand_group_reg[c*GW+:GW];
        ctl_prog_next[c*PW+:PW]    = cand_prog_reg[c*PW+:PW];
        ctl_tp_next[c]             = cand_tp_reg[c];
        ctl_ecc_next[c]            = cand_ecc_reg[c];
        ctl_ecc_corr_next[c]       = cand_ecc_corr_reg[c];
        ctl_margin_next[c*MW+:MW]  = cand_margin_reg[c*MW+:MW];
        ctl_lanes_next[c*NS+:NS]   = cand_lanes_reg[c*NS+:NS];
        ctrl_weight_next[c*BW+:BW] = cand_weight_reg[c*BW+:BW];
      end
    end

    if (|win) begin
      headroom_next  = start_headroom;
      ctrl_run_next  = ctrl_run_next | win;
      ctrl_hold_next = ctrl_hold_reg | win;
    end else if (|release_reg) begin
      headroom_next  = headroom_reg + release_weight;
      ctrl_hold_next = ctrl_hold_reg & ~release_first;
      release_next   = release_next & ~release_first;
    end

    if (invoke_accept) begin
      headroom_next = cfg_budget;
    end
    if (run_end | abort_act) begin
      ctrl_run_next  = {NC{1'b0}};
      ctrl_hold_next = {NC{1'b0}};
      release_next   = {NC{1'b0}};
    end

    // The displayed weight trails the headroom register by one cycle. The
    // headroom is loaded at the invoke, so the first busy cycle shows zero.
    active_weight_next = (run_busy_reg & run_busy_next) ? (cfg_budget - headroom_reg) : {BW{1'b0}};
  end

  // ==========================================================================
  // Group status
  // ==========================================================================
  reg [NG-1:0] over_budget;
  reg [NG-1:0] empty_group;
  reg [NG-1:0] fail_track;

  always @(*) begin : group_status
    integer g;

    for (g = 0; g < NG; g = g + 1) begin
      over_budget[g]          = group_weight_reg[g*BW+:BW] > cfg_budget;
      empty_group[g]          = ~|group_lanes_reg[g*NS+:NS];
      group_fail_live_next[g] = |(inst_fail & group_member[g]);
    end

    pending_next       = pending_reg & ~start_set;
    group_done_next    = group_done_reg;
    group_error_next   = group_error_reg;
    group_aborted_next = group_aborted_reg;
    group_started_next = group_started_reg | start_set;
    run_error_next     = run_error_reg | (|error_set);

    if (invoke_accept) begin
      pending_next       = {NG{1'b0}};
      group_done_next    = {NG{1'b0}};
      group_error_next   = {NG{1'b0}};
      group_aborted_next = {NG{1'b0}};
      group_started_next = {NG{1'b0}};
      run_error_next     = 1'b0;
    end

    if (in_eval & ~abort_act) begin
      group_error_next = cfg_group_enable & over_budget;
      group_done_next  = cfg_group_enable & ~over_budget & empty_group;
      pending_next     = cfg_group_enable & ~over_budget & ~empty_group;
      run_error_next   = |(cfg_group_enable & over_budget);
    end

    group_done_next  = group_done_next | done_set;
    group_error_next = group_error_next | error_set;

    if (abort_act) begin
      pending_next       = {NG{1'b0}};
      group_aborted_next = cfg_group_enable & ~group_done_next & ~group_error_next;
    end

    // Fails follow every started group until it is done or the run ends. A
    // group that broke a transparent rule compares nothing and never fails.
    fail_track      = {NG{in_run | in_drain}} & group_started_reg & ~group_done_reg & ~error_set;
    group_fail_next = group_fail_reg | (group_fail_live_reg & fail_track);
    run_fail_next   = (in_run | in_drain) ? |group_fail_next : run_fail_reg;

    if (invoke_accept) begin
      group_fail_next = {NG{1'b0}};
      run_fail_next   = 1'b0;
    end
  end

  // ==========================================================================
  // Deferred abort
  // ==========================================================================
  // A controller defers the abort when it shows defer in the cycle the
  // abort acts here, one cycle before it sees the abort, and keeps its busy
  // until its deferred lanes have stopped. Its members stay in test until
  // then, and every other group is freed as a standard one.
  always @(*) begin : deferral
    if (abort_act) begin
      defer_next = ctrl_run_reg & ctl_tp_reg & ~done_valid & ctl_defer;
    end else begin
      defer_next = defer_reg & ctl_busy;
    end
  end

  // ==========================================================================
  // Collar selects
  // ==========================================================================
  // test_active follows the group from its start to its done. The collars
  // take the lane bus one cycle later and give it back in the same cycle, so
  // functional requests are dropped only while test_active is high.
  always @(*) begin : collar_select
    integer i;

    for (i = 0; i < NI; i = i + 1) begin
      inst_ctrl_next[i*CW+:CW] = group_ctrl[inst_group[i]];
      inst_tp_next[i]          = group_tp[inst_group[i]];
      test_active_next[i]      = (test_active_reg[i] & ~done_valid[inst_ctrl_reg[i*CW+:SLOT_W]])
                               | (cand_member_reg[i] & win[inst_ctrl_reg[i*CW+:SLOT_W]]);
      if (abort_act | in_drain) begin
        test_active_next[i] = test_active_reg[i] & defer_next[inst_ctrl_reg[i*CW+:SLOT_W]];
      end
    end
    if (run_end) begin
      test_active_next = {NI{1'b0}};
    end

    test_sel_next = test_active_next & test_active_reg;
    restored_next = test_active_reg & ~test_active_next & inst_tp_reg;
  end

  // ==========================================================================
  // State update
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg           <= ST_IDLE;
      drain_count_reg     <= {DRAIN_W{1'b0}};
      run_busy_reg        <= 1'b0;
      run_done_reg        <= 1'b0;
      run_fail_reg        <= 1'b0;
      run_aborted_reg     <= 1'b0;
      run_error_reg       <= 1'b0;
      invoke_pending_reg  <= 1'b0;
      clear_fail_reg      <= 1'b0;
      ctl_abort_reg       <= 1'b0;
      spare_fail_any_reg  <= 1'b0;
      scan_index_reg      <= {IW{1'b0}};
      scan_issue_reg      <= 1'b0;
      scan_valid_reg      <= 1'b0;
      scan_last_reg       <= 1'b0;
      scan_en_reg         <= 1'b0;
      scan_group_reg      <= {GW{1'b0}};
      scan_weight_reg     <= {WW{1'b0}};
      scan_shape_reg      <= {NS{1'b0}};
      group_weight_reg    <= {(NG * BW) {1'b0}};
      group_lanes_reg     <= {(NG * NS) {1'b0}};
      pending_reg         <= {NG{1'b0}};
      group_done_reg      <= {NG{1'b0}};
      group_fail_reg      <= {NG{1'b0}};
      group_fail_live_reg <= {NG{1'b0}};
      group_error_reg     <= {NG{1'b0}};
      group_aborted_reg   <= {NG{1'b0}};
      group_started_reg   <= {NG{1'b0}};
      cand_valid_reg      <= {NC{1'b0}};
      cand_onehot_reg     <= {(NC * NG) {1'b0}};
      cand_group_reg      <= {(NC * GW) {1'b0}};
      cand_weight_reg     <= {(NC * BW) {1'b0}};
      cand_prog_reg       <= {(NC * PW) {1'b0}};
      cand_tp_reg         <= {NC{1'b0}};
      cand_ecc_reg        <= {NC{1'b0}};
      cand_ecc_corr_reg   <= {NC{1'b0}};
      cand_margin_reg     <= {(NC * MW) {1'b0}};
      cand_lanes_reg      <= {(NC * NS) {1'b0}};
      cand_member_reg     <= {NI{1'b0}};
      headroom_reg        <= {BW{1'b0}};
      active_weight_reg   <= {BW{1'b0}};
      start_reg           <= {NC{1'b0}};
      ctl_group_reg       <= {(NC * GW) {1'b0}};
      ctl_prog_reg        <= {(NC * PW) {1'b0}};
      ctl_tp_reg          <= {NC{1'b0}};
      ctl_ecc_reg         <= {NC{1'b0}};
      ctl_ecc_corr_reg    <= {NC{1'b0}};
      ctl_margin_reg      <= {(NC * MW) {1'b0}};
      ctl_lanes_reg       <= {(NC * NS) {1'b0}};
      ctrl_weight_reg     <= {(NC * BW) {1'b0}};
      ctrl_run_reg        <= {NC{1'b0}};
      ctrl_hold_reg       <= {NC{1'b0}};
      release_reg         <= {NC{1'b0}};
      defer_reg           <= {NC{1'b0}};
      test_active_reg     <= {NI{1'b0}};
      test_sel_reg        <= {NI{1'b0}};
      inst_ctrl_reg       <= {(NI * CW) {1'b0}};
      inst_tp_reg         <= {NI{1'b0}};
      restored_reg        <= {NI{1'b0}};
    end else begin
      state_reg           <= state_next;
      drain_count_reg     <= drain_count_next;
      run_busy_reg        <= run_busy_next;
      run_done_reg        <= run_done_next;
      run_fail_reg        <= run_fail_next;
      run_aborted_reg     <= run_aborted_next;
      run_error_reg       <= run_error_next;
      invoke_pending_reg  <= invoke_pending_next;
      clear_fail_reg      <= clear_fail_next;
      ctl_abort_reg       <= ctl_abort_next;
      spare_fail_any_reg  <= spare_fail_any_next;
      scan_index_reg      <= scan_index_next;
      scan_issue_reg      <= scan_issue_next;
      scan_valid_reg      <= scan_issue_reg & ~abort_act;
      scan_last_reg       <= scan_issue_reg & ~abort_act & (scan_index_reg == LAST_INST[IW-1:0]);
      scan_en_reg         <= cfg_inst_en[scan_index_reg];
      scan_group_reg      <= inst_group[scan_index_reg];
      scan_weight_reg     <= inst_weight[scan_index_reg];
      scan_shape_reg      <= inst_shape[scan_index_reg];
      group_weight_reg    <= group_weight_next;
      group_lanes_reg     <= group_lanes_next;
      pending_reg         <= pending_next;
      group_done_reg      <= group_done_next;
      group_fail_reg      <= group_fail_next;
      group_fail_live_reg <= group_fail_live_next;
      group_error_reg     <= group_error_next;
      group_aborted_reg   <= group_aborted_next;
      group_started_reg   <= group_started_next;
      cand_valid_reg      <= cand_valid_next;
      cand_onehot_reg     <= cand_onehot_next;
      cand_group_reg      <= cand_group_next;
      cand_weight_reg     <= cand_weight_next;
      cand_prog_reg       <= cand_prog_next;
      cand_tp_reg         <= cand_tp_next;
      cand_ecc_reg        <= cand_ecc_next;
      cand_ecc_corr_reg   <= cand_ecc_corr_next;
      cand_margin_reg     <= cand_margin_next;
      cand_lanes_reg      <= cand_lanes_next;
      cand_member_reg     <= cand_member_next;
      headroom_reg        <= headroom_next;
      active_weight_reg   <= active_weight_next;
      start_reg           <= start_next;
      ctl_group_reg       <= ctl_group_next;
      ctl_prog_reg        <= ctl_prog_next;
      ctl_tp_reg          <= ctl_tp_next;
      ctl_ecc_reg         <= ctl_ecc_next;
      ctl_ecc_corr_reg    <= ctl_ecc_corr_next;
      ctl_margin_reg      <= ctl_margin_next;
      ctl_lanes_reg       <= ctl_lanes_next;
      ctrl_weight_reg     <= ctrl_weight_next;
      ctrl_run_reg        <= ctrl_run_next;
      ctrl_hold_reg       <= ctrl_hold_next;
      release_reg         <= release_next;
      defer_reg           <= defer_next;
      test_active_reg     <= test_active_next;
      test_sel_reg        <= test_sel_next;
      inst_ctrl_reg       <= inst_ctrl_next;
      inst_tp_reg         <= inst_tp_next;
      restored_reg        <= restored_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign ctl_start    = start_reg;
  assign ctl_group    = ctl_group_reg;
  assign ctl_prog     = ctl_prog_reg;
  assign ctl_tp       = ctl_tp_reg;
  assign ctl_ecc      = ctl_ecc_reg;
  assign ctl_ecc_corr = ctl_ecc_corr_reg;
  assign ctl_margin   = ctl_margin_reg;
  assign ctl_lane_en  = ctl_lanes_reg;
  assign ctl_abort    = ctl_abort_reg;

  assign inst_test_active = test_active_reg;
  assign inst_test_sel    = test_sel_reg;
  assign inst_ctrl_sel    = inst_ctrl_reg;
  assign inst_restored    = restored_reg;
  assign clear_fail       = clear_fail_reg;

  assign run_busy       = run_busy_reg;
  assign run_done       = run_done_reg;
  assign run_fail       = run_fail_reg;
  assign run_aborted    = run_aborted_reg;
  assign run_error      = run_error_reg;
  assign invoke_pending = invoke_pending_reg;
  assign spare_fail_any = spare_fail_any_reg;
  assign active_weight  = active_weight_reg;
  assign group_done     = group_done_reg;
  assign group_fail     = group_fail_reg;
  assign group_error    = group_error_reg;
  assign group_aborted  = group_aborted_reg;
  assign group_started  = group_started_reg;

endmodule
