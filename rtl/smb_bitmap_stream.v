// ============================================================================
// smb_bitmap_stream.v : log drain to the bitmap stream
// ============================================================================
`include "smb_defs.vh"

module smb_bitmap_stream (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // stream mode, and a log clear that cuts the record in flight
    input  wire                                       enable,
    input  wire                                       flush,
    // oldest record of the log
    input  wire                                       rec_valid,
    input  wire [`SMB_BITMAP_BEATS*`SMB_BITMAP_W-1:0] rec_data,
    output wire                                       rec_pop,
    // stream
    output wire                                       m_bitmap_tvalid,
    input  wire                                       m_bitmap_tready,
    output wire [                  `SMB_BITMAP_W-1:0] m_bitmap_tdata,
    output wire                                       m_bitmap_tlast
);

  localparam BEAT_W = `SMB_BITMAP_W;
  localparam [1:0] BEAT_LAST = `SMB_BITMAP_BEATS - 1;

  reg               valid_reg;
  reg  [       1:0] beat_reg;
  reg  [BEAT_W-1:0] data_reg;
  reg               last_reg;
  reg               pop_reg;

  wire              transfer = valid_reg & m_bitmap_tready;
  wire [       1:0] beat_next = beat_reg + 2'd1;

  // ==========================================================================
  // Beat sequencing
  // ==========================================================================
  // The record leaves the log one edge after its last beat, and the new head
  // is readable one edge later, so beat 0 of the next record waits out the
  // cycle of the pop.
  always @(posedge clk) begin
    if (!rst_n || !enable || flush) begin
      valid_reg <= 1'b0;
      beat_reg  <= 2'd0;
      last_reg  <= 1'b0;
      pop_reg   <= 1'b0;
    end else begin
      pop_reg <= transfer & last_reg;
      if (transfer & last_reg) begin
        valid_reg <= 1'b0;
        beat_reg  <= 2'd0;
        last_reg  <= 1'b0;
      end else if (transfer) begin
        beat_reg <= beat_next;
        last_reg <= (beat_next == BEAT_LAST);
      end else if (~valid_reg & ~pop_reg & rec_valid) begin
        valid_reg <= 1'b1;
        beat_reg  <= 2'd0;
        last_reg  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (transfer & ~last_reg) begin
      data_reg <= (beat_next == BEAT_LAST) ? rec_data[2*BEAT_W+:BEAT_W] : rec_data[BEAT_W+:BEAT_W];
    end else if (~valid_reg) begin
      data_reg <= rec_data[0+:BEAT_W];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Valid drops in the first cycle of reset, ahead of the registered reset.
  assign m_bitmap_tvalid = valid_reg & rst_n;
  assign m_bitmap_tdata  = data_reg;
  assign m_bitmap_tlast  = last_reg;
  assign rec_pop         = pop_reg;

endmodule
