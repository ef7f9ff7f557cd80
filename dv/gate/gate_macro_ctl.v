// ============================================================================
// gate_macro_ctl.v : shared fault and pin state of the macro models
// ============================================================================
`timescale 1ns / 10ps

// This is a second top-level module next to the testbench. The macro models
// reach it by name, so the testbench can select a faulty cell without knowing
// where the macros sit in the RTL or in the netlist.
module gate_macro_ctl;

  // pin checks
  reg     check_pins;
  integer unknown_pins;

  // operations of the SRAM macros at the clock edge
  integer sram_ops;

  // fault capture: a write of a one-hot word during the window makes that
  // bit of capture_word stuck at capture_value in the macro that took it
  reg     capture;
  integer capture_word;
  reg     capture_value;
  integer captures;

  event   clear_faults;

  initial begin
    check_pins    = 1'b0;
    unknown_pins  = 0;
    sram_ops      = 0;
    capture       = 1'b0;
    capture_word  = 0;
    capture_value = 1'b0;
    captures      = 0;
  end

endmodule
