// ============================================================================
// smb_repair_seg.v : repair chain segment of one SRAM instance
// ============================================================================
`include "smb_defs.vh"

module smb_repair_seg #(
    parameter SPARE_ROWS = 2,
    parameter ROW_BITS   = 10,
    parameter SPARE_IO   = 2,
    parameter IO_IDX_W   = 7
) (
    input wire clk,
    input wire rst_n,

    // chain control, common to every segment
    input  wire shift,
    input  wire capture,
    input  wire update,
    input  wire scan_in,
    output wire scan_out,

    // result of the instance's RA slice
    input wire [         SPARE_ROWS-1:0] result_row_en,
    input wire [SPARE_ROWS*ROW_BITS-1:0] result_row,
    input wire [           SPARE_IO-1:0] result_col_en,
    input wire [  SPARE_IO*IO_IDX_W-1:0] result_col,

    // collar repair register load
    output wire                           repair_load,
    output wire [         SPARE_ROWS-1:0] repair_row_en_in,
    output wire [SPARE_ROWS*ROW_BITS-1:0] repair_row_in,
    output wire [           SPARE_IO-1:0] repair_col_en_in,
    output wire [  SPARE_IO*IO_IDX_W-1:0] repair_col_in
);

  // ==========================================================================
  // Segment layout
  // ==========================================================================
  // Bit 0 leaves first and the first bit in ends at bit 0, so the chain
  // carries every field low bit first in the order below.
  localparam ROW_EN_LO = 0;
  localparam ROW_LO    = ROW_EN_LO + SPARE_ROWS;
  localparam COL_EN_LO = ROW_LO + SPARE_ROWS * ROW_BITS;
  localparam COL_LO    = COL_EN_LO + SPARE_IO;
  localparam SEG_W     = COL_LO + SPARE_IO * IO_IDX_W;

  // ==========================================================================
  // Shift register
  // ==========================================================================
  reg [SEG_W-1:0] seg_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seg_reg <= {SEG_W{1'b0}};
    end else if (capture) begin
      seg_reg <= {result_col, result_col_en, result_row, result_row_en};
    end else if (shift) begin
      seg_reg <= {scan_in, seg_reg[SEG_W-1:1]};
    end
  end

  assign scan_out         = seg_reg[0];

  // ==========================================================================
  // Update
  // ==========================================================================
  assign repair_load      = update;
  assign repair_row_en_in = seg_reg[ROW_EN_LO+:SPARE_ROWS];
  assign repair_row_in    = seg_reg[ROW_LO+:SPARE_ROWS*ROW_BITS];
  assign repair_col_en_in = seg_reg[COL_EN_LO+:SPARE_IO];
  assign repair_col_in    = seg_reg[COL_LO+:SPARE_IO*IO_IDX_W];

endmodule
