// ============================================================================
// smb_log_checker.sv : bound assertions for the diagnostic log
// ============================================================================
`include "smb_defs.vh"

module smb_log_checker #(
    parameter NUM_CTRL     = `SMB_NUM_CTRL,
    parameter NUM_INST     = 48,
    parameter TREE_LATENCY = 2,
    parameter REC_W        = 182
) (
    input wire                        clk,
    input wire                        rst_n,
    // run control
    input wire                        run_invoke,
    input wire                        run_abort,
    // fail tree input
    input wire [        NUM_INST-1:0] fail,
    input wire [        NUM_INST-1:0] elig_mask,
    input wire                        diag_mode,
    // fail tree output and log write
    input wire                        rec_valid,
    input wire [     `SMB_INST_W-1:0] rec_inst,
    input wire                        wr_en,
    input wire [`SMB_LOG_COUNT_W-1:0] ovf_add,
    input wire [ `SMB_OVERFLOW_W-1:0] overflow,
    input wire                        pop_now,
    input wire                        clear_now,
    input wire [`SMB_LOG_COUNT_W-1:0] count,
    input wire [                 4:0] tail_ptr,
    input wire                        credit_hold,
    input wire [                 2:0] in_flight,
    input wire                        issue,
    input wire [        NUM_CTRL-1:0] stopped,
    input wire                        log_busy,
    // bitmap stream
    input wire                        stream_mode,
    input wire                        stream_load,
    input wire                        tvalid,
    input wire                        tready,
    input wire [   `SMB_BITMAP_W-1:0] tdata,
    input wire                        tlast
);

  localparam DEPTH = `SMB_LOG_DEPTH;
  localparam OVF_W = `SMB_OVERFLOW_W;
  localparam INST_W = `SMB_INST_W;
  localparam NUM_W = 7;
  localparam RECORD_LATENCY_MAX = 3;

  // the write follows the tree, and the record is in the log one edge later
  initial assert (TREE_LATENCY + 1 <= RECORD_LATENCY_MAX);

  // the stored record ends with the step field of beat 2
  initial assert (REC_W == `SMB_REC_STEP_HI + 1);

  // ==========================================================================
  // Reference from the tree input
  // ==========================================================================
  function automatic [INST_W-1:0] lowest(input [NUM_INST-1:0] vec);
    integer k;
    lowest = '0;
    for (k = NUM_INST - 1; k >= 0; k = k - 1) begin
      if (vec[k]) lowest = k[INST_W-1:0];
    end
  endfunction

  reg [TREE_LATENCY-1:0] rst_hist_reg;
  reg [       NUM_W-1:0] fails_pipe_reg[0:TREE_LATENCY-1];
  reg [TREE_LATENCY-1:0] elig_any_reg;
  reg [TREE_LATENCY-1:0] diag_fail_reg;
  reg [      INST_W-1:0] first_pipe_reg[0:TREE_LATENCY-1];

  always @(posedge clk) begin : reference
    integer s;
    rst_hist_reg      <= {rst_hist_reg[TREE_LATENCY-2:0], rst_n};
    fails_pipe_reg[0] <= NUM_W'($countones(fail));
    elig_any_reg[0]   <= |(fail & elig_mask);
    diag_fail_reg[0]  <= diag_mode && |(fail & elig_mask);
    first_pipe_reg[0] <= lowest(fail & elig_mask);
    for (s = 1; s < TREE_LATENCY; s = s + 1) begin
      fails_pipe_reg[s] <= fails_pipe_reg[s-1];
      elig_any_reg[s]   <= elig_any_reg[s-1];
      diag_fail_reg[s]  <= diag_fail_reg[s-1];
      first_pipe_reg[s] <= first_pipe_reg[s-1];
    end
  end

  wire             settled = rst_n && (&rst_hist_reg);
  wire [NUM_W-1:0] fails_due = fails_pipe_reg[TREE_LATENCY-1];

  // a fail on the tree input or in one of its stages
  reg              tree_ref;

  always @(*) begin : tree_fill
    integer s;
    tree_ref = (fail != '0);
    for (s = 0; s < TREE_LATENCY; s = s + 1) begin
      tree_ref = tree_ref || (fails_pipe_reg[s] != '0);
    end
  end

  // Overflow count kept from the checker's own fail count. It starts from
  // zero with the log, so it holds from reset on.
  reg  [NUM_W-1:0] model_add_reg;
  reg  [OVF_W-1:0] model_ovf_reg;

  wire [  OVF_W:0] model_sum = {1'b0, model_ovf_reg} + (OVF_W + 1)'(model_add_reg);

  always @(posedge clk) begin
    if (!rst_n || clear_now) begin
      model_add_reg <= '0;
      model_ovf_reg <= '0;
    end else begin
      model_add_reg <= settled ? fails_due - NUM_W'(wr_en) : '0;
      model_ovf_reg <= model_sum[OVF_W] ? {OVF_W{1'b1}} : model_sum[OVF_W-1:0];
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Every fail reaches the log or the overflow count exactly once
  // ==========================================================================
  a_fail_accounted :
  assert property (disable iff (!rst_n) (settled && !clear_now) |->
      NUM_W'(wr_en) + NUM_W'(ovf_add) == fails_due);

  a_overflow_model :
  assert property (disable iff (!rst_n) overflow == model_ovf_reg);

  a_record_when_eligible :
  assert property (disable iff (!rst_n) settled |-> rec_valid == elig_any_reg[TREE_LATENCY-1]);

  a_record_lowest :
  assert property (disable iff (!rst_n)
      (settled && rec_valid) |-> rec_inst == first_pipe_reg[TREE_LATENCY-1]);

  a_write_needs_record :
  assert property (disable iff (!rst_n) wr_en |-> rec_valid);

  // ==========================================================================
  // Stop and stream modes
  // ==========================================================================
  a_diag_never_counted :
  assert property (disable iff (!rst_n)
      (settled && diag_fail_reg[TREE_LATENCY-1] && !clear_now) |-> wr_en);

  a_count_mode_no_credit_hold :
  assert property (disable iff (!rst_n) !diag_mode |-> !credit_hold);

  // A deferred transparent lane runs on after the abort, and only a hold of
  // its own controller may freeze it.
  reg aborted_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aborted_reg <= 1'b0;
    end else begin
      aborted_reg <= (aborted_reg | run_abort) & ~run_invoke;
    end
  end

  a_no_credit_after_abort :
  assert property (disable iff (!rst_n) (aborted_reg || run_abort) |-> !credit_hold);

  // no diagnosis read of a stopped controller is still to be logged
  a_stopped_after_flight :
  assert property (disable iff (!rst_n) (stopped != '0) |-> in_flight == '0 && !issue);

  // ==========================================================================
  // Done waits for the tree
  // ==========================================================================
  a_busy_exact :
  assert property (disable iff (!rst_n) settled |-> log_busy == tree_ref);

  // ==========================================================================
  // Store
  // ==========================================================================
  a_count_bound :
  assert property (disable iff (!rst_n) count <= DEPTH);

  a_no_overflow :
  assert property (disable iff (!rst_n) wr_en |-> (count < DEPTH) || pop_now);

  a_no_pop_empty :
  assert property (disable iff (!rst_n) pop_now |-> count != 0);

  // one write per cycle, at the tail
  a_one_write :
  assert property (disable iff (!rst_n) !clear_now |=> tail_ptr == $past(
      tail_ptr
  ) + 5'($past(
      wr_en
  )));

  a_count_update :
  assert property (disable iff (!rst_n) !clear_now |=> count == $past(
      count
  ) + 6'($past(
      wr_en
  )) - 6'($past(
      pop_now
  )));

  a_clear_empties :
  assert property (disable iff (!rst_n) clear_now |=> count == 0 && overflow == 0);

  // ==========================================================================
  // Bitmap stream
  // ==========================================================================
  reg [1:0] beat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= 2'd0;
    end else if (tvalid && tready) begin
      beat_reg <= tlast ? 2'd0 : beat_reg + 2'd1;
    end
  end

  // Clear, invoke and mode writes leave a started record alone.
  a_stream_hold :
  assert property (disable iff (!rst_n) (tvalid && !tready) |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ));

  a_stream_whole :
  assert property (disable iff (!rst_n) (tvalid && tready && !tlast) |=> tvalid);

  a_stream_off :
  assert property (disable iff (!rst_n) (!stream_mode && !tvalid) |=> !tvalid);

  a_stream_last :
  assert property (disable iff (!rst_n) tvalid |-> tlast == (beat_reg == `SMB_BITMAP_BEATS - 1));

  a_stream_load_pops :
  assert property (disable iff (!rst_n) stream_load |-> pop_now && stream_mode && !tvalid);

  a_stream_load_first :
  assert property (disable iff (!rst_n) stream_load |=> tvalid && beat_reg == 2'd0);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_diag_log smb_log_checker #(
    .NUM_CTRL    (NC),
    .NUM_INST    (NI),
    .TREE_LATENCY(TREE_LATENCY),
    .REC_W       (REC_W)
) u_log_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .run_invoke  (run_invoke),
    .run_abort   (run_abort),
    .fail        (inst_dyn_fail),
    .elig_mask   (elig_mask_reg),
    .diag_mode   (diag_mode),
    .rec_valid   (rec_valid),
    .rec_inst    (rec_inst),
    .wr_en       (wr_en),
    .ovf_add     (ovf_add),
    .overflow    (overflow_reg),
    .pop_now     (pop_now),
    .clear_now   (clear_now),
    .count       (count_reg),
    .tail_ptr    (tail_ptr_reg),
    .credit_hold (credit_hold),
    .in_flight   (in_flight_reg),
    .issue       (issue),
    .stopped     (stopped_reg),
    .log_busy    (log_busy),
    .stream_mode (stream_mode),
    .stream_load (stream_pop),
    .tvalid      (m_bitmap_tvalid),
    .tready      (m_bitmap_tready),
    .tdata       (m_bitmap_tdata),
    .tlast       (m_bitmap_tlast)
);
