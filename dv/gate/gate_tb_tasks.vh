// ============================================================================
// gate_tb_tasks.vh : clock, checks and APB tasks of the gate testbenches
// ============================================================================
// Included inside the testbench module after the design. The testbench
// declares BENCH, its set-up and expected values and its ports, and its run
// monitor sets first_op_cycle and done_cycle.

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================
  // Cycle n is the interval after rising edge n. Inputs change and outputs
  // are sampled at the falling edge.
  integer cycle;
  integer errors;
  integer reports;
  integer unknown_samples;

  initial begin
    clk             = 1'b0;
    cycle           = 0;
    errors          = 0;
    reports         = 0;
    unknown_samples = 0;
  end

  always #(CLOCK_HALF) clk = ~clk;

  always @(posedge clk) begin
    cycle = cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %0s: watchdog at cycle %0d", BENCH, cycle);
      $finish;
    end
  end

  // ==========================================================================
  // Error reports
  // ==========================================================================
  task error;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (reports < REPORT_LIMIT) begin
        $display("ERROR cycle %0d: %0s", cycle, message);
      end
      reports = reports + 1;
    end
  endtask

  task fatal;
    input [8*96-1:0] message;
    begin
      $display("ERROR cycle %0d: %0s", cycle, message);
      $display("FAIL %0s: %0d errors", BENCH, errors + 1);
      $finish;
    end
  endtask

  // control output that must be 0 or 1
  task check_known;
    input [8*24-1:0] name;
    input [63:0] value;
    begin
      if (^value === 1'bx) begin
        errors          = errors + 1;
        unknown_samples = unknown_samples + 1;
        if (reports < REPORT_LIMIT) begin
          $display("ERROR cycle %0d: %0s is 0x%0h", cycle, name, value);
        end
        reports = reports + 1;
      end
    end
  endtask

  // ==========================================================================
  // APB
  // ==========================================================================
  // Inputs change at the falling edge and PREADY is taken a quarter cycle
  // later, ahead of the rising edge that completes the transfer.
  integer apb_waits;
  integer apb_setup_cycle;

  task apb_transfer;
    input write;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    output [31:0] read_data;
    output slave_error;
    begin
      @(negedge clk);
      apb_setup_cycle = cycle;
      s_apb_psel      = 1'b1;
      s_apb_penable   = 1'b0;
      s_apb_pwrite    = write;
      s_apb_paddr     = address;
      s_apb_pwdata    = write_data;
      s_apb_pstrb     = 4'hf;

      @(negedge clk);
      s_apb_penable = 1'b1;
      apb_waits     = 0;
      #(SETTLE);
      while (s_apb_pready !== 1'b1) begin
        apb_waits = apb_waits + 1;
        if (apb_waits > APB_WAIT_LIMIT) begin
          fatal("PREADY did not rise");
        end
        @(negedge clk);
        #(SETTLE);
      end
      read_data   = s_apb_prdata;
      slave_error = s_apb_pslverr;

      @(negedge clk);
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;

      if (apb_waits != APB_WAITS) begin
        $display("ERROR cycle %0d: transfer at 0x%04h had %0d wait states", cycle, address,
                 apb_waits);
        errors = errors + 1;
      end
    end
  endtask

  // write that must be accepted, or refused with PSLVERR
  task apb_write_response;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    input refused;
    reg [31:0] read_data;
    reg        slave_error;
    begin
      apb_transfer(1'b1, address, write_data, read_data, slave_error);
      if (slave_error !== refused) begin
        if (refused) begin
          $display("ERROR cycle %0d: write 0x%08h to 0x%04h accepted, expected PSLVERR", cycle,
                   write_data, address);
        end else begin
          $display("ERROR cycle %0d: write 0x%08h to 0x%04h refused", cycle, write_data,
                   address);
        end
        errors = errors + 1;
      end
    end
  endtask

  // A refused read must also return zero.
  task apb_read_response;
    input [`SMB_PADDR_W-1:0] address;
    input refused;
    output [31:0] read_data;
    reg slave_error;
    begin
      apb_transfer(1'b0, address, 32'd0, read_data, slave_error);
      if (refused && (slave_error !== 1'b1 || read_data !== 32'd0)) begin
        $display("ERROR cycle %0d: read of 0x%04h gave 0x%08h with PSLVERR %b, expected zero and 1",
                 cycle, address, read_data, slave_error);
        errors = errors + 1;
      end else if (!refused && slave_error !== 1'b0) begin
        $display("ERROR cycle %0d: read of 0x%04h refused", cycle, address);
        errors = errors + 1;
      end
    end
  endtask

  task apb_write;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    apb_write_response(address, write_data, 1'b0);
  endtask

  task apb_write_refused;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    apb_write_response(address, write_data, 1'b1);
  endtask

  task apb_read;
    input [`SMB_PADDR_W-1:0] address;
    output [31:0] read_data;
    apb_read_response(address, 1'b0, read_data);
  endtask

  task apb_read_refused;
    input [`SMB_PADDR_W-1:0] address;
    reg [31:0] read_data;
    apb_read_response(address, 1'b1, read_data);
  endtask

  task apb_expect;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] expected;
    input [8*24-1:0] name;
    reg [31:0] read_data;
    begin
      apb_read(address, read_data);
      if (read_data !== expected) begin
        $display("ERROR cycle %0d: %0s reads 0x%08h, expected 0x%08h", cycle, name, read_data,
                 expected);
        errors = errors + 1;
      end
    end
  endtask

  // ==========================================================================
  // Reset and boot
  // ==========================================================================
  integer reset_release_cycle;
  integer reset_end_cycle;
  integer ready_cycle;

  initial reset_end_cycle = WATCHDOG_CYCLES;

  // every input known from time 0, both resets asserted
  task idle_inputs;
    begin
      rst_n           = 1'b0;
      trst_n          = 1'b0;
      tck             = 1'b0;
      tms             = 1'b1;
      tdi             = 1'b0;
      s_apb_psel      = 1'b0;
      s_apb_penable   = 1'b0;
      s_apb_pwrite    = 1'b0;
      s_apb_paddr     = {`SMB_PADDR_W{1'b0}};
      s_apb_pwdata    = 32'd0;
      s_apb_pstrb     = 4'd0;
      s_apb_pprot     = 3'd0;
      mbist_hold      = {NC{1'b0}};
      scan_mode       = 1'b0;
      scan_iso_mode   = 2'd0;
      m_bitmap_tready = 1'b1;
    end
  endtask

  task announce_source;
    begin
`ifdef GATE_RTL
      $display("%0s: RTL", BENCH);
`else
      $display("%0s: netlist", BENCH);
`endif
    end
  endtask

  // The domain leaves reset three edges after the release, and a blank fuse
  // array must then be loaded within BOOT_MAX cycles.
  task reset_and_boot;
    begin
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n               = 1'b1;
      trst_n              = 1'b1;
      reset_release_cycle = cycle;
      reset_end_cycle     = cycle + 2;

      while (repair_ready !== 1'b1) begin
        if (cycle > reset_release_cycle + 3 + BOOT_MAX) begin
          fatal("repair_ready did not rise within the boot load bound");
        end
        @(negedge clk);
      end
      ready_cycle = cycle;
      $display("boot: repair_ready in cycle %0d, %0d cycles after the domain left reset",
               ready_cycle, ready_cycle - (reset_release_cycle + 3));
      if (repair_error !== 1'b0) begin
        error("repair_error set by a blank fuse array");
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  integer first_op_cycle;
  integer done_cycle;

  task wait_done;
    input integer limit;
    integer wait_cycles;
    begin
      wait_cycles = 0;
      while (done_cycle < 0) begin
        wait_cycles = wait_cycles + 1;
        if (wait_cycles > limit) begin
          fatal("mbist_done did not rise");
        end
        @(negedge clk);
      end
      @(negedge clk);
    end
  endtask

  task check_done_pins;
    input expect_fail;
    begin
      if (mbist_fail !== expect_fail) begin
        $display("ERROR: mbist_fail is %b after done, expected %b", mbist_fail, expect_fail);
        errors = errors + 1;
      end
      if (mbist_busy !== 1'b0) begin
        error("mbist_busy high after done");
      end
    end
  endtask

  task check_groups;
    input [31:0] groups;
    input [31:0] failed;
    begin
      apb_expect(`SMB_REG_GROUP_STARTED, groups, "GROUP_STARTED");
      apb_expect(`SMB_REG_GROUP_DONE, groups, "GROUP_DONE");
      apb_expect(`SMB_REG_GROUP_FAIL, failed, "GROUP_FAIL");
      apb_expect(`SMB_REG_GROUP_ERROR, 0, "GROUP_ERROR");
      apb_expect(`SMB_REG_GROUP_ABORTED, 0, "GROUP_ABORTED");
    end
  endtask

  // ==========================================================================
  // End of test
  // ==========================================================================
  task finish_test;
    begin
      repeat (4) @(negedge clk);
      $display("%0d cycles simulated, %0d unknown control output samples from cycle %0d on",
               cycle, unknown_samples, FIRST_RESET_CYCLE);
      if (errors == 0) begin
`ifdef GATE_RTL
        $display("PASS %0s (RTL)", BENCH);
`else
        $display("PASS %0s (netlist)", BENCH);
`endif
      end else begin
        $display("FAIL %0s: %0d errors", BENCH, errors);
      end
      $finish;
    end
  endtask
