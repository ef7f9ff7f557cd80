// ============================================================================
// gate_macro_fault.vh : stuck-at cell of the macro models
// ============================================================================
// Included inside a macro model after its array, BITS and ADDR_W. Each model
// keeps its own copy of these tasks, because calls of one static task from
// several macros in the same time step would share its arguments.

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

  // one-hot write data during the capture window selects the stuck bit
  task capture_fault;
    input [BITS-1:0] write_data;
    integer captured_bit;
    begin
      if (gate_macro_ctl.capture === 1'b1) begin
        captured_bit = one_hot_index(write_data);
        if (captured_bit >= 0) begin
          stuck_at(gate_macro_ctl.capture_word, captured_bit, gate_macro_ctl.capture_value);
          gate_macro_ctl.captures = gate_macro_ctl.captures + 1;
        end
      end
    end
  endtask
