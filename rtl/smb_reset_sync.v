// ============================================================================
// smb_reset_sync.v : two-flop reset synchronizer
// ============================================================================
module smb_reset_sync (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  localparam STAGES = 2;

  // The flops carry no reset of their own. The raw reset is sampled as data,
  // so assertion and release both take two clk edges.
  reg [STAGES-1:0] sync_reg;

  always @(posedge clk) begin
    sync_reg <= {sync_reg[STAGES-2:0], rst_n_in};
  end

  assign rst_n_out = sync_reg[STAGES-1];

endmodule
