// ============================================================================
// diag_log_formal.sv : formal properties of the diagnostic log
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module diag_log_formal #(
    parameter NUM_A = 1,
    parameter NUM_B = 1,
    parameter NUM_C = 1,
    parameter NUM_D = 1
) (
    input wire                                             clk,
    input wire                                             rst_n,
    input wire                                             blk_req,
    input wire                                             blk_lock,
    input wire                                             run_invoke,
    input wire                                             run_abort,
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_sel,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0] inst_ctrl_sel,
    input wire [        `SMB_NUM_SHAPES*`SMB_NUM_CTRL-1:0] lane_rd,
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] fail,
    input wire [                        `SMB_NUM_CTRL-1:0] log_hold,
    input wire [                                      1:0] cfg_mode,
    input wire [                          `SMB_INST_W-1:0] cfg_diag_inst,
    input wire                                             wr_en,
    input wire                                             clear_now,
    input wire [                     `SMB_LOG_COUNT_W-1:0] count,
    input wire [                      `SMB_OVERFLOW_W-1:0] overflow,
    input wire                                             ovf_sat,
    input wire                                             issue,
    input wire [                                      5:0] issue_hist,
    input wire [                                      2:0] in_flight
);

  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NC = `SMB_NUM_CTRL;
  localparam NS = `SMB_NUM_SHAPES;
  localparam CW = `SMB_CTRL_W;
  localparam OVF_W = `SMB_OVERFLOW_W;
  localparam FAIL_W = 4;
  localparam BAL_W = 8;

  // read on the lane bus to its fail pulse
  localparam READ_TO_FAIL = 1 + `SMB_FAIL_DELAY;

  // ==========================================================================
  // Fails of the cycle
  // ==========================================================================
  reg [FAIL_W-1:0] fails_now;

  always @(*) begin : fail_count
    integer i;
    fails_now = {FAIL_W{1'b0}};
    for (i = 0; i < NI; i = i + 1) begin
      fails_now = fails_now + {{(FAIL_W - 1) {1'b0}}, fail[i]};
    end
  end

  // ==========================================================================
  // Diagnosis instance and its lane
  // ==========================================================================
  wire           diag_mode = (cfg_mode != `SMB_LOG_MODE_COUNT);
  wire [CW-1:0]  owner     = inst_ctrl_sel[cfg_diag_inst*CW+:CW];
  reg  [NS-1:0]  diag_shape;

  always @(*) begin
    diag_shape = {NS{1'b0}};
    if (cfg_diag_inst < NUM_A) begin
      diag_shape[`SMB_SHAPE_A] = 1'b1;
    end else if (cfg_diag_inst < NUM_A + NUM_B) begin
      diag_shape[`SMB_SHAPE_B] = 1'b1;
    end else if (cfg_diag_inst < NUM_A + NUM_B + NUM_C) begin
      diag_shape[`SMB_SHAPE_C] = 1'b1;
    end else begin
      diag_shape[`SMB_SHAPE_D] = 1'b1;
    end
  end

  reg [NS*NC-1:0] diag_lane;

  always @(*) begin : lane_select
    integer s;
    for (s = 0; s < NS; s = s + 1) begin
      diag_lane[s*NC+:NC] = {NC{diag_shape[s]}} & ({{(NC - 1) {1'b0}}, 1'b1} << owner);
    end
  end

  wire diag_selected = inst_test_sel[cfg_diag_inst];
  wire diag_fail     = diag_mode & fail[cfg_diag_inst];

  // ==========================================================================
  // History
  // ==========================================================================
  reg                     init_reg = 1'b1;
  reg                     lock_reg;
  reg                     run_invoke_reg;
  reg  [       NI*CW-1:0] ctrl_sel_reg;
  reg                     selected_reg;
  reg  [          NI-1:0] test_sel_reg;
  reg  [          NI-1:0] sel_ended_reg;
  reg                     diag_seen_reg;
  reg  [          NC-1:0] hold_reg;
  reg  [READ_TO_FAIL-1:0] read_hist_reg;
  reg  [    4*FAIL_W-1:0] fails_hist_reg;
  reg  [             1:0] diag_hist_reg;
  reg  [             1:0] write_hist_reg;
  reg  [       OVF_W-1:0] overflow_reg;
  reg  signed [BAL_W-1:0] balance_reg;

  wire credited_read = rst_n & diag_selected & selected_reg & (|(lane_rd & diag_lane));

  wire        [OVF_W-1:0] ovf_step = overflow - overflow_reg;
  wire signed [BAL_W-1:0] balance_next = balance_reg +
                                         $signed({{(BAL_W - FAIL_W) {1'b0}}, fails_now}) -
                                         $signed({{(BAL_W - 1) {1'b0}}, wr_en}) -
                                         $signed(ovf_step[BAL_W-1:0]);

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    lock_reg       <= blk_lock;
    run_invoke_reg <= rst_n & run_invoke;
    ctrl_sel_reg   <= inst_ctrl_sel;
    selected_reg   <= diag_selected;
    test_sel_reg   <= inst_test_sel;
    hold_reg       <= rst_n ? log_hold : {NC{1'b0}};
    if (!rst_n || run_invoke) begin
      sel_ended_reg <= {NI{1'b0}};
      diag_seen_reg <= 1'b0;
    end else begin
      sel_ended_reg <= sel_ended_reg | (test_sel_reg & ~inst_test_sel);
      diag_seen_reg <= diag_seen_reg | diag_selected;
    end
    if (!rst_n) begin
      read_hist_reg     <= {READ_TO_FAIL{1'b0}};
      fails_hist_reg    <= {(4 * FAIL_W) {1'b0}};
      diag_hist_reg     <= 2'b00;
      write_hist_reg    <= 2'b00;
      overflow_reg      <= {OVF_W{1'b0}};
      balance_reg       <= {BAL_W{1'b0}};
    end else begin
      read_hist_reg     <= {read_hist_reg[READ_TO_FAIL-2:0], credited_read};
      fails_hist_reg    <= {fails_hist_reg[3*FAIL_W-1:0], fails_now};
      diag_hist_reg     <= {diag_hist_reg[0], diag_fail};
      write_hist_reg    <= {write_hist_reg[0], wr_en & ~clear_now};
      if (clear_now) begin
        overflow_reg <= {OVF_W{1'b0}};
        balance_reg  <= $signed({{(BAL_W - FAIL_W) {1'b0}}, fails_now});
      end else begin
        overflow_reg <= overflow;
        balance_reg  <= balance_next;
      end
    end
  end

  wire [FAIL_W-1:0] fails_ago1 = fails_hist_reg[0*FAIL_W+:FAIL_W];
  wire [FAIL_W-1:0] fails_ago2 = fails_hist_reg[1*FAIL_W+:FAIL_W];
  wire [FAIL_W-1:0] fails_ago3 = fails_hist_reg[2*FAIL_W+:FAIL_W];
  wire [FAIL_W-1:0] fails_ago4 = fails_hist_reg[3*FAIL_W+:FAIL_W];

  wire [FAIL_W+1:0] recent_fails  = fails_ago1 + fails_ago2 + fails_ago3 + fails_ago4;
  wire [FAIL_W+1:0] young_fails   = fails_ago1 + fails_ago2;
  wire [FAIL_W+1:0] settled_fails = recent_fails - {{FAIL_W{1'b0}}, write_hist_reg[0]} -
                                    {{FAIL_W{1'b0}}, write_hist_reg[1]};

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The register lock spans the run and drops after the last fail has left
  // the collars. A group selects its collars only under the lock, once per
  // run, and loses them in the abort cycle, and a controller issues no
  // read in the cycle after a log hold. A fail of the diagnosis instance
  // follows a read of its lane by four cycles. Fails come only from a run,
  // so the log is cleared with an empty pipeline. The overflow count is
  // taken as below saturation.
  always @(*) begin : environment
    integer s;
    integer c;
    if (init_reg) begin
      assume (!rst_n);
    end else begin
      assume (!(run_invoke && (blk_req || blk_lock)));
      assume (!blk_lock || lock_reg || run_invoke_reg);
      assume (blk_lock || !lock_reg || (read_hist_reg == 0 && !credited_read));
      assume (!(|inst_test_sel) || blk_lock);
      assume (!run_abort || !(|inst_test_sel));
      assume ((inst_test_sel & sel_ended_reg) == 0);
      assume (!(blk_lock && lock_reg) || inst_ctrl_sel == ctrl_sel_reg);
      for (s = 0; s < NS; s = s + 1) begin
        for (c = 0; c < NC; c = c + 1) begin
          assume (!(lane_rd[s*NC+c] && hold_reg[c]));
        end
      end
      assume (!diag_fail || read_hist_reg[READ_TO_FAIL-1]);
      assume (!clear_now || recent_fails == 0);
      assume (!ovf_sat);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  // The balance is fails in minus records written minus overflow increments.
  // The fails of the last two cycles are still in the tree, and nothing is
  // older than four cycles. The exact form, where a record is written two
  // cycles after its fail and the rest of that cycle is counted two cycles
  // later, makes the bounds inductive.
  //
  // The diagnosis proof needs the credit state tied to the reads of the
  // environment, which the h_ assertions do.
  always @(*) begin
    if (!init_reg && rst_n) begin
`ifdef DIAG_CHECK
      a_diag_logged : assert (!(diag_hist_reg[1] && !clear_now && !wr_en));
      h_in_flight : assert (in_flight == $countones(issue_hist));
      h_diag_inst_range : assert (cfg_diag_inst < NI);
      h_no_read_unlocked : assert (blk_lock || read_hist_reg == 0);
      h_read_issued : assert (!(credited_read && diag_mode) || issue);
      h_reads_in_flight : assert (!diag_mode || !blk_lock ||
                                  (read_hist_reg & ~issue_hist[READ_TO_FAIL-1:0]) == 0);
      h_seen_once : assert (!blk_lock || !diag_seen_reg || selected_reg || diag_selected ||
                            sel_ended_reg[cfg_diag_inst]);
      h_empty_before_start : assert (!diag_mode || !blk_lock || diag_seen_reg || count <= 2);
      h_credit_cover : assert (!diag_mode || !blk_lock ||
                               {1'b0, count} + {4'd0, in_flight} <= `SMB_LOG_DEPTH);
`else
      a_overflow_step : assert (ovf_step <= NI);
      a_balance_low : assert (balance_reg >= $signed({2'b00, young_fails}));
      a_balance_high : assert (balance_reg <= $signed({2'b00, recent_fails}));
      a_count_bound : assert (count <= `SMB_LOG_DEPTH);
      h_balance_exact : assert (balance_reg == $signed({2'b00, settled_fails}));
`endif
    end
  end

endmodule

bind smb_diag_log diag_log_formal #(
    .NUM_A(NUM_A),
    .NUM_B(NUM_B),
    .NUM_C(NUM_C),
    .NUM_D(NUM_D)
) u_diag_log_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .blk_req      (blk_req),
    .blk_lock     (blk_lock),
    .run_invoke   (run_invoke),
    .run_abort    (run_abort),
    .inst_test_sel(inst_test_sel),
    .inst_ctrl_sel(inst_ctrl_sel),
    .lane_rd      (lane_rd),
    .fail         (inst_dyn_fail),
    .log_hold     (log_hold),
    .cfg_mode     (cfg_mode),
    .cfg_diag_inst(cfg_diag_inst),
    .wr_en        (wr_en),
    .clear_now    (clear_now),
    .count        (count_reg),
    .overflow     (overflow_reg),
    .ovf_sat      (ovf_sat_reg),
    .issue        (issue),
    .issue_hist   (issue_hist_reg),
    .in_flight    (in_flight_reg)
);
