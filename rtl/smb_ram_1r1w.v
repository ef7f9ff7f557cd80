// ============================================================================
// smb_ram_1r1w.v : one-read one-write register array
// ============================================================================
module smb_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 32
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  reg [DATA_W-1:0] mem_array   [0:DEPTH-1];
  reg [DATA_W-1:0] rd_data_reg;

  // Array contents are not reset. A read and a write of one word at the same
  // edge return the old word.
  always @(posedge clk) begin
    if (wr_en) begin
      mem_array[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_reg <= mem_array[rd_addr];
    end
  end

  assign rd_data = rd_data_reg;

endmodule
