// ============================================================================
// smb_lane_ecc_checker.sv : check bits and ECC qualifiers of a lane
// ============================================================================
`include "smb_defs.vh"
`include "smb_ecc_h.vh"

module smb_lane_ecc_checker #(
    parameter ECC_WORDS = 0,
    parameter CHK_W     = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   init,
    input logic                   lane_en,
    input logic                   ecc,
    input logic                   ecc_corr,
    input logic                   freeze,
    input logic                   lane_valid,
    input logic                   lane_ecc,
    input logic                   lane_ecc_corr,
    input logic                   lane_lfsr_sel,
    input logic                   lane_x_even,
    input logic                   lane_x_odd,
    input logic [`SMB_LFSR_W-1:0] lane_lfsr,
    input logic [      CHK_W-1:0] lane_chk
);

  // --------------------------------------------------------------------------
  // Reference encoder
  // --------------------------------------------------------------------------
  localparam CW = `SMB_ECC_CHECK_W;
  localparam NW = `SMB_SLOTS(ECC_WORDS);
  localparam LW = `SMB_LFSR_W;
  localparam WORD_BITS = `SMB_ECC_WORD_W;
  localparam DATA_BITS = `SMB_ECC_DATA_BITS;
  localparam logic [WORD_BITS*CW-1:0] ECC_H = `SMB_ECC_H;

  // Expands the data code of every data bit and XORs the columns of the set
  // bits, which is the plain 64-bit encoder the lane avoids.
  function automatic logic [CHK_W-1:0] encode(input logic lfsr_sel, input logic x_even,
                                              input logic x_odd, input logic [LW-1:0] lfsr);
    logic [CHK_W-1:0] chk;
    logic bit_value;
    int bit_index;
    chk = '0;
    for (int w = 0; w < NW; w++) begin
      for (int j = 0; j < DATA_BITS; j++) begin
        bit_index = WORD_BITS * w + j;
        bit_value = (lfsr_sel & lfsr[bit_index%LW]) ^ (bit_index[0] ? x_odd : x_even);
        if (bit_value) begin
          chk[w*CW+:CW] = chk[w*CW+:CW] ^ ECC_H[j*CW+:CW];
        end
      end
    end
    return chk;
  endfunction

  wire [CHK_W-1:0] expected_chk = encode(lane_lfsr_sel, lane_x_even, lane_x_odd, lane_lfsr);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // --------------------------------------------------------------------------
  // Check bits
  // --------------------------------------------------------------------------
  a_chk_encoding :
  assert property (lane_ecc |-> lane_chk == expected_chk);

  a_chk_zero_outside_ecc :
  assert property ((lane_valid && !lane_ecc) |-> lane_chk == '0);

  a_chk_frozen :
  assert property (freeze |=> $stable(lane_chk));

  // --------------------------------------------------------------------------
  // Qualifiers
  // --------------------------------------------------------------------------
  a_ecc_with_op :
  assert property ((lane_ecc || lane_ecc_corr) |-> lane_valid);

  a_corr_needs_ecc :
  assert property (lane_ecc_corr |-> lane_ecc);

  // the group's bits are taken at the start and qualify each of its operations
  logic ecc_group;
  logic ecc_corr_group;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_group      <= 1'b0;
      ecc_corr_group <= 1'b0;
    end else if (init) begin
      ecc_group      <= (ECC_WORDS > 0) && lane_en && ecc;
      ecc_corr_group <= (ECC_WORDS > 0) && lane_en && ecc && ecc_corr;
    end
  end

  a_ecc_of_group :
  assert property (lane_valid |-> (lane_ecc == ecc_group) && (lane_ecc_corr == ecc_corr_group));

endmodule

bind smb_ctrl_lane smb_lane_ecc_checker #(
    .ECC_WORDS(ECC_WORDS),
    .CHK_W    (CHK_W)
) u_lane_ecc_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .init         (init),
    .lane_en      (lane_en),
    .ecc          (ecc),
    .ecc_corr     (ecc_corr),
    .freeze       (freeze),
    .lane_valid   (m_lane_valid),
    .lane_ecc     (m_lane_ecc),
    .lane_ecc_corr(m_lane_ecc_corr),
    .lane_lfsr_sel(m_lane_lfsr_sel),
    .lane_x_even  (m_lane_x_even),
    .lane_x_odd   (m_lane_x_odd),
    .lane_lfsr    (m_lane_lfsr),
    .lane_chk     (m_lane_chk)
);
