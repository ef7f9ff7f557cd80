// ============================================================================
// smb_controller_checker.sv : lane bus, tag and run state assertions
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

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
    input logic [   PW-1:0] ram_rd_addr,
    // margin sweep
    input logic [NL-1:0]    start_lanes,
    input logic [     3:0]  start_margin,
    input logic [    63:0]  cfg_margin,
    input logic [     2:0]  cfg_margin_gap,
    input logic [NL-1:0]    mgn_set,
    input logic [NL-1:0]    mgn_exit,
    input logic [NL-1:0]    mgn_end,
    input logic [NL*4-1:0]  mgn_value,
    input logic [NL*2-1:0]  mgn_step,
    input logic [NL*2-1:0]  tag_step,
    // built-in cycle count
    input logic [     1:0]  start_prog,
    input logic [     3:0]  cfg_bg_count,
    input logic [NL*12-1:0] cfg_topo,
    input logic             final_busy,
    input logic             mgn_busy,
    input logic             done_due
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

  // --------------------------------------------------------------------------
  // Margin sweep
  // --------------------------------------------------------------------------
  // The group's step mask and lanes are taken with the start. A transparent
  // group never runs a sweep, because the registers refuse the combination.
  logic [     3:0] sweep_mask;
  logic [  NL-1:0] sweep_lanes;
  logic [     4:0] sweep_recent;
  logic [NL*4-1:0] steps_left;
  logic [NL*2-1:0] step_now;
  logic [  NL-1:0] exited;
  logic [NL*3-1:0] gap_count;

  wire             sweep = (sweep_mask != '0);
  wire  [  NL-1:0] mgn_any = mgn_set | mgn_exit | mgn_end;
  wire             lane_stop = abort_now || rule_stop;

  function automatic logic [1:0] lowest(input logic [3:0] bits);
    lowest = 2'd0;
    for (int k = 3; k >= 0; k--) begin
      if (bits[k]) lowest = k[1:0];
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_mask   <= '0;
      sweep_lanes  <= '0;
      sweep_recent <= '0;
    end else begin
      if (start_accept) begin
        sweep_mask  <= start_tp ? 4'd0 : start_margin;
        sweep_lanes <= start_lanes & LANES;
      end
      sweep_recent <= {sweep_recent[3:0], sweep};
    end
  end

  // Steps still to be set and the running step of every lane, and the slots
  // left in the gap that follows a change.
  always_ff @(posedge clk) begin
    for (int k = 0; k < NL; k++) begin
      if (!rst_n || lane_stop) begin
        steps_left[k*4+:4] <= '0;
        exited[k]          <= 1'b0;
        gap_count[k*3+:3]  <= '0;
      end else if (start_accept) begin
        steps_left[k*4+:4] <= (start_tp || !start_lanes[k] || !LANES[k]) ? 4'd0 : start_margin;
        exited[k]          <= 1'b0;
        gap_count[k*3+:3]  <= '0;
      end else begin
        if (mgn_set[k]) begin
          steps_left[k*4+:4] <= steps_left[k*4+:4] & ~(4'd1 << lowest(steps_left[k*4+:4]));
          step_now[k*2+:2]   <= lowest(steps_left[k*4+:4]);
          gap_count[k*3+:3]  <= cfg_margin_gap;
        end else if (!freeze_reg && gap_count[k*3+:3] != '0) begin
          gap_count[k*3+:3] <= gap_count[k*3+:3] - 3'd1;
        end
        if (mgn_exit[k]) exited[k] <= 1'b1;
      end
    end
  end

  a_gap_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (busy && sweep) |-> (cfg_margin_gap >= 3'd1) && (cfg_margin_gap <= 3'd4));

  a_mgn_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) freeze_reg |-> (mgn_any == '0));

  a_mgn_of_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) (mgn_any != '0) |-> busy && sweep);

  a_mgn_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort_now |=> (mgn_any == '0));

  generate
    for (lane = 0; lane < NL; lane++) begin : g_margin
      wire [3:0] left = steps_left[lane*4+:4];
      wire [3:0] value = mgn_value[lane*4+:4];
      wire [1:0] step = mgn_step[lane*2+:2];
      wire [1:0] next = lowest(left);

      a_mgn_idle_slot :
      assert property (@(posedge clk) disable iff (!rst_n) mgn_any[lane] |-> !lane_valid[lane]);

      a_mgn_active_lane :
      assert property (@(posedge clk) disable iff (!rst_n) mgn_any[lane] |-> sweep_lanes[lane]);

      // a group without a sweep shows step 0 on every operation and tag
      a_mgn_op_step_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!sweep && lane_valid[lane]) |-> (step == 2'd0));

      a_mgn_tag_step_zero :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!sweep && sweep_recent == '0 && tag_valid[lane]) |-> (tag_step[lane*2+:2] == 2'd0));

      // END rides a switch with a set and the last step's END with the exit
      a_mgn_kind :
      assert property (@(posedge clk) disable iff (!rst_n)
          mgn_any[lane] |-> !(mgn_set[lane] && mgn_exit[lane]) &&
          (mgn_exit[lane] -> mgn_end[lane]) &&
          (mgn_end[lane] -> (mgn_set[lane] || mgn_exit[lane])));

      // the steps run in ascending bit order, each with its own setting
      a_mgn_set_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          mgn_set[lane] |-> (left != '0) && !exited[lane] &&
          (value == cfg_margin[lane*16+next*4+:4]));

      a_mgn_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          (mgn_set[lane] && !mgn_end[lane]) |-> (left == sweep_mask) && (step == next));

      a_mgn_switch :
      assert property (@(posedge clk) disable iff (!rst_n)
          (mgn_set[lane] && mgn_end[lane]) |->
          (left != sweep_mask) && (step == step_now[lane*2+:2]));

      a_mgn_exit :
      assert property (@(posedge clk) disable iff (!rst_n)
          mgn_exit[lane] |-> (left == '0) && !exited[lane] && (step == step_now[lane*2+:2]));

      // G-1 idle slots follow a change, and a built-in program, whose first
      // instruction is an element, puts its first operation in the next slot
      a_mgn_gap_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!freeze_reg && gap_count[lane*3+:3] > 3'd1) |-> !lane_valid[lane] && !mgn_any[lane]);

      a_mgn_gap_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          (!freeze_reg && gap_count[lane*3+:3] == 3'd1 && !prog_user) |-> lane_valid[lane]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Built-in cycle count
  // --------------------------------------------------------------------------
  // Start in cycle t puts the first operation at the pins in t+7, and the
  // entry gap adds G. The last main END is at the pins after S x C cycles
  // and G-1 more per step switch, and done follows SMB_DONE_DELAY-1 later.
  // A transparent group is left to the transparent checks.
  localparam START_LATENCY = 7;
  localparam SPARE_WORDS_A = 2 << `SMB_A_COL_BITS;
  localparam SPARE_WORDS_B = 1 << `SMB_B_COL_BITS;
  localparam int COL_BITS[4] = '{
      `SMB_A_COL_BITS, `SMB_B_COL_BITS, `SMB_C_COL_BITS, `SMB_D_COL_BITS
  };

  function automatic logic [31:0] pass_cost(input logic [1:0] kind, input logic [3:0] count,
                                            input logic [31:0] words);
    logic [31:0] bgs;
    bgs = (count == 4'd0) ? 32'd1 : (count > 4'd8) ? 32'd8 : {28'd0, count};
    if (kind == `SMB_PROG_ROM_READ) begin
      pass_cost = words + 32'd1;
    end else if (kind == `SMB_PROG_TWO_PORT) begin
      pass_cost = 32'd18 * words + 32'd1;
    end else begin
      pass_cost = bgs * (32'd14 * words + 32'd1) + 32'd1;
    end
  endfunction

  logic [31:0] lane_cost[NL];
  logic [31:0] cost_max;
  logic [31:0] main_words;

  always_comb begin
    cost_max = 32'd0;
    main_words = 32'd0;
    for (int k = 0; k < NL; k++) begin
      main_words = 32'd1 << ({28'd0, cfg_topo[k*12+`SMB_TOPO_ROW_BITS_LO+:4]} + COL_BITS[k]);
      lane_cost[k] = pass_cost(start_prog, cfg_bg_count, main_words);
      if (k == `SMB_SHAPE_A) begin
        lane_cost[k] = lane_cost[k] + pass_cost(start_prog, cfg_bg_count, SPARE_WORDS_A);
      end
      if (k == `SMB_SHAPE_B) begin
        lane_cost[k] = lane_cost[k] + pass_cost(start_prog, cfg_bg_count, SPARE_WORDS_B);
      end
      if (start_lanes[k] && LANES[k] && lane_cost[k] > cost_max) cost_max = lane_cost[k];
    end
  end

  logic        window;
  logic        slowed;
  logic [31:0] elapsed;
  logic [31:0] expected;

  wire  [ 2:0] steps = {2'd0, start_margin[0]} + {2'd0, start_margin[1]} +
                       {2'd0, start_margin[2]} + {2'd0, start_margin[3]};
  wire  [31:0] gap = {29'd0, cfg_margin_gap};
  wire         start_sweep = (start_margin != '0) && !start_tp;

  // The count is taken in the start cycle, from the configuration the lock
  // keeps stable through the run.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window   <= 1'b0;
      slowed   <= 1'b0;
      elapsed  <= '0;
      expected <= '0;
    end else if (start_accept) begin
      window  <= !start_tp && (start_prog != `SMB_PROG_USER);
      slowed  <= 1'b0;
      elapsed <= 32'd1;
      if (start_sweep) begin
        expected <= START_LATENCY + gap + {29'd0, steps} * cost_max +
                    ({29'd0, steps} - 32'd1) * (gap - 32'd1) + `SMB_DONE_DELAY - 2;
      end else begin
        expected <= START_LATENCY + cost_max + `SMB_DONE_DELAY - 2;
      end
    end else if (abort_now || abort_defer || done) begin
      window <= 1'b0;
    end else if (window) begin
      elapsed <= elapsed + 32'd1;
      slowed  <= slowed || freeze_reg || (done_due && (final_busy || mgn_busy));
    end
  end

  a_builtin_not_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      (window && done) |-> (elapsed >= expected));

  // the count of a built-in program is exact when nothing froze or held done
  a_builtin_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      (window && done && !slowed && !freeze_reg) |->
      (elapsed == expected));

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
    .ram_rd_addr(ram_rd_addr),
    .start_lanes(start_lane_en),
    .start_margin(start_margin),
    .cfg_margin(cfg_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .mgn_set({m_lane_d_mgn_set, m_lane_c_mgn_set, m_lane_b_mgn_set, m_lane_a_mgn_set}),
    .mgn_exit({m_lane_d_mgn_exit, m_lane_c_mgn_exit, m_lane_b_mgn_exit, m_lane_a_mgn_exit}),
    .mgn_end({m_lane_d_mgn_end, m_lane_c_mgn_end, m_lane_b_mgn_end, m_lane_a_mgn_end}),
    .mgn_value({m_lane_d_mgn_value, m_lane_c_mgn_value, m_lane_b_mgn_value, m_lane_a_mgn_value}),
    .mgn_step({m_lane_d_mgn_step, m_lane_c_mgn_step, m_lane_b_mgn_step, m_lane_a_mgn_step}),
    .tag_step({m_tag_d_step, m_tag_c_step, m_tag_b_step, m_tag_a_step}),
    .start_prog(start_prog),
    .cfg_bg_count(cfg_bg_count),
    .cfg_topo(cfg_topo),
    .final_busy(final_busy),
    .mgn_busy(mgn_busy),
    .done_due(done_due)
);
