// ============================================================================
// gate_rom.v : ROM macro model
// ============================================================================
module gate_rom #(
    parameter ROM_INDEX = 0,
    parameter DATA_W = 64,
    parameter ADDR_W = 12
) (
    input  wire              clk,
    input  wire              ce,
    input  wire [ADDR_W-1:0] addr,
    output reg  [DATA_W-1:0] rdata
);

  `include "gate_rom_data.vh"

  // Pins are taken half a cycle early, as in gate_sram.
  reg              ce_pin;
  reg [ADDR_W-1:0] addr_pin;

  always @(negedge clk) begin
    ce_pin   <= ce;
    addr_pin <= addr;
  end

  always @(posedge clk) begin
    if (ce_pin === 1'b1) begin
      rdata <= (^addr_pin === 1'bx) ? {DATA_W{1'bx}} : gate_rom_word(ROM_INDEX, addr_pin);
    end else if (ce_pin !== 1'b0) begin
      rdata <= {DATA_W{1'bx}};
    end
  end

endmodule
