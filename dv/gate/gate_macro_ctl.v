// ============================================================================
// gate_macro_ctl.v : shared fault and pin state of the macro models
// ============================================================================
`timescale 1ns / 10ps

// This is a second top-level module next to the testbench. The macro models
// reach it by name, so the testbench can select a faulty cell without knowing
// where the macros sit in the RTL or in the netlist.
module gate_macro_ctl;

  localparam MAX_MACROS = 16;

  // pin checks
  reg            check_pins;
  integer        unknown_pins;

  // operations of the SRAM macros at the clock edge
  integer        sram_ops;

  // fault capture: a write of a one-hot word during the window makes that
  // bit of capture_word stuck at capture_value in the macro that took it
  reg            capture;
  integer        capture_word;
  reg            capture_value;
  integer        captures;

  event          clear_faults;

  // ==========================================================================
  // Pin trace
  // ==========================================================================
  // Every SRAM macro takes an index at time 0 and leaves its last operation
  // here, where the testbench reads and clears it at the falling edge. A
  // write taken while identify is set makes identify_instance the owner. The
  // macros write these arrays directly, because calls of one static task
  // from several macros in the same time step share its arguments.
  integer        macros;
  reg            identify;
  integer        identify_instance;
  integer        macro_owner       [0:MAX_MACROS-1];
  reg            pin_op            [0:MAX_MACROS-1];
  reg            pin_write         [0:MAX_MACROS-1];
  reg     [31:0] pin_address       [0:MAX_MACROS-1];
  integer        pin_count         [0:MAX_MACROS-1];

  integer        macro_index;

  initial begin
    check_pins        = 1'b0;
    unknown_pins      = 0;
    sram_ops          = 0;
    capture           = 1'b0;
    capture_word      = 0;
    capture_value     = 1'b0;
    captures          = 0;
    macros            = 0;
    identify          = 1'b0;
    identify_instance = -1;
    for (macro_index = 0; macro_index < MAX_MACROS; macro_index = macro_index + 1) begin
      macro_owner[macro_index] = -1;
      pin_op[macro_index]      = 1'b0;
      pin_write[macro_index]   = 1'b0;
      pin_address[macro_index] = 32'd0;
      pin_count[macro_index]   = 0;
    end
  end

endmodule
