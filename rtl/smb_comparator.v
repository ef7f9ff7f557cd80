// ============================================================================
// smb_comparator.v : two-stage read compare and fail capture
// ============================================================================
`include "smb_defs.vh"

module smb_comparator #(
    parameter WIDTH  = 74,
    parameter DATA_W = 72,
    parameter ADDR_W = 13
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              clear,
    input  wire              rd_valid,
    input  wire              rd_spare,
    input  wire [ADDR_W-1:0] rd_addr,
    input  wire [ WIDTH-1:0] rd_expected,
    input  wire [ WIDTH-1:0] rd_mask,
    input  wire [ WIDTH-1:0] rd_data,
    output wire              dyn_fail,
    output wire              fail_sticky,
    output wire              spare_fail_sticky,
    output wire              fail_valid,
    output wire [ WIDTH-1:0] fail_vec,
    output wire              fail_pass,
    output wire [ADDR_W-1:0] fail_addr
);

  localparam SPARE_W = WIDTH - DATA_W;

  // ==========================================================================
  // Stage 1 : masked difference
  // ==========================================================================
  reg               diff_valid_reg;
  reg               diff_spare_reg;
  reg  [ADDR_W-1:0] diff_addr_reg;
  reg  [ WIDTH-1:0] diff_reg;

  wire [ WIDTH-1:0] diff_next;

  // The word is registered without a rd_valid gate. Every reader of fail_vec
  // qualifies it with fail_valid or dyn_fail, and the gate cost about three
  // cells per bit.
  assign diff_next = (rd_data ^ rd_expected) & rd_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else begin
      diff_valid_reg <= rd_valid;
    end
  end

  always @(posedge clk) begin
    diff_spare_reg <= rd_spare;
    diff_addr_reg  <= rd_addr;
    diff_reg       <= diff_next;
  end

  // ==========================================================================
  // Stage 2 : reduction and fail flags
  // ==========================================================================
  wire data_miss;
  wire spare_miss;

  assign data_miss = diff_valid_reg & (|diff_reg[DATA_W-1:0]);

  generate
    if (SPARE_W > 0) begin : g_spare_bits
      assign spare_miss = diff_valid_reg & (|diff_reg[WIDTH-1:DATA_W]);
    end else begin : g_no_spare_bits
      assign spare_miss = 1'b0;
    end
  endgenerate

  // A main-pass fail needs a data bit. Spare-bit-only and spare-pass
  // mismatches go to the spare flag so an unused bad spare never fails a
  // good instance.
  wire main_fail;
  wire spare_fail;

  assign main_fail  = data_miss & ~diff_spare_reg;
  assign spare_fail = (spare_miss & ~data_miss) | ((data_miss | spare_miss) & diff_spare_reg);

  reg               dyn_fail_reg;
  reg               fail_sticky_reg;
  reg               spare_fail_sticky_reg;
  reg               fail_valid_reg;
  reg  [ WIDTH-1:0] fail_vec_reg;
  reg               fail_pass_reg;
  reg  [ADDR_W-1:0] fail_addr_reg;

  wire              dyn_fail_next;
  wire              fail_sticky_next;
  wire              spare_fail_sticky_next;

  // A fail that lands with clear is kept, clear only drops older state.
  assign dyn_fail_next          = data_miss | spare_miss;
  assign fail_sticky_next       = main_fail | (fail_sticky_reg & ~clear);
  assign spare_fail_sticky_next = spare_fail | (spare_fail_sticky_reg & ~clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      dyn_fail_reg          <= 1'b0;
      fail_sticky_reg       <= 1'b0;
      spare_fail_sticky_reg <= 1'b0;
      fail_valid_reg        <= 1'b0;
    end else begin
      dyn_fail_reg          <= dyn_fail_next;
      fail_sticky_reg       <= fail_sticky_next;
      spare_fail_sticky_reg <= spare_fail_sticky_next;
      fail_valid_reg        <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    fail_vec_reg  <= diff_reg;
    fail_pass_reg <= diff_spare_reg ? `SMB_PASS_SPARE : `SMB_PASS_MAIN;
    fail_addr_reg <= diff_addr_reg;
  end

  assign dyn_fail          = dyn_fail_reg;
  assign fail_sticky       = fail_sticky_reg;
  assign spare_fail_sticky = spare_fail_sticky_reg;
  assign fail_valid        = fail_valid_reg;
  assign fail_vec          = fail_vec_reg;
  assign fail_pass         = fail_pass_reg;
  assign fail_addr         = fail_addr_reg;

endmodule
