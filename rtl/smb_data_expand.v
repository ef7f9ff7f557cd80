// ============================================================================
// smb_data_expand.v : lane data code to full data word
// ============================================================================
`include "smb_defs.vh"

module smb_data_expand #(
    parameter WIDTH = 72
) (
    input  wire                   lfsr_sel,
    input  wire                   x_even,
    input  wire                   x_odd,
    input  wire [`SMB_LFSR_W-1:0] lfsr,
    output wire [      WIDTH-1:0] data
);

  genvar b;

  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_bit
      if (b % 2 == 1) begin : g_odd
        assign data[b] = (lfsr_sel & lfsr[b%`SMB_LFSR_W]) ^ x_odd;
      end else begin : g_even
        assign data[b] = (lfsr_sel & lfsr[b%`SMB_LFSR_W]) ^ x_even;
      end
    end
  endgenerate

endmodule
