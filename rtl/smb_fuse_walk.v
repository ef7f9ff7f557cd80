// ============================================================================
// smb_fuse_walk.v : repair chain walk, one segment at a time
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_walk #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B
) (
    input wire clk,
    input wire rst_n,

    // walk control
    input wire restart,
    input wire advance,
    input wire begin_shift,
    input wire fill,
    input wire apply,
    input wire shift,
    input wire feedback,

    // record to apply, and the tile field of collected records
    input wire [`SMB_FUSE_DATA_W-1:0] rec0,
    input wire [`SMB_FUSE_DATA_W-1:0] rec1,
    input wire [     `SMB_TILE_W-1:0] tile,

    // repair chain
    output wire chain_in,
    input  wire chain_out,

    // position and collected record
    output wire [     `SMB_INST_W-1:0] inst,
    output wire                        at_end,
    output wire                        last_bit,
    output wire                        used,
    output wire [`SMB_FUSE_DATA_W-1:0] out_word0,
    output wire [`SMB_FUSE_DATA_W-1:0] out_word1
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NAB    = NUM_A + NUM_B;
  localparam FD_W   = `SMB_FUSE_DATA_W;
  localparam INST_W = `SMB_INST_W;
  localparam TILE_W = `SMB_TILE_W;

  localparam SR_B = `SMB_B_SPARE_ROWS;
  localparam SC_A = `SMB_A_SPARE_IO;
  localparam SC_B = `SMB_B_SPARE_IO;
  localparam RB_A = `SMB_A_ROW_BITS;
  localparam RB_B = `SMB_B_ROW_BITS;
  localparam IW_A = `SMB_A_IO_IDX_W;
  localparam IW_B = `SMB_B_IO_IDX_W;

  localparam SEG_A_W   = `SMB_A_SEG_W;
  localparam SEG_B_W   = `SMB_B_SEG_W;
  localparam SEG_W     = (SEG_A_W > SEG_B_W) ? SEG_A_W : SEG_B_W;
  localparam SEG_CNT_W = 6;

  localparam ROW_W = `SMB_FREC_ROW_W;
  localparam COL_W = `SMB_FREC_COL_W;

  localparam [SEG_CNT_W-1:0] SEG_A_LAST = SEG_A_W - 1;
  localparam [SEG_CNT_W-1:0] SEG_B_LAST = SEG_B_W - 1;

  localparam LAST_A_INDEX = NUM_A - 1;

  localparam [INST_W-1:0] LAST_A = LAST_A_INDEX[INST_W-1:0];
  localparam [INST_W-1:0] END_AB = NAB[INST_W-1:0];

  // ==========================================================================
  // Segment and record conversion
  // ==========================================================================
  function [SEG_W-1:0] record_to_seg;
    input is_a;
    // The instance number and the zero fields were checked as the record
    // was read, so only the repair fields are taken here.
    /* verilator lint_off UNUSEDSIGNAL */
    input [FD_W-1:0] first;
    input [FD_W-1:0] second;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [1:0] row_en;
    reg [1:0] col_en;
    begin
      row_en = first[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO];
      col_en = first[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO];
      record_to_seg = {SEG_W{1'b0}};
      if (is_a) begin
        record_to_seg[SEG_A_W-1:0] = {
          first[`SMB_FREC_COL1_LO+:IW_A],
          first[`SMB_FREC_COL0_LO+:IW_A],
          col_en[SC_A-1:0],
          second[`SMB_FREC_ROW1_LO+:RB_A],
          second[`SMB_FREC_ROW0_LO+:RB_A],
          row_en
        };
      end else begin
        record_to_seg[SEG_B_W-1:0] = {
          first[`SMB_FREC_COL1_LO+:IW_B],
          first[`SMB_FREC_COL0_LO+:IW_B],
          col_en[SC_B-1:0],
          second[`SMB_FREC_ROW0_LO+:RB_B],
          row_en[SR_B-1:0]
        };
      end
    end
  endfunction

  // A collected segment sits at the top of the register, low bit first.
  function [2*FD_W:0] seg_to_record;
    input is_a;
    input [INST_W-1:0] number;
    input [TILE_W-1:0] tile_field;
    input [SEG_W-1:0] seg;
    reg [SEG_A_W-1:0] seg_a;
    reg [SEG_B_W-1:0] seg_b;
    reg [        1:0] row_en;
    reg [        1:0] col_en;
    reg [  ROW_W-1:0] row0;
    reg [  ROW_W-1:0] row1;
    reg [  COL_W-1:0] col0;
    reg [  COL_W-1:0] col1;
    reg [   FD_W-1:0] first;
    reg [   FD_W-1:0] second;
    begin
      seg_a  = seg[SEG_W-1-:SEG_A_W];
      seg_b  = seg[SEG_W-1-:SEG_B_W];
      row_en = 2'd0;
      row0   = {ROW_W{1'b0}};
      row1   = {ROW_W{1'b0}};
      col0   = {COL_W{1'b0}};
      col1   = {COL_W{1'b0}};
      if (is_a) begin
        {col1[IW_A-1:0], col0[IW_A-1:0], col_en, row1[RB_A-1:0], row0[RB_A-1:0], row_en} = seg_a;
      end else begin
        {col1[IW_B-1:0], col0[IW_B-1:0], col_en, row0[RB_B-1:0], row_en[SR_B-1:0]} = seg_b;
      end
      // entries with a clear enable are written as zero
      row0 = row_en[0] ? row0 : {ROW_W{1'b0}};
      row1 = row_en[1] ? row1 : {ROW_W{1'b0}};
      col0 = col_en[0] ? col0 : {COL_W{1'b0}};
      col1 = col_en[1] ? col1 : {COL_W{1'b0}};
      first = {FD_W{1'b0}};
      first[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO] = number;
      first[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO] = row_en;
      first[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO] = col_en;
      first[`SMB_FREC_COL0_LO+:COL_W] = col0;
      first[`SMB_FREC_COL1_LO+:COL_W] = col1;
      first[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO] = tile_field;
      second = {FD_W{1'b0}};
      second[`SMB_FREC_ROW0_LO+:ROW_W] = row0;
      second[`SMB_FREC_ROW1_LO+:ROW_W] = row1;
      seg_to_record = {(|row_en) | (|col_en), second, first};
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [   INST_W-1:0] inst_reg;
  reg [SEG_CNT_W-1:0] bits_reg;
  reg [    SEG_W-1:0] seg_reg;

  wire                 inst_is_a = (inst_reg <= LAST_A);
  wire [SEG_CNT_W-1:0] seg_last  = inst_is_a ? SEG_A_LAST : SEG_B_LAST;
  wire [    SEG_W-1:0] rec_seg   = record_to_seg(inst_is_a, rec0, rec1);
  wire [     2*FD_W:0] collected = seg_to_record(inst_is_a, inst_reg, tile, seg_reg);

  // A walk that keeps the chain shifts every bit back into its top.
  wire                 seg_top   = feedback & chain_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      inst_reg <= {INST_W{1'b0}};
      bits_reg <= {SEG_CNT_W{1'b0}};
      seg_reg  <= {SEG_W{1'b0}};
    end else begin
      if (restart) begin
        inst_reg <= {INST_W{1'b0}};
      end else if (advance) begin
        inst_reg <= inst_reg + 1'b1;
      end
      if (begin_shift) begin
        bits_reg <= seg_last;
      end else if (shift) begin
        bits_reg <= bits_reg - 1'b1;
      end
      if (fill) begin
        seg_reg <= apply ? rec_seg : {SEG_W{1'b0}};
      end else if (shift) begin
        seg_reg <= {seg_top, seg_reg[SEG_W-1:1]};
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign chain_in  = feedback ? chain_out : seg_reg[0];
  assign inst      = inst_reg;
  assign at_end    = (inst_reg == END_AB);
  assign last_bit  = (bits_reg == {SEG_CNT_W{1'b0}});
  assign used      = collected[2*FD_W];
  assign out_word0 = collected[FD_W-1:0];
  assign out_word1 = collected[2*FD_W-1:FD_W];

endmodule
