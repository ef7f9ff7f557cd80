// ============================================================================
// smb_tp_sig.v : transparent test signature and compare
// ============================================================================
`include "smb_defs.vh"

module smb_tp_sig #(
    parameter DATA_W = 72
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   test_sel,
    input  wire                   clear_fail,
    // markers at the macro pins
    input  wire                   sig_load,
    input  wire                   sig_check,
    // held word of a transparent read
    input  wire                   data_valid,
    input  wire [     DATA_W-1:0] data,
    // bits to flip in the word that stepped the signature in the cycle before
    input  wire [     DATA_W-1:0] fix,
    // fails
    output wire                   dyn_fail,
    output wire                   fail_sticky,
    output wire [`SMB_MISR_W-1:0] fail_vec
);

  localparam MISR_W = `SMB_MISR_W;
  localparam STEPS = (DATA_W + MISR_W - 1) / MISR_W;
  localparam PAD_W = STEPS * MISR_W;
  localparam [MISR_W-1:0] POLY = `SMB_MISR_POLY;

  // ==========================================================================
  // Group start
  // ==========================================================================
  // The clear is registered, so only a local flop fans out to the signature
  // and predicted registers. It acts one cycle after the rise of test_sel,
  // two cycles before the first read of the group can step the signature.
  reg test_sel_reg;
  reg start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      test_sel_reg <= 1'b0;
      start_reg    <= 1'b0;
    end else begin
      test_sel_reg <= test_sel;
      start_reg    <= test_sel & ~test_sel_reg;
    end
  end

  // ==========================================================================
  // Marker delay
  // ==========================================================================
  // A read at the pins in the cycle before the marker steps the signature
  // two cycles after the marker reaches the pins, so the marker acts then.
  localparam MARK_DELAY = 2;

  reg [MARK_DELAY-1:0] load_delay_reg;
  reg [MARK_DELAY-1:0] check_delay_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_delay_reg  <= {MARK_DELAY{1'b0}};
      check_delay_reg <= {MARK_DELAY{1'b0}};
    end else begin
      load_delay_reg  <= {load_delay_reg[MARK_DELAY-2:0], sig_load};
      check_delay_reg <= {check_delay_reg[MARK_DELAY-2:0], sig_check};
    end
  end

  wire load_act = load_delay_reg[MARK_DELAY-1];
  wire check_act = check_delay_reg[MARK_DELAY-1];

  // ==========================================================================
  // Signature register
  // ==========================================================================
  wire [PAD_W-1:0] data_pad;
  wire [PAD_W-1:0] fix_pad;

  generate
    if (PAD_W > DATA_W) begin : g_pad
      assign data_pad = {{(PAD_W - DATA_W) {1'b0}}, data};
      assign fix_pad  = {{(PAD_W - DATA_W) {1'b0}}, fix};
    end else begin : g_no_pad
      assign data_pad = data;
      assign fix_pad  = fix;
    end
  endgenerate

  reg [MISR_W-1:0] misr_reg;
  reg [MISR_W-1:0] misr_base;
  reg [MISR_W-1:0] misr_step;
  reg [MISR_W-1:0] misr_fix;
  reg [MISR_W-1:0] predicted_reg;

  // The correction of a word arrives one cycle after the word stepped the
  // signature. The step is linear, so the late bits are stepped from zero
  // and added to the register, and every reader takes misr_view.
  always @(*) begin : fix_step
    integer k;
    misr_fix = {MISR_W{1'b0}};
    for (k = 0; k < STEPS; k = k + 1) begin
      misr_fix = {misr_fix[MISR_W-2:0], 1'b0} ^ ({MISR_W{misr_fix[MISR_W-1]}} & POLY) ^
          fix_pad[k*MISR_W+:MISR_W];
    end
  end

  wire [MISR_W-1:0] misr_view = misr_reg ^ misr_fix;

  // one step per 64-bit slice of the word, lowest slice first
  always @(*) begin : signature_step
    integer k;
    misr_base = (start_reg | load_act) ? {MISR_W{1'b0}} : misr_view;
    misr_step = misr_base;
    for (k = 0; k < STEPS; k = k + 1) begin
      misr_step = {misr_step[MISR_W-2:0], 1'b0} ^ ({MISR_W{misr_step[MISR_W-1]}} & POLY) ^
          data_pad[k*MISR_W+:MISR_W];
    end
  end

  wire [MISR_W-1:0] misr_next = data_valid ? misr_step : misr_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      misr_reg      <= {MISR_W{1'b0}};
      predicted_reg <= {MISR_W{1'b0}};
    end else begin
      misr_reg <= misr_next;
      if (start_reg) begin
        predicted_reg <= {MISR_W{1'b0}};
      end else if (load_act) begin
        predicted_reg <= misr_view;
      end
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  wire [MISR_W-1:0] diff = misr_view ^ predicted_reg;
  wire              miss = check_act & (|diff);

  reg  [MISR_W-1:0] diff_reg;
  reg               dyn_fail_reg;
  reg               fail_sticky_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dyn_fail_reg    <= 1'b0;
      fail_sticky_reg <= 1'b0;
    end else begin
      dyn_fail_reg    <= miss;
      fail_sticky_reg <= miss | (fail_sticky_reg & ~clear_fail);
    end
  end

  always @(posedge clk) begin
    if (check_act) begin
      diff_reg <= diff;
    end
  end

  assign dyn_fail    = dyn_fail_reg;
  assign fail_sticky = fail_sticky_reg;
  assign fail_vec    = diff_reg;

endmodule
