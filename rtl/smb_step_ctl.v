// ============================================================================
// smb_step_ctl.v : margin sweep steps, gaps and lane markers
// ============================================================================
`include "smb_defs.vh"

module smb_step_ctl (
    input  wire                           clk,
    input  wire                           rst_n,
    // run control
    input  wire                           init,
    input  wire                           lane_en,
    input  wire                           transparent,
    input  wire                           flush,
    input  wire                           stall,
    input  wire                           advance,
    input  wire                           go,
    // configuration
    input  wire [  `SMB_MARGIN_STEPS-1:0] mask,
    input  wire [`SMB_MARGIN_TABLE_W-1:0] settings,
    input  wire [     `SMB_MGN_GAP_W-1:0] gap,
    // sequencer
    input  wire                           step_sent,
    output wire                           step_more,
    input  wire                           step_load,
    input  wire                           step_end,
    input  wire                           main_end,
    output wire                           gap_hold,
    // issue register level
    output wire                           issue_set,
    output wire                           issue_exit,
    output wire                           issue_end,
    output wire [      `SMB_MARGIN_W-1:0] issue_value,
    output wire [        `SMB_STEP_W-1:0] issue_step
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam NS = `SMB_MARGIN_STEPS;
  localparam SW = `SMB_STEP_W;
  localparam MW = `SMB_MARGIN_W;
  localparam GW = `SMB_MGN_GAP_W;

  localparam [NS-1:0] BIT_ONE = 1;
  localparam [GW-1:0] GAP_ONE = 1;

  function [SW-1:0] lowest;
    input [NS-1:0] bits;
    integer k;
    begin
      lowest = {SW{1'b0}};
      for (k = NS - 1; k >= 0; k = k - 1) begin
        if (bits[k]) begin
          lowest = k[SW-1:0];
        end
      end
    end
  endfunction

  // A transparent group never runs a sweep, because the registers refuse
  // the combination.
  wire          sweep_start = lane_en & ~transparent & (|mask);
  wire [NS-1:0] mask_above = mask & (mask - BIT_ONE);

  // --------------------------------------------------------------------------
  // Step state
  // --------------------------------------------------------------------------
  // The fetch path runs ahead of execution, so it keeps its own count of the
  // steps left and stamps it on the END word it sends.
  reg           sweep_reg;
  reg  [NS-1:0] fetch_rest_reg;
  reg  [NS-1:0] rest_reg;
  reg  [SW-1:0] step_reg;
  reg           entry_wait_reg;
  reg           entry_mark_reg;
  reg  [GW-1:0] gap_left_reg;

  wire [SW-1:0] next_step = lowest(rest_reg);
  wire          gap_start = (go & entry_wait_reg) | step_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg      <= 1'b0;
      fetch_rest_reg <= {NS{1'b0}};
      rest_reg       <= {NS{1'b0}};
      step_reg       <= {SW{1'b0}};
      entry_wait_reg <= 1'b0;
      entry_mark_reg <= 1'b0;
      gap_left_reg   <= {GW{1'b0}};
    end else if (flush) begin
      entry_wait_reg <= 1'b0;
      entry_mark_reg <= 1'b0;
      gap_left_reg   <= {GW{1'b0}};
    end else if (init) begin
      sweep_reg      <= sweep_start;
      fetch_rest_reg <= sweep_start ? mask_above : {NS{1'b0}};
      rest_reg       <= sweep_start ? mask_above : {NS{1'b0}};
      step_reg       <= sweep_start ? lowest(mask) : {SW{1'b0}};
      entry_wait_reg <= sweep_start;
      entry_mark_reg <= 1'b0;
      gap_left_reg   <= {GW{1'b0}};
    end else begin
      if (step_sent) begin
        fetch_rest_reg <= fetch_rest_reg & (fetch_rest_reg - BIT_ONE);
      end
      if (advance) begin
        entry_mark_reg <= go & entry_wait_reg;
        if (go) begin
          entry_wait_reg <= 1'b0;
        end
        if (step_end) begin
          step_reg <= next_step;
          rest_reg <= rest_reg & (rest_reg - BIT_ONE);
        end
        if (gap_start) begin
          gap_left_reg <= gap - GAP_ONE;
        end else if (gap_left_reg != {GW{1'b0}}) begin
          gap_left_reg <= gap_left_reg - GAP_ONE;
        end
      end
    end
  end

  assign step_more = |fetch_rest_reg;

  // The entry gap holds the first load from the go cycle on. A step gap
  // starts when its END is loaded, so the END runs in the cycle after and
  // the next load waits G-1 cycles.
  assign gap_hold  = entry_wait_reg | (gap_left_reg != {GW{1'b0}});

  // --------------------------------------------------------------------------
  // Markers
  // --------------------------------------------------------------------------
  // The entry marker takes the slot after go, where instruction 0 would run
  // without a sweep. The markers then follow the operation stages.
  wire [SW-1:0] value_step = entry_mark_reg ? step_reg : next_step;

  wire          mark_set = entry_mark_reg | step_end;
  wire          mark_exit = main_end & sweep_reg;
  wire          mark_end = step_end | mark_exit;
  wire [MW-1:0] mark_value = settings[value_step*MW+:MW];

  reg           stage2_set_reg;
  reg           stage2_exit_reg;
  reg           stage2_end_reg;
  reg  [MW-1:0] stage2_value_reg;
  reg  [SW-1:0] stage2_step_reg;
  reg           issue_set_reg;
  reg           issue_exit_reg;
  reg           issue_end_reg;
  reg  [MW-1:0] issue_value_reg;
  reg  [SW-1:0] issue_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_set_reg  <= 1'b0;
      stage2_exit_reg <= 1'b0;
      stage2_end_reg  <= 1'b0;
      issue_set_reg   <= 1'b0;
      issue_exit_reg  <= 1'b0;
      issue_end_reg   <= 1'b0;
    end else if (flush | init) begin
      stage2_set_reg  <= 1'b0;
      stage2_exit_reg <= 1'b0;
      stage2_end_reg  <= 1'b0;
      issue_set_reg   <= 1'b0;
      issue_exit_reg  <= 1'b0;
      issue_end_reg   <= 1'b0;
    end else if (~stall) begin
      stage2_set_reg  <= mark_set;
      stage2_exit_reg <= mark_exit;
      stage2_end_reg  <= mark_end;
      issue_set_reg   <= stage2_set_reg;
      issue_exit_reg  <= stage2_exit_reg;
      issue_end_reg   <= stage2_end_reg;
    end
  end

  // The step is reset so that a group without a sweep shows step 0 on
  // every slot from the first one on.
  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_step_reg <= {SW{1'b0}};
      issue_step_reg  <= {SW{1'b0}};
    end else if (~stall) begin
      stage2_step_reg <= step_reg;
      issue_step_reg  <= stage2_step_reg;
    end
  end

  always @(posedge clk) begin
    if (~stall) begin
      stage2_value_reg <= mark_value;
      issue_value_reg  <= stage2_value_reg;
    end
  end

  assign issue_set   = issue_set_reg;
  assign issue_exit  = issue_exit_reg;
  assign issue_end   = issue_end_reg;
  assign issue_value = issue_value_reg;
  assign issue_step  = issue_step_reg;

endmodule
