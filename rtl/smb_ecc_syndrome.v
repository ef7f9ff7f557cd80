// ============================================================================
// smb_ecc_syndrome.v : syndrome of one (72,64) code word
// ============================================================================
`include "smb_defs.vh"
`include "smb_ecc_h.vh"

module smb_ecc_syndrome (
    input  wire [ `SMB_ECC_WORD_W-1:0] word,
    output reg  [`SMB_ECC_CHECK_W-1:0] syndrome
);

  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam CHECK_W = `SMB_ECC_CHECK_W;
  localparam [WORD_W*CHECK_W-1:0] H = `SMB_ECC_H;

  // XOR of the columns of the set bits
  always @(*) begin : column_xor
    integer j;
    syndrome = {CHECK_W{1'b0}};
    for (j = 0; j < WORD_W; j = j + 1) begin
      syndrome = syndrome ^ ({CHECK_W{word[j]}} & H[j*CHECK_W+:CHECK_W]);
    end
  end

endmodule
