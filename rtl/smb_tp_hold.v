// ============================================================================
// smb_tp_hold.v : transparent held word, write data and signature
// ============================================================================
`include "smb_defs.vh"

module smb_tp_hold #(
    parameter DATA_W = 72
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   test_sel,
    input  wire                   clear_fail,
    // operation loading the macro input register
    input  wire                   tp_write,
    input  wire [     DATA_W-1:0] pattern,
    // transparent read at the macro pins and its data
    input  wire                   rd_at_pins,
    input  wire [     DATA_W-1:0] rd_pattern,
    input  wire [     DATA_W-1:0] rd_data,
    // corrected bits of the signature word, a cycle after the word
    input  wire [     DATA_W-1:0] sig_fix,
    // markers at the macro pins
    input  wire                   sig_load,
    input  wire                   sig_check,
    // write data
    output wire                   bypass,
    output wire [     DATA_W-1:0] bypass_wdata,
    output wire [     DATA_W-1:0] held_wdata,
    // signature fails
    output wire                   dyn_fail,
    output wire                   fail_sticky,
    output wire [`SMB_MISR_W-1:0] fail_vec
);

  // ==========================================================================
  // Read data valid
  // ==========================================================================
  reg rd_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= rd_at_pins;
    end
  end

  // ==========================================================================
  // Held word
  // ==========================================================================
  reg              held_valid_reg;
  reg [DATA_W-1:0] held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= rd_valid_reg;
    end
  end

  // Reset although the word is read only after a load, because without it
  // the held word keeps the gate-level write data mux unknown from X.
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {DATA_W{1'b0}};
    end else if (rd_valid_reg) begin
      held_reg <= rd_data ^ rd_pattern;
    end
  end

  // ==========================================================================
  // Write data
  // ==========================================================================
  // A transparent write stores the held word XOR its own pattern. Right after
  // the read of the word, with one idle cycle between them, the read data is
  // still on the macro pins and is taken from there. The key is formed from
  // registers only, so the read data passes one XOR before the collar's mux.
  wire [DATA_W-1:0] bypass_key = rd_pattern ^ pattern;

  assign bypass       = tp_write & rd_valid_reg;
  assign bypass_wdata = rd_data ^ bypass_key;
  assign held_wdata   = held_reg ^ pattern;

  // ==========================================================================
  // Signature
  // ==========================================================================
  smb_tp_sig #(
      .DATA_W(DATA_W)
  ) u_tp_sig (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_sel   (test_sel),
      .clear_fail (clear_fail),
      .sig_load   (sig_load),
      .sig_check  (sig_check),
      .data_valid (held_valid_reg),
      .data       (held_reg),
      .fix        (sig_fix),
      .dyn_fail   (dyn_fail),
      .fail_sticky(fail_sticky),
      .fail_vec   (fail_vec)
  );

endmodule
