// ============================================================================
// smb_controller_checker.sv : lane bus, tag and run state assertions
// ============================================================================
`include "smb_defs.vh"

module smb_controller_checker #(
    parameter          NL    = 4,
    parameter          PW    = 6,
    parameter [NL-1:0] LANES = '1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             freeze_reg,
    input logic             start_accept,
    input logic             start_tp,
    input logic [      2:0] start_lane_en,
    input logic             busy,
    input logic             done,
    input logic             error,
    input logic             defer,
    input logic             abort_now,
    input logic             abort_defer,
    input logic             deferring,
    input logic             rule_stop,
    input logic             tag_drop,
    input logic             prog_user,
    input logic             prime_phase,
    input logic [   NL-1:0] lane_valid,
    input logic [      2:0] lane_we,
    input logic [   NL-1:0] lane_deferred,
    input logic [      2:0] lane_tp,
    input logic [      2:0] sig_load,
    input logic [      2:0] sig_check,
    input logic [  3*3-1:0] lane_code,
    input logic             lane_c_we,
    input logic             lane_c_rd_en,
    input logic [   NL-1:0] tag_valid,
    input logic [   NL-1:0] fetch_req,
    input logic [   NL-1:0] fetch_grant,
    input logic [NL*PW-1:0] fetch_addr,
    input logic [   PW-1:0] ram_rd_addr
);

  // --------------------------------------------------------------------------
  // Sequencer probes
  // --------------------------------------------------------------------------
  // The lanes sit in generate blocks of the controller that exist only for
  // built lanes, so the probes are taken here and a missing lane reads zero.
  logic [NL-1:0] seq_op;
  logic [NL-1:0] seq_loop;
  logic [NL-1:0] seq_pass_end;
  logic [NL-1:0] seq_main_end;
  logic [NL-1:0] queue_overrun;

`define SMB_LANE_PROBE(shape, lane) \
  if (LANES[shape]) begin : g_probe_``lane \
    assign seq_op[shape]        = g_``lane.u_``lane.op_valid; \
    assign seq_loop[shape]      = g_``lane.u_``lane.loop_step; \
    assign seq_pass_end[shape]  = g_``lane.u_``lane.pass_end; \
    assign seq_main_end[shape]  = g_``lane.u_``lane.main_end; \
    assign queue_overrun[shape] = g_``lane.u_``lane.u_sequencer.queue_overrun; \
  end else begin : g_absent_``lane \
    assign seq_op[shape]        = 1'b0; \
    assign seq_loop[shape]      = 1'b0; \
    assign seq_pass_end[shape]  = 1'b0; \
    assign seq_main_end[shape]  = 1'b0; \
    assign queue_overrun[shape] = 1'b0; \
  end

  `SMB_LANE_PROBE(`SMB_SHAPE_A, lane_a)
  `SMB_LANE_PROBE(`SMB_SHAPE_B, lane_b)
  `SMB_LANE_PROBE(`SMB_SHAPE_C, lane_c)
  `SMB_LANE_PROBE(`SMB_SHAPE_D, lane_d)

`undef SMB_LANE_PROBE

  // --------------------------------------------------------------------------
  // Cycles since reset
  // --------------------------------------------------------------------------
  // The tag line holds four stages that reset clears, so the tag check waits
  // until every stage has been loaded from a known lane bus.
  logic [2:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 3'd0;
    end else if (settled != 3'd7) begin
      settled <= settled + 3'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Lane bus
  // --------------------------------------------------------------------------
  a_frozen_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_reg |-> (lane_valid == '0));

  a_idle_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (lane_valid == '0));

  a_abort_no_op :
  assert property (@(posedge clk) disable iff (!rst_n) abort_now |=> (lane_valid == '0) && !busy);

  // a deferred abort flushes every lane that is not in its test pass
  a_abort_defer_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_defer |=> busy && ((lane_valid & ~lane_deferred) == '0));

  // a concurrent read rides only on a write of lane C
  a_pair_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) lane_c_rd_en |-> lane_valid[`SMB_SHAPE_C] &&
                   lane_c_we);

  // lane D never sends a signature check
  wire [NL-1:0] tag_source = lane_valid | {1'b0, sig_check};

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane++) begin : g_lane
      a_one_op_per_cycle :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {seq_op[lane], seq_loop[lane], seq_pass_end[lane], seq_main_end[lane]}
      ));

      // the lane operation of a dropped cycle never reaches the pins, and a
      // signature check is tagged like a read
      a_tag_follows_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          (settled >= 3'd4) |-> (tag_valid[lane] == ($past(
          tag_source[lane], 4
      ) && !$past(
          tag_drop, 4
      ))));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Prefetch and fetch port
  // --------------------------------------------------------------------------
  a_queue_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) queue_overrun == '0);

  a_grant_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) (fetch_grant & ~fetch_req) == '0);

  // A lane waiting for the shared port is served within three unfrozen
  // cycles, which the exact fetch timing of user programs relies on.
  logic [2:0] fetch_wait[NL];

  always_ff @(posedge clk) begin
    for (int k = 0; k < NL; k++) begin
      if (!rst_n || !busy || !prog_user || fetch_grant[k] || !fetch_req[k]) begin
        fetch_wait[k] <= 3'd0;
      end else if (!freeze_reg && fetch_wait[k] != 3'd7) begin
        fetch_wait[k] <= fetch_wait[k] + 3'd1;
      end
    end
  end

  generate
    for (lane = 0; lane < NL; lane++) begin : g_fetch
      a_fetch_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) fetch_wait[lane] <= 3'd3);
    end
  endgenerate

  // a shared grant serves only lanes that ask for the word being read
  generate
    for (lane = 0; lane < NL; lane++) begin : g_grant
      a_grant_address :
      assert property (@(posedge clk) disable iff (!rst_n)
          (busy && prog_user && !freeze_reg && fetch_grant[lane]) |->
          (fetch_addr[lane*PW+:PW] == ram_rd_addr));
    end
  endgenerate

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (prog_user && !prime_phase) |-> $onehot0(
      fetch_grant
  ));

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> busy ##1 (!done && !busy));

  a_error_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) error |-> done);

  a_defer_busy :
  assert property (@(posedge clk) disable iff (!rst_n) defer |-> busy);

  // a deferred abort ends with busy low and no done
  a_deferred_no_done :
  assert property (@(posedge clk) disable iff (!rst_n) deferring |-> busy && !done);

  a_deferred_no_check :
  assert property (@(posedge clk) disable iff (!rst_n) deferring |-> (sig_check == '0));

  // --------------------------------------------------------------------------
  // Transparent lanes
  // --------------------------------------------------------------------------
  // The prediction pass of a lane lasts on its bus from the start to its
  // signature load, and the group has written once any transparent lane
  // puts a write on its bus.
  logic       tp_group;
  logic [2:0] predicting;
  logic       group_wrote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tp_group    <= 1'b0;
      predicting  <= '0;
      group_wrote <= 1'b0;
    end else if (start_accept) begin
      tp_group    <= start_tp;
      predicting  <= start_tp ? (start_lane_en & LANES[2:0]) : '0;
      group_wrote <= 1'b0;
    end else begin
      predicting <= predicting & ~sig_load;
      if (tp_group && busy && ((lane_valid[2:0] & lane_we[2:0]) != '0)) begin
        group_wrote <= 1'b1;
      end
    end
  end

  a_markers_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      freeze_reg |-> ((lane_tp | sig_load | sig_check) == '0));

  a_markers_of_tp_group :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lane_tp | sig_load | sig_check) != '0) |-> tp_group && busy);

  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) (rule_stop || error) |-> !group_wrote);

  generate
    for (lane = 0; lane < 3; lane++) begin : g_tp
      a_marker_no_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          (sig_load[lane] || sig_check[lane]) |-> !lane_valid[lane]);

      a_tp_with_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          lane_valid[lane] |-> (lane_tp[lane] == tp_group));

      a_prediction_no_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          (predicting[lane] && lane_valid[lane]) |-> !lane_we[lane]);

      // prediction reads carry the all-zero pattern code
      a_prediction_code :
      assert property (@(posedge clk) disable iff (!rst_n)
          (predicting[lane] && lane_valid[lane]) |-> (lane_code[lane*3+:3] == '0));

      a_check_after_load :
      assert property (@(posedge clk) disable iff (!rst_n) sig_check[lane] |-> !predicting[lane]);
    end
  endgenerate

endmodule

bind smb_controller smb_controller_checker #(
    .NL   (`SMB_NUM_SHAPES),
    .PW   (`SMB_UC_ADDR_W),
    .LANES(LANES)
) u_controller_checker (
    .clk(clk),
    .rst_n(rst_n),
    .freeze_reg(freeze_reg),
    .start_accept(start_accept),
    .start_tp(start_tp),
    .start_lane_en(start_lane_en[2:0]),
    .busy(busy),
    .done(done),
    .error(error),
    .defer(defer),
    .abort_now(abort_now),
    .abort_defer(abort_defer),
    .deferring(deferring_reg),
    .rule_stop(rule_stop),
    .tag_drop(tag_drop),
    .prog_user(prog_user),
    .prime_phase(prime_phase),
    .lane_valid({m_lane_d_valid, m_lane_c_valid, m_lane_b_valid, m_lane_a_valid}),
    .lane_we({m_lane_c_we, m_lane_b_we, m_lane_a_we}),
    .lane_deferred(lane_deferred),
    .lane_tp({m_lane_c_tp, m_lane_b_tp, m_lane_a_tp}),
    .lane_code({
      m_lane_c_lfsr_sel,
      m_lane_c_x_even,
      m_lane_c_x_odd,
      m_lane_b_lfsr_sel,
      m_lane_b_x_even,
      m_lane_b_x_odd,
      m_lane_a_lfsr_sel,
      m_lane_a_x_even,
      m_lane_a_x_odd
    }),
    .sig_load({m_lane_c_sig_load, m_lane_b_sig_load, m_lane_a_sig_load}),
    .sig_check({m_lane_c_sig_check, m_lane_b_sig_check, m_lane_a_sig_check}),
    .lane_c_we(m_lane_c_we),
    .lane_c_rd_en(m_lane_c_rd_en),
    .tag_valid({m_tag_d_valid, m_tag_c_valid, m_tag_b_valid, m_tag_a_valid}),
    .fetch_req(fetch_req),
    .fetch_grant(fetch_grant),
    .fetch_addr(fetch_addr),
    .ram_rd_addr(ram_rd_addr)
);
