// ============================================================================
// smb_ecc_decode.v : class and correction of one code word syndrome
// ============================================================================
`include "smb_defs.vh"
`include "smb_ecc_h.vh"

module smb_ecc_decode (
    input  wire [`SMB_ECC_CHECK_W-1:0] syndrome,
    output wire [`SMB_ECC_CLASS_W-1:0] code_class,
    output wire [ `SMB_ECC_WORD_W-1:0] flip
);

  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam CHECK_W = `SMB_ECC_CHECK_W;
  localparam [WORD_W*CHECK_W-1:0] H = `SMB_ECC_H;

  // column match, one bit at most since the columns are distinct
  genvar j;

  generate
    for (j = 0; j < WORD_W; j = j + 1) begin : g_column
      assign flip[j] = (syndrome == H[j*CHECK_W+:CHECK_W]);
    end
  endgenerate

  wire clean = (syndrome == {CHECK_W{1'b0}});
  wire correctable = |flip;

  assign code_class = clean ? `SMB_ECC_CLEAN :
      (correctable ? `SMB_ECC_CORRECTABLE : `SMB_ECC_UNCORRECTABLE);

endmodule
