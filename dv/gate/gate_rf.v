// ============================================================================
// gate_rf.v : 1R1W register file macro model
// ============================================================================
module gate_rf #(
    parameter DATA_W = 128,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              wen,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [DATA_W-1:0] wmask,
    input  wire [DATA_W-1:0] wdata,
    input  wire              ren,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [DATA_W-1:0] rdata
);

  reg [DATA_W-1:0] array     [0:(1<<ADDR_W)-1];

  // ==========================================================================
  // Pin sampling
  // ==========================================================================
  // Taken half a cycle early, as in gate_sram, because the netlist outputs
  // change in the time step of the clock edge.
  reg              wen_pin;
  reg [ADDR_W-1:0] waddr_pin;
  reg [DATA_W-1:0] wmask_pin;
  reg [DATA_W-1:0] wdata_pin;
  reg              ren_pin;
  reg [ADDR_W-1:0] raddr_pin;

  always @(negedge clk) begin
    wen_pin   <= wen;
    waddr_pin <= waddr;
    wmask_pin <= wmask;
    wdata_pin <= wdata;
    ren_pin   <= ren;
    raddr_pin <= raddr;
  end

  // ==========================================================================
  // Ports
  // ==========================================================================
  // The read is taken before the write, so a read and a write of one word in
  // the same cycle return the old data.
  always @(posedge clk) begin
    if (ren_pin === 1'b1) begin
      rdata <= array[raddr_pin];
    end else if (ren_pin !== 1'b0) begin
      rdata <= {DATA_W{1'bx}};
    end

    if (wen_pin === 1'b1) begin
      array[waddr_pin] <= (array[waddr_pin] & ~wmask_pin) | (wdata_pin & wmask_pin);
    end
  end

endmodule
