// ============================================================================
// smb_bitmap_stream.v : one-record buffer driving the bitmap stream
// ============================================================================
`include "smb_defs.vh"

module smb_bitmap_stream (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // stream mode, and a log clear in this cycle
    input  wire                                       enable,
    input  wire                                       clear,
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
  localparam REC_W = `SMB_BITMAP_BEATS * BEAT_W;
  localparam [1:0] BEAT_LAST = `SMB_BITMAP_BEATS - 1;

  reg              valid_reg;
  reg  [      1:0] beat_reg;
  reg              last_reg;
  reg  [REC_W-1:0] data_reg;

  wire             transfer = valid_reg & m_bitmap_tready;
  wire             finish = transfer & last_reg;
  wire [      1:0] beat_next = beat_reg + 2'd1;

  // The record leaves the log in the cycle it enters the buffer. Only an
  // empty buffer loads, which keeps tready out of the log's pop path at the
  // cost of one idle cycle per record. A clear in that cycle keeps the record
  // in the log, which is then emptied.
  wire             load = enable & ~clear & rec_valid & ~valid_reg;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // Only reset empties the buffer, so a record that has started always
  // goes out whole, whatever happens to the log and the mode.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
      beat_reg  <= 2'd0;
      last_reg  <= 1'b0;
    end else if (load) begin
      valid_reg <= 1'b1;
      beat_reg  <= 2'd0;
      last_reg  <= 1'b0;
    end else if (finish) begin
      valid_reg <= 1'b0;
      beat_reg  <= 2'd0;
      last_reg  <= 1'b0;
    end else if (transfer) begin
      beat_reg <= beat_next;
      last_reg <= (beat_next == BEAT_LAST);
    end
  end

  // the current beat sits in the low bits
  always @(posedge clk) begin
    if (load) begin
      data_reg <= rec_data;
    end else if (transfer) begin
      data_reg <= {{BEAT_W{1'b0}}, data_reg[REC_W-1:BEAT_W]};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Valid drops in the first cycle of reset, ahead of the registered reset.
  assign m_bitmap_tvalid = valid_reg & rst_n;
  assign m_bitmap_tdata  = data_reg[BEAT_W-1:0];
  assign m_bitmap_tlast  = last_reg;
  assign rec_pop         = load;

endmodule
