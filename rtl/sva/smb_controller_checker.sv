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
    input logic             busy,
    input logic             done,
    input logic             abort,
    input logic             prog_user,
    input logic             prime_phase,
    input logic [   NL-1:0] lane_valid,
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
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> (lane_valid == '0) && !busy);

  // a concurrent read rides only on a write of lane C
  a_pair_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) lane_c_rd_en |-> lane_valid[`SMB_SHAPE_C] &&
                   lane_c_we);

  genvar lane;
  generate
    for (lane = 0; lane < NL; lane++) begin : g_lane
      a_one_op_per_cycle :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {seq_op[lane], seq_loop[lane], seq_pass_end[lane], seq_main_end[lane]}
      ));

      // the lane operation of the abort cycle never reaches the pins
      a_tag_follows_op :
      assert property (@(posedge clk) disable iff (!rst_n)
          (settled >= 3'd4) |-> (tag_valid[lane] == ($past(
          lane_valid[lane], 4
      ) && !$past(
          abort, 4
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

endmodule

bind smb_controller smb_controller_checker #(
    .NL   (`SMB_NUM_SHAPES),
    .PW   (`SMB_UC_ADDR_W),
    .LANES(LANES)
) u_controller_checker (
    .clk(clk),
    .rst_n(rst_n),
    .freeze_reg(freeze_reg),
    .busy(busy),
    .done(done),
    .abort(abort),
    .prog_user(prog_user),
    .prime_phase(prime_phase),
    .lane_valid({m_lane_d_valid, m_lane_c_valid, m_lane_b_valid, m_lane_a_valid}),
    .lane_c_we(m_lane_c_we),
    .lane_c_rd_en(m_lane_c_rd_en),
    .tag_valid({m_tag_d_valid, m_tag_c_valid, m_tag_b_valid, m_tag_a_valid}),
    .fetch_req(fetch_req),
    .fetch_grant(fetch_grant),
    .fetch_addr(fetch_addr),
    .ram_rd_addr(ram_rd_addr)
);
