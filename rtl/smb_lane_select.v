// ============================================================================
// smb_lane_select.v : controller lane select and data expansion
// ============================================================================
`include "smb_defs.vh"

module smb_lane_select #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter ADDR_W   = 13,
    parameter WIDTH    = 74,
    parameter ECC_WORDS = 0
) (
    input  wire [                                    `SMB_CTRL_W-1:0] ctrl_sel,
    // lane buses of the controllers
    input  wire [                                       NUM_CTRL-1:0] s_lane_valid,
    input  wire [                                       NUM_CTRL-1:0] s_lane_we,
    input  wire [                                       NUM_CTRL-1:0] s_lane_spare,
    input  wire [                                NUM_CTRL*ADDR_W-1:0] s_lane_addr,
    input  wire [                                       NUM_CTRL-1:0] s_lane_lfsr_sel,
    input  wire [                                       NUM_CTRL-1:0] s_lane_x_even,
    input  wire [                                       NUM_CTRL-1:0] s_lane_x_odd,
    input  wire [                           NUM_CTRL*`SMB_LFSR_W-1:0] s_lane_lfsr,
    input  wire [                                       NUM_CTRL-1:0] s_lane_tp,
    input  wire [                                       NUM_CTRL-1:0] s_lane_sig_load,
    input  wire [                                       NUM_CTRL-1:0] s_lane_sig_check,
    input  wire [                                       NUM_CTRL-1:0] s_lane_ecc,
    input  wire [                                       NUM_CTRL-1:0] s_lane_ecc_corr,
    input  wire [NUM_CTRL*`SMB_ECC_CHECK_W*`SMB_SLOTS(ECC_WORDS)-1:0] s_lane_chk,
    // selected operation
    output wire                                                       lane_valid,
    output wire                                                       lane_we,
    output wire                                                       lane_spare,
    output wire [                                         ADDR_W-1:0] lane_addr,
    output wire [                                          WIDTH-1:0] lane_data,
    output wire                                                       lane_tp,
    output wire                                                       lane_sig_load,
    output wire                                                       lane_sig_check,
    output wire                                                       lane_ecc,
    output wire                                                       lane_ecc_corr
);

  // ==========================================================================
  // Controller slot
  // ==========================================================================
  // A group names only a built controller, so the select keeps just the
  // bits that address one.
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  wire [     SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];

  // ==========================================================================
  // Select
  // ==========================================================================
  wire                   lane_lfsr_sel;
  wire                   lane_x_even;
  wire                   lane_x_odd;
  wire [`SMB_LFSR_W-1:0] lane_lfsr;

  assign lane_valid     = s_lane_valid[slot];
  assign lane_we        = s_lane_we[slot];
  assign lane_spare     = s_lane_spare[slot];
  assign lane_addr      = s_lane_addr[slot*ADDR_W+:ADDR_W];
  assign lane_lfsr_sel  = s_lane_lfsr_sel[slot];
  assign lane_x_even    = s_lane_x_even[slot];
  assign lane_x_odd     = s_lane_x_odd[slot];
  assign lane_lfsr      = s_lane_lfsr[slot*`SMB_LFSR_W+:`SMB_LFSR_W];

  assign lane_tp        = s_lane_tp[slot];
  assign lane_sig_load  = s_lane_sig_load[slot];
  assign lane_sig_check = s_lane_sig_check[slot];

  // ==========================================================================
  // Expand
  // ==========================================================================
  wire [WIDTH-1:0] expanded;

  smb_data_expand #(
      .WIDTH(WIDTH)
  ) u_expand (
      .lfsr_sel(lane_lfsr_sel),
      .x_even  (lane_x_even),
      .x_odd   (lane_x_odd),
      .lfsr    (lane_lfsr),
      .data    (expanded)
  );

  // ==========================================================================
  // Check bits
  // ==========================================================================
  // The lane encodes the data code itself, so the collar only puts its check
  // bits in the top byte of each code word.
  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam CHECK_W = `SMB_ECC_CHECK_W;
  localparam DATA_BITS = `SMB_ECC_DATA_BITS;

  generate
    if (ECC_WORDS > 0) begin : g_ecc
      localparam CHK_W = CHECK_W * ECC_WORDS;

      wire [CHK_W-1:0] lane_chk = s_lane_chk[slot*CHK_W+:CHK_W];

      assign lane_ecc      = s_lane_ecc[slot];
      assign lane_ecc_corr = s_lane_ecc_corr[slot];

      genvar w;
      for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_word
        assign lane_data[w*WORD_W+:DATA_BITS] = expanded[w*WORD_W+:DATA_BITS];
        assign lane_data[w*WORD_W+DATA_BITS+:CHECK_W] =
            lane_ecc ? lane_chk[w*CHECK_W+:CHECK_W] : expanded[w*WORD_W+DATA_BITS+:CHECK_W];
      end

      if (WIDTH > ECC_WORDS * WORD_W) begin : g_spare_bits
        assign lane_data[WIDTH-1:ECC_WORDS*WORD_W] = expanded[WIDTH-1:ECC_WORDS*WORD_W];
      end
    end else begin : g_no_ecc
      // no code words, so the ECC lane signals stay unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ecc = ^{s_lane_ecc, s_lane_ecc_corr, s_lane_chk};
      /* verilator lint_on UNUSEDSIGNAL */

      assign lane_ecc      = 1'b0;
      assign lane_ecc_corr = 1'b0;
      assign lane_data     = expanded;
    end
  endgenerate

endmodule
