// ============================================================================
// gate_regfile.v : ASAP7 fake register file model, any size
// ============================================================================
`timescale 1ns / 10ps

module gate_regfile #(
    parameter WORDS  = 32,
    parameter BITS   = 46,
    parameter ADDR_W = 5
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [  BITS-1:0] wdata_in,
    input  wire [  BITS-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [  BITS-1:0] rdata_out
);

  // No initial value, so every word starts unknown.
  reg [BITS-1:0] array[0:WORDS-1];

  // ==========================================================================
  // Pin sampling
  // ==========================================================================
  // Taken 50 ps before the edge, as in fakeram7_256x34.
  localparam SETUP = 0.05;

  wire              wen_pin;
  wire [ADDR_W-1:0] waddr_pin;
  wire [  BITS-1:0] wdata_pin;
  wire [  BITS-1:0] wmask_pin;
  wire              ren_pin;
  wire [ADDR_W-1:0] raddr_pin;

  assign #(SETUP) wen_pin   = wen_in;
  assign #(SETUP) waddr_pin = waddr_in;
  assign #(SETUP) wdata_pin = wdata_in;
  assign #(SETUP) wmask_pin = wmask_in;
  assign #(SETUP) ren_pin   = ren_in;
  assign #(SETUP) raddr_pin = raddr_in;

  // ==========================================================================
  // Stuck-at cell
  // ==========================================================================
  `include "gate_macro_fault.vh"

  // ==========================================================================
  // Enable check
  // ==========================================================================
  task check_pin;
    input enable;
    input [8*8-1:0] name;
    begin
      if (gate_macro_ctl.check_pins === 1'b1 && enable !== 1'b0 && enable !== 1'b1) begin
        gate_macro_ctl.unknown_pins = gate_macro_ctl.unknown_pins + 1;
        $display("ERROR %m at %0t: %0s is %b", $time, name, enable);
      end
    end
  endtask

  // ==========================================================================
  // Read port
  // ==========================================================================
  // The Liberty view gives rdata_out no function after an edge with ren_in
  // low, so the model drives X there. A design that needs the last word must
  // hold it itself.
  always @(posedge rclk) begin
    check_pin(ren_pin, "ren_in");
    if (ren_pin === 1'b1) begin
      rdata_out <= (^raddr_pin === 1'bx) ? {BITS{1'bx}} : with_fault(raddr_pin, array[raddr_pin]);
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

  // ==========================================================================
  // Write port
  // ==========================================================================
  // The array takes the write after the read port has been served in the
  // same time step, so a read of the word being written returns the old one.
  integer word_index;

  always @(posedge wclk) begin
    check_pin(wen_pin, "wen_in");
    if (wen_pin !== 1'b0 && ^waddr_pin === 1'bx) begin
      for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
        array[word_index] <= {BITS{1'bx}};
      end
    end else if (wen_pin === 1'b1) begin
      array[waddr_pin] <= with_fault(
          waddr_pin, (array[waddr_pin] & ~wmask_pin) | (wdata_pin & wmask_pin)
      );
      capture_fault(wdata_pin & wmask_pin);
    end else if (wen_pin !== 1'b0) begin
      array[waddr_pin] <= array[waddr_pin] | {BITS{1'bx}};
    end
  end

endmodule
