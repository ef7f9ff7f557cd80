// ============================================================================
// gate_fuse.v : fuse array model, blank at start
// ============================================================================
module gate_fuse #(
    parameter READ_LATENCY = 4
) (
    input  wire        clk,
    input  wire [ 9:0] addr,
    input  wire        rd,
    output reg  [31:0] rdata,
    output reg         rvalid,
    input  wire        prog,
    input  wire [31:0] wdata
);

  localparam WORDS = 1024;

  reg     [31:0] array     [0:WORDS-1];
  reg     [ 9:0] read_addr;
  integer        read_wait;
  integer        index;

  // A blank array reads zero. This is the model's contents, not a register
  // of the design.
  initial begin
    for (index = 0; index < WORDS; index = index + 1) begin
      array[index] = 32'd0;
    end
    rvalid    = 1'b0;
    read_wait = 0;
  end

  // Pins are taken half a cycle early, as in gate_sram.
  reg        rd_pin;
  reg        prog_pin;
  reg [ 9:0] addr_pin;
  reg [31:0] wdata_pin;

  always @(negedge clk) begin
    rd_pin    <= rd;
    prog_pin  <= prog;
    addr_pin  <= addr;
    wdata_pin <= wdata;
  end

  // ==========================================================================
  // Read and program
  // ==========================================================================
  // A read at the pins in cycle n answers in cycle n+READ_LATENCY. A strobe
  // blows the bits of its data, which stay set.
  always @(posedge clk) begin
    rvalid <= 1'b0;

    if (read_wait > 0) begin
      read_wait = read_wait - 1;
      if (read_wait == 0) begin
        rvalid <= 1'b1;
        rdata  <= array[read_addr];
      end
    end

    if (rd_pin === 1'b1) begin
      read_addr = addr_pin;
      read_wait = READ_LATENCY - 1;
      if (read_wait == 0) begin
        rvalid <= 1'b1;
        rdata  <= array[read_addr];
      end
    end else if (rd_pin !== 1'b0) begin
      rvalid <= 1'bx;
    end

    if (prog_pin === 1'b1) begin
      array[addr_pin] = array[addr_pin] | wdata_pin;
    end
  end

endmodule
