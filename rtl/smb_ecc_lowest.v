// ============================================================================
// smb_ecc_lowest.v : lowest failing bit of one code word
// ============================================================================
`include "smb_defs.vh"

module smb_ecc_lowest (
    input  wire [   `SMB_ECC_WORD_W-1:0] bits,
    output wire [   `SMB_ECC_WORD_W-1:0] rest,
    output reg  [`SMB_ECC_BIT_IDX_W-1:0] index
);

  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam IDX_W = `SMB_ECC_BIT_IDX_W;
  localparam LEVELS = IDX_W;

  // ==========================================================================
  // Prefix OR
  // ==========================================================================
  // The OR of all lower bits is built as a log-depth prefix tree. A ripple
  // chain over 72 bits would not fit the compare stage.
  wire [WORD_W*(LEVELS+1)-1:0] prefix;

  assign prefix[WORD_W-1:0] = bits;

  genvar l;
  genvar b;

  generate
    for (l = 0; l < LEVELS; l = l + 1) begin : g_level
      for (b = 0; b < WORD_W; b = b + 1) begin : g_bit
        if (b >= (1 << l)) begin : g_merge
          assign prefix[WORD_W*(l+1)+b] = prefix[WORD_W*l+b] | prefix[WORD_W*l+b-(1<<l)];
        end else begin : g_pass
          assign prefix[WORD_W*(l+1)+b] = prefix[WORD_W*l+b];
        end
      end
    end
  endgenerate

  // inclusive prefix, shifted up by one bit
  wire [WORD_W-1:0] below = {prefix[WORD_W*LEVELS+:WORD_W-1], 1'b0};
  wire [WORD_W-1:0] lowest = bits & ~below;

  assign rest = bits & below;

  // ==========================================================================
  // Index
  // ==========================================================================
  always @(*) begin : encode
    integer j;
    index = {IDX_W{1'b0}};
    for (j = 0; j < WORD_W; j = j + 1) begin
      index = index | ({IDX_W{lowest[j]}} & j[IDX_W-1:0]);
    end
  end

endmodule
