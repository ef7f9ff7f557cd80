// ============================================================================
// fakeram7_256x34.v : ASAP7 256 x 34 SRAM macro model
// ============================================================================
`timescale 1ns / 10ps

module fakeram7_256x34 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [33:0] wd_in,
    output reg  [33:0] rd_out
);

  localparam WORDS  = 256;
  localparam BITS   = 34;
  localparam ADDR_W = 8;

  // No initial value, so every word starts unknown.
  reg [BITS-1:0] array[0:WORDS-1];

  // ==========================================================================
  // Pin sampling
  // ==========================================================================
  // The edge takes the pins as they were 50 ps earlier. A netlist without
  // delays changes its flop outputs in the time step of the edge, and the
  // testbench changes inputs at the falling edge, so this keeps the model
  // out of both races.
  localparam SETUP = 0.05;

  wire              ce_pin;
  wire              we_pin;
  wire [ADDR_W-1:0] addr_pin;
  wire [  BITS-1:0] wd_pin;

  assign #(SETUP) ce_pin   = ce_in;
  assign #(SETUP) we_pin   = we_in;
  assign #(SETUP) addr_pin = addr_in;
  assign #(SETUP) wd_pin   = wd_in;

  // ==========================================================================
  // Stuck-at cell
  // ==========================================================================
  `include "gate_macro_fault.vh"

  // ==========================================================================
  // Pin trace
  // ==========================================================================
  // The index is taken after the control module has set its count at time 0.
  integer macro_index;

  initial begin
    macro_index = -1;
    #(SETUP);
    if (gate_macro_ctl.macros < gate_macro_ctl.MAX_MACROS) begin
      macro_index = gate_macro_ctl.macros;
    end
    gate_macro_ctl.macros = gate_macro_ctl.macros + 1;
  end

  task record_op;
    begin
      if (macro_index >= 0) begin
        gate_macro_ctl.pin_op[macro_index]      = 1'b1;
        gate_macro_ctl.pin_write[macro_index]   = we_pin;
        gate_macro_ctl.pin_address[macro_index] = addr_pin;
        gate_macro_ctl.pin_count[macro_index]   = gate_macro_ctl.pin_count[macro_index] + 1;
        if (gate_macro_ctl.identify === 1'b1 && we_pin === 1'b1) begin
          gate_macro_ctl.macro_owner[macro_index] = gate_macro_ctl.identify_instance;
        end
      end
    end
  endtask

  // ==========================================================================
  // Access
  // ==========================================================================
  integer word_index;

  task corrupt;
    begin
      if (^addr_pin === 1'bx) begin
        for (word_index = 0; word_index < WORDS; word_index = word_index + 1) begin
          array[word_index] = {BITS{1'bx}};
        end
      end else begin
        array[addr_pin] = {BITS{1'bx}};
      end
    end
  endtask

  always @(posedge clk) begin
    if (gate_macro_ctl.check_pins === 1'b1 &&
        (ce_pin === 1'bx || ce_pin === 1'bz || (ce_pin === 1'b1 && we_pin !== 1'b0 &&
                                                we_pin !== 1'b1))) begin
      gate_macro_ctl.unknown_pins = gate_macro_ctl.unknown_pins + 1;
      $display("ERROR %m at %0t: ce_in %b, we_in %b", $time, ce_pin, we_pin);
    end

    if (ce_pin === 1'b1) begin
      gate_macro_ctl.sram_ops = gate_macro_ctl.sram_ops + 1;
      record_op;
      if (we_pin === 1'b1) begin
        if (^addr_pin === 1'bx) begin
          corrupt;
        end else begin
          array[addr_pin] = with_fault(addr_pin, wd_pin);
        end
        capture_fault(wd_pin);
      end else if (we_pin === 1'b0) begin
        rd_out <= (^addr_pin === 1'bx) ? {BITS{1'bx}} : with_fault(addr_pin, array[addr_pin]);
      end else begin
        corrupt;
        rd_out <= {BITS{1'bx}};
      end
    end else if (ce_pin !== 1'b0) begin
      if (we_pin !== 1'b0) begin
        corrupt;
      end
      rd_out <= {BITS{1'bx}};
    end
  end

endmodule
