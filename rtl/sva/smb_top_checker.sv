// ============================================================================
// smb_top_checker.sv : tile-level run, hold and pin assertions
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_top_checker #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input wire                                                clk,
    input wire                                                rst_n,
    // scheduler to controllers
    input wire [                               NUM_CTRL-1:0] ctl_start,
    input wire [                   NUM_CTRL*`SMB_PROG_W-1:0] ctl_prog,
    input wire [                               NUM_CTRL-1:0] ctl_tp,
    input wire [              NUM_CTRL*`SMB_MARGIN_STEPS-1:0] ctl_margin,
    input wire [                        `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    input wire [                               NUM_CTRL-1:0] ctl_defer,
    input wire [               NUM_CTRL*`SMB_NUM_SHAPES-1:0] ctl_lane_en,
    input wire                                                ctl_abort,
    // controller state
    input wire [                               NUM_CTRL-1:0] ctrl_busy,
    input wire [                               NUM_CTRL-1:0] ctrl_done,
    input wire [                               NUM_CTRL-1:0] ctrl_frozen,
    // only the group field of each controller STATUS is read
    input wire [                            NUM_CTRL*16-1:0] ctrl_status,
    // configuration
    input wire [                             NUM_CTRL*4-1:0] cfg_bg_count,
    input wire [                      `SMB_NUM_SHAPES*4-1:0] cfg_row_bits,
    input wire [                               NUM_CTRL-1:0] cfg_sw_hold,
    input wire [                               NUM_CTRL-1:0] log_hold,
    input wire [                               NUM_CTRL-1:0] final_busy,
    input wire [                          `SMB_BUDGET_W-1:0] cfg_budget,
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0]   cfg_inst_en,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_GROUP_W-1:0]   cfg_inst_group,
    // run status and test control
    input wire [                          `SMB_BUDGET_W-1:0] active_weight,
    input wire [                               NUM_CTRL-1:0] mbist_hold,
    input wire [                               NUM_CTRL-1:0] mbist_paused,
    input wire                                                mbist_done,
    input wire                                                mbist_fail,
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0]   mbist_dyn_fail,
    // collars
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0]   inst_test_sel,
    input wire [ (NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0]   inst_ctrl_sel,
    // macro operation per instance, one slot for a shape without instances
    input wire [                                  NUM_A-1:0] pin_active_a,
    input wire [                                  NUM_B-1:0] pin_active_b,
    input wire [                      `SMB_SLOTS(NUM_C)-1:0] pin_active_c,
    input wire [                      `SMB_SLOTS(NUM_D)-1:0] pin_active_d,
    input wire                                                scan_mode,
    input wire [                               NUM_CTRL-1:0] lane_d_write,
    // signature compare markers of the transparent lanes, on the lane bus
    input wire [                               NUM_CTRL-1:0] lane_a_sig_check,
    input wire [                               NUM_CTRL-1:0] lane_b_sig_check,
    input wire [                               NUM_CTRL-1:0] lane_c_sig_check,
    // tag valid of shape s and controller c at bit s*NUM_CTRL+c
    input wire [               `SMB_NUM_SHAPES*NUM_CTRL-1:0] tag_valid
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NC = NUM_CTRL;
  localparam NS = `SMB_NUM_SHAPES;
  localparam GW = `SMB_GROUP_W;
  localparam CW = `SMB_CTRL_W;
  localparam PW = `SMB_PROG_W;

  function automatic [NI-1:0] shape_mask(input integer first, input integer count);
    for (int k = 0; k < NI; k++) begin
      shape_mask[k] = (k >= first) && (k < first + count);
    end
  endfunction

  localparam [NI-1:0] MASK_A = shape_mask(0, NUM_A);
  localparam [NI-1:0] MASK_B = shape_mask(NUM_A, NUM_B);
  localparam [NI-1:0] MASK_C = shape_mask(NUM_A + NUM_B, NUM_C);
  localparam [NI-1:0] MASK_D = shape_mask(NUM_A + NUM_B + NUM_C, NUM_D);

  // ==========================================================================
  // Inputs by instance
  // ==========================================================================
  wire [NI-1:0] pin_active;
  wire [NC*GW-1:0] ctrl_group;

  assign pin_active[0+:NUM_A]     = pin_active_a;
  assign pin_active[NUM_A+:NUM_B] = pin_active_b;

  generate
    if (NUM_C > 0) begin : g_pin_c
      assign pin_active[NUM_A+NUM_B+:NUM_C] = pin_active_c;
    end
    if (NUM_D > 0) begin : g_pin_d
      assign pin_active[NUM_A+NUM_B+NUM_C+:NUM_D] = pin_active_d;
    end
    for (genvar c = 0; c < NC; c++) begin : g_group
      assign ctrl_group[c*GW+:GW] = ctrl_status[c*16+`SMB_CST_GROUP_LO+:GW];
    end
  endgenerate

  // Cycles from the start pulse to the first operation at the macro pins of
  // an unfrozen controller (PRIME0, PRIME1 and GO, then the sequencer,
  // address, issue and macro input registers). The specification leaves
  // this latency open, so it is taken from the controller pipeline.
  localparam START_LATENCY = 7;

  // lane cost of a sweep: the entry gap, every step and the gap slots that
  // follow each step switch's END
  function automatic [31:0] sweep_cost(input [31:0] cost, input [3:0] mask, input [2:0] gap);
    reg [31:0] steps;
    begin
      steps = {31'd0, mask[0]} + {31'd0, mask[1]} + {31'd0, mask[2]} + {31'd0, mask[3]};
      if (steps == 32'd0) begin
        sweep_cost = cost;
      end else begin
        sweep_cost = {29'd0, gap} + steps * cost + (steps - 32'd1) * ({29'd0, gap} - 32'd1);
      end
    end
  endfunction

  // Shapes A and B run a spare pass ahead of the main pass under either
  // built-in program. Its words are 2 x 2^COL_BITS for A and 2^COL_BITS for B.
  // ROM read has no LOOP, so it runs one background per pass.
  localparam SPARE_WORDS_A = 2 << `SMB_A_COL_BITS;
  localparam SPARE_WORDS_B = 1 << `SMB_B_COL_BITS;

  // ==========================================================================
  // Built-in program cost
  // ==========================================================================
  function automatic [31:0] pass_cost(input [PW-1:0] prog, input [3:0] backgrounds,
                                      input [31:0] words);
    if (prog == `SMB_PROG_ROM_READ) begin
      pass_cost = words + 32'd1;
    end else if (prog == `SMB_PROG_TWO_PORT) begin
      pass_cost = 32'd18 * words + 32'd1;
    end else begin
      pass_cost = {28'd0, backgrounds} * (32'd14 * words + 32'd1) + 32'd1;
    end
  endfunction

  // A transparent lane of shape A, B or C runs a prediction pass and a test
  // pass over the main array only. The built-in transparent March C+ reads 9
  // and issues 13 operations plus 4 bubbles per word and background, and the
  // ROM read program one read per word in each pass.
  function automatic [31:0] tp_lane_cost(input [PW-1:0] prog, input [3:0] backgrounds,
                                         input [31:0] words);
    if (prog == `SMB_PROG_ROM_READ) begin
      tp_lane_cost = 32'd2 * words + 32'd2;
    end else begin
      tp_lane_cost = {28'd0, backgrounds} * (32'd26 * words + 32'd2) + 32'd2;
    end
  endfunction

  function automatic [31:0] main_words(input [3:0] row_bits, input integer col_bits);
    main_words = 32'd1 << ({28'd0, row_bits} + col_bits);
  endfunction

  // ==========================================================================
  // Group membership
  // ==========================================================================
  // The scheduler ends an aborted group one cycle before the controller sees
  // the abort, so the abort cycle does not count as running. A transparent
  // group whose controller showed defer in the cycle before keeps its members
  // until the controller is idle.
  reg [NC*NI-1:0] running;
  reg [   NC-1:0] defer_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      defer_q <= {NC{1'b0}};
    end else begin
      defer_q <= ctl_defer;
    end
  end
  reg [NC*NI-1:0] running_q;
  reg [   NI-1:0] test_sel_q;
  reg [NI*CW-1:0] ctrl_sel_q;
  reg [   NC-1:0] lane_d_write_q;

  always @(*) begin : membership
    integer c;
    integer i;

    for (c = 0; c < NC; c = c + 1) begin
      for (i = 0; i < NI; i = i + 1) begin
        running[c*NI+i] = ctrl_busy[c] && (!ctl_abort || defer_q[c]) && cfg_inst_en[i] &&
                          (cfg_inst_group[i*GW+:GW] == ctrl_group[c*GW+:GW]);
      end
    end
  end

  // the macro input register view of the previous cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      running_q      <= {(NC * NI) {1'b0}};
      test_sel_q     <= {NI{1'b0}};
      ctrl_sel_q     <= {(NI * CW) {1'b0}};
      lane_d_write_q <= {NC{1'b0}};
    end else begin
      running_q      <= running;
      test_sel_q     <= inst_test_sel;
      ctrl_sel_q     <= inst_ctrl_sel;
      lane_d_write_q <= lane_d_write;
    end
  end

  // ==========================================================================
  // Operations at the macro pins
  // ==========================================================================
  // The ROM collar drops lane writes, so a write on the ROM lane counts as
  // an operation of its lane once a member collar has taken it.
  reg [   NC-1:0] member_op;
  reg [NS*NC-1:0] lane_op;
  reg [NS*NC-1:0] lane_op_d1;
  reg [NS*NC-1:0] lane_op_d2;
  reg [NS*NC-1:0] lane_op_d3;

  always @(*) begin : pin_ops
    integer c;
    reg [NI-1:0] members;

    for (c = 0; c < NC; c = c + 1) begin
      members         = running_q[c*NI+:NI];
      member_op[c]    = |(members & pin_active);
      lane_op[0*NC+c] = |(members & pin_active & MASK_A);
      lane_op[1*NC+c] = |(members & pin_active & MASK_B);
      lane_op[2*NC+c] = |(members & pin_active & MASK_C);
      lane_op[3*NC+c] = |(members & pin_active & MASK_D) | (lane_d_write_q[c] & |(members & MASK_D));
    end
  end

  // A signature compare marker is at the pins one cycle after the lane bus
  // and reaches the tag line like a read, with no macro operation.
  reg [NS*NC-1:0] marker_op;

  always @(posedge clk) begin : markers
    integer c;

    for (c = 0; c < NC; c = c + 1) begin
      if (!rst_n) begin
        marker_op[0*NC+c] <= 1'b0;
        marker_op[1*NC+c] <= 1'b0;
        marker_op[2*NC+c] <= 1'b0;
        marker_op[3*NC+c] <= 1'b0;
      end else begin
        marker_op[0*NC+c] <= lane_a_sig_check[c] & |(running[c*NI+:NI] & MASK_A);
        marker_op[1*NC+c] <= lane_b_sig_check[c] & |(running[c*NI+:NI] & MASK_B);
        marker_op[2*NC+c] <= lane_c_sig_check[c] & |(running[c*NI+:NI] & MASK_C);
        marker_op[3*NC+c] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_op_d1 <= {(NS * NC) {1'b0}};
      lane_op_d2 <= {(NS * NC) {1'b0}};
      lane_op_d3 <= {(NS * NC) {1'b0}};
    end else begin
      lane_op_d1 <= lane_op | marker_op;
      lane_op_d2 <= lane_op_d1;
      lane_op_d3 <= lane_op_d2;
    end
  end

  // In scan mode the collars keep operations off the macro pins, so the
  // pin view of the tag line waits until scan mode has been low long enough.
  reg [3:0] scan_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_q <= 4'd0;
    end else begin
      scan_q <= {scan_q[2:0], scan_mode};
    end
  end

  wire scan_recent = scan_mode | (|scan_q);


  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Budget and global fail
  // ==========================================================================
  a_weight_in_budget :
  assert property (disable iff (!rst_n) active_weight <= cfg_budget);

  a_fail_final :
  assert property (disable iff (!rst_n) mbist_done |-> $stable(mbist_fail));

  // A fail reaches the overflow count 4 cycles after its pulse, so done
  // must not rise in the 3 cycles after one.
  a_done_after_log :
  assert property (disable iff (!rst_n)
      $rose(mbist_done) |-> $past(mbist_dyn_fail == '0, 1) && $past(mbist_dyn_fail == '0, 2) &&
      $past(mbist_dyn_fail == '0, 3));

  // ==========================================================================
  // Per controller
  // ==========================================================================
  genvar gc;
  genvar gi;
  genvar gs;
  generate
    for (gc = 0; gc < NC; gc = gc + 1) begin : g_ctrl
      wire [PW-1:0] prog        = ctl_prog[gc*PW+:PW];
      wire [NS-1:0] lanes       = ctl_lane_en[gc*NS+:NS];
      wire [   3:0] backgrounds = cfg_bg_count[gc*4+:4];

      wire [  31:0] cost_a;
      wire [  31:0] cost_b;
      wire [  31:0] cost_c;
      wire [  31:0] cost_d;
      reg  [  31:0] lane_max;

      // ----------------------------------------------------------------------
      // Group bound
      // ----------------------------------------------------------------------
      // Lane cost from the configuration sampled at the start pulse, which
      // the lock keeps stable through the run.
      wire [  31:0] words_a = main_words(cfg_row_bits[`SMB_SHAPE_A*4+:4], `SMB_A_COL_BITS);
      wire [  31:0] words_b = main_words(cfg_row_bits[`SMB_SHAPE_B*4+:4], `SMB_B_COL_BITS);
      wire [  31:0] words_c = main_words(cfg_row_bits[`SMB_SHAPE_C*4+:4], `SMB_C_COL_BITS);
      wire          tp = ctl_tp[gc];
      wire [   3:0] margin = ctl_margin[gc*4+:4];

      assign cost_a = tp ? tp_lane_cost(prog, backgrounds, words_a) :
                      pass_cost(prog, backgrounds, SPARE_WORDS_A) +
                      pass_cost(prog, backgrounds, words_a);
      assign cost_b = tp ? tp_lane_cost(prog, backgrounds, words_b) :
                      pass_cost(prog, backgrounds, SPARE_WORDS_B) +
                      pass_cost(prog, backgrounds, words_b);
      assign cost_c = tp ? tp_lane_cost(prog, backgrounds, words_c) :
                      pass_cost(prog, backgrounds, words_c);
      assign cost_d = pass_cost(prog, backgrounds, main_words(
                          cfg_row_bits[`SMB_SHAPE_D*4+:4], `SMB_D_COL_BITS));

      wire [  31:0] sweep_a = sweep_cost(cost_a, margin, cfg_margin_gap);
      wire [  31:0] sweep_b = sweep_cost(cost_b, margin, cfg_margin_gap);
      wire [  31:0] sweep_c = sweep_cost(cost_c, margin, cfg_margin_gap);
      wire [  31:0] sweep_d = sweep_cost(cost_d, margin, cfg_margin_gap);

      always @(*) begin
        lane_max = 32'd0;
        if (lanes[`SMB_SHAPE_A] && sweep_a > lane_max) lane_max = sweep_a;
        if (lanes[`SMB_SHAPE_B] && sweep_b > lane_max) lane_max = sweep_b;
        if (lanes[`SMB_SHAPE_C] && sweep_c > lane_max) lane_max = sweep_c;
        if (lanes[`SMB_SHAPE_D] && sweep_d > lane_max) lane_max = sweep_d;
      end

      // Only built-in programs open the window, because the bound of a user
      // program needs its executed instruction stream. The window runs from
      // the start pulse to the controller's done, which leads GROUP_DONE by
      // one cycle, so SMB_DONE_DELAY enters the bound less one.
      reg         window_reg;
      reg         waited_reg;
      reg  [31:0] cycles_reg;
      reg  [31:0] frozen_reg;
      reg  [31:0] bound_reg;

      wire        start_taken = ctl_start[gc] && !ctrl_busy[gc] && !ctl_abort;
      wire [31:0] frozen_now = frozen_reg + {31'd0, ctrl_frozen[gc]};

      // A member's final allocation may hold done up to its own bound. Only
      // final_busy at or after the cycle done is due counts, because a short
      // signature compare ends before it.
      wire        done_due_now = (cycles_reg >= bound_reg + frozen_now);
      wire        waited_now = waited_reg | (final_busy[gc] & done_due_now);

      always @(posedge clk) begin
        if (!rst_n) begin
          window_reg <= 1'b0;
          waited_reg <= 1'b0;
          cycles_reg <= 32'd0;
          frozen_reg <= 32'd0;
          bound_reg  <= 32'd0;
        end else if (start_taken) begin
          // the count includes the start cycle itself
          window_reg <= (prog != `SMB_PROG_USER);
          waited_reg <= 1'b0;
          cycles_reg <= 32'd2;
          frozen_reg <= 32'd0;
          bound_reg  <= START_LATENCY + lane_max + `SMB_DONE_DELAY - 1;
        end else if (ctl_abort || ctrl_done[gc]) begin
          window_reg <= 1'b0;
        end else if (window_reg) begin
          cycles_reg <= cycles_reg + 32'd1;
          frozen_reg <= frozen_now;
          waited_reg <= waited_now;
        end
      end

      wire [31:0] final_allowance = waited_now ? `SMB_RA_FINAL_MAX : 32'd0;

      a_builtin_bound :
      assert property (disable iff (!rst_n)
          window_reg |-> cycles_reg <= bound_reg + frozen_now + final_allowance);

      // the count of a built-in program is exact when nothing froze or waited
      a_builtin_exact :
      assert property (disable iff (!rst_n)
          (window_reg && ctrl_done[gc] && frozen_now == 32'd0 && !waited_now) |->
          cycles_reg == bound_reg);

      // ----------------------------------------------------------------------
      // Hold, freeze and pause
      // ----------------------------------------------------------------------
      a_freeze_follows_hold :
      assert property (disable iff (!rst_n)
          1'b1 |=> ctrl_frozen[gc] == $past(mbist_hold[gc] || cfg_sw_hold[gc] || log_hold[gc]));

      a_frozen_pins_idle :
      assert property (disable iff (!rst_n) ctrl_frozen[gc] |=> !member_op[gc]);

      a_hold_pins_idle :
      assert property (disable iff (!rst_n) mbist_hold[gc] |-> ##2 !member_op[gc]);

      a_paused_pins_idle :
      assert property (disable iff (!rst_n) mbist_paused[gc] |-> !member_op[gc]);

      // ----------------------------------------------------------------------
      // Collar routing
      // ----------------------------------------------------------------------
      for (gi = 0; gi < NI; gi = gi + 1) begin : g_member
        a_member_routed :
        assert property (disable iff (!rst_n)
            running[gc*NI+gi] |-> inst_test_sel[gi] && inst_ctrl_sel[gi*CW+:CW] == gc);
      end

      // ----------------------------------------------------------------------
      // Tags
      // ----------------------------------------------------------------------
      for (gs = 0; gs < NS; gs = gs + 1) begin : g_lane
        a_pin_op_tagged :
        assert property (disable iff (!rst_n || scan_recent)
            lane_op_d3[gs*NC+gc] |-> tag_valid[gs*NC+gc]);

        a_tag_has_pin_op :
        assert property (disable iff (!rst_n || scan_recent)
            tag_valid[gs*NC+gc] |-> lane_op_d3[gs*NC+gc]);
      end
    end
  endgenerate

  // ==========================================================================
  // Per instance
  // ==========================================================================
  generate
    for (gi = 0; gi < NI; gi = gi + 1) begin : g_inst
      wire [CW-1:0] owner = ctrl_sel_q[gi*CW+:CW];

      a_test_op_in_running_group :
      assert property (disable iff (!rst_n)
          (test_sel_q[gi] && pin_active[gi]) |-> running_q[owner*NI+gi]);
    end
  endgenerate

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_top smb_top_checker #(
    .NUM_CTRL(NUM_CTRL),
    .NUM_A   (NUM_A),
    .NUM_B   (NUM_B),
    .NUM_C   (NUM_C),
    .NUM_D   (NUM_D)
) u_top_checker (
    .clk           (clk),
    .rst_n         (rst_n_sync),
    .ctl_start     (ctl_start),
    .ctl_prog      (ctl_prog),
    .ctl_tp        (ctl_tp),
    .ctl_margin    (ctl_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .ctl_defer     (ctrl_defer),
    .ctl_lane_en   (ctl_lane_en),
    .ctl_abort     (ctl_abort),
    .ctrl_busy     (ctrl_busy),
    .ctrl_done     (ctrl_done),
    .ctrl_frozen   (ctrl_frozen),
    .ctrl_status   (ctrl_status),
    .cfg_bg_count  (cfg_bg_count),
    .cfg_row_bits  ({
      cfg_topo[`SMB_SHAPE_D*12+`SMB_TOPO_ROW_BITS_LO+:4],
      cfg_topo[`SMB_SHAPE_C*12+`SMB_TOPO_ROW_BITS_LO+:4],
      cfg_topo[`SMB_SHAPE_B*12+`SMB_TOPO_ROW_BITS_LO+:4],
      cfg_topo[`SMB_SHAPE_A*12+`SMB_TOPO_ROW_BITS_LO+:4]
    }),
    .cfg_sw_hold   (cfg_sw_hold),
    .log_hold      (log_hold),
    .final_busy    (final_busy),
    .cfg_budget    (cfg_budget),
    .cfg_inst_en   (cfg_inst_en),
    .cfg_inst_group(cfg_inst_group),
    .active_weight (active_weight),
    .mbist_hold    (mbist_hold),
    .mbist_paused  (mbist_paused),
    .mbist_done    (mbist_done),
    .mbist_fail    (mbist_fail),
    .mbist_dyn_fail(mbist_dyn_fail),
    .inst_test_sel (inst_test_sel),
    .inst_ctrl_sel (inst_ctrl_sel),
    .pin_active_a  (m_mem_a_ce),
    .pin_active_b  (m_mem_b_ce),
    .pin_active_c  (m_mem_c_wen | m_mem_c_ren),
    .pin_active_d  (m_mem_d_ce),
    .scan_mode     (scan_mode),
    .lane_d_write  (lane_d_valid & lane_d_we),
    .lane_a_sig_check(lane_a_sig_check),
    .lane_b_sig_check(lane_b_sig_check),
    .lane_c_sig_check(lane_c_sig_check),
    .tag_valid     ({tag_d_valid, tag_c_valid, tag_b_valid, tag_a_valid})
);
