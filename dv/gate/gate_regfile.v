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
  reg     fault_on;
  integer fault_word;
  integer fault_bit;
  reg     fault_value;

  initial fault_on = 1'b0;

  task stuck_at;
    input integer word;
    input integer bit_index;
    input value;
    begin
      fault_on               = 1'b1;
      fault_word             = word;
      fault_bit              = bit_index;
      fault_value            = value;
      array[word][bit_index] = value;
      $display("%m: word %0d bit %0d stuck at %0d", word, bit_index, value);
    end
  endtask

  task clear_fault;
    fault_on = 1'b0;
  endtask

  always @(gate_macro_ctl.clear_faults) clear_fault;

  function [BITS-1:0] with_fault;
    input [ADDR_W-1:0] word;
    input [BITS-1:0] value;
    begin
      with_fault = value;
      if (fault_on && word == fault_word) begin
        with_fault[fault_bit] = fault_value;
      end
    end
  endfunction

  function integer one_hot_index;
    input [BITS-1:0] value;
    integer bit_index;
    begin
      one_hot_index = -1;
      if ((value & (value - 1'b1)) == {BITS{1'b0}} && value != {BITS{1'b0}}) begin
        for (bit_index = 0; bit_index < BITS; bit_index = bit_index + 1) begin
          if (value[bit_index]) begin
            one_hot_index = bit_index;
          end
        end
      end
    end
  endfunction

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
  integer captured_bit;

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
      if (gate_macro_ctl.capture === 1'b1) begin
        captured_bit = one_hot_index(wdata_pin & wmask_pin);
        if (captured_bit >= 0) begin
          stuck_at(gate_macro_ctl.capture_word, captured_bit, gate_macro_ctl.capture_value);
          gate_macro_ctl.captures = gate_macro_ctl.captures + 1;
        end
      end
    end else if (wen_pin !== 1'b0) begin
      array[waddr_pin] <= array[waddr_pin] | {BITS{1'bx}};
    end
  end

endmodule
