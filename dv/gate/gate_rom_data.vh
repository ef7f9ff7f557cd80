// ============================================================================
// gate_rom_data.vh : ROM contents of the gate-level testbench
// ============================================================================
// Included inside a module. Every ROM instance holds a different
// address-dependent pattern.
function [63:0] gate_rom_word;
  input integer rom_index;
  input integer address;
  reg [31:0] high;
  reg [31:0] low;
  begin
    high          = (address + 1) * 32'h9e37_79b1 ^ rom_index * 32'h85eb_ca6b;
    low           = ~(address * 32'hc2b2_ae35) ^ {rom_index[7:0], 24'h5a_0f3c};
    gate_rom_word = {high, low};
  end
endfunction
