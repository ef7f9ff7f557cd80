// ============================================================================
// tb_layout.v : reset and March test of smb_layout from X
// ============================================================================
`timescale 1ns / 10ps
`include "smb_defs.vh"
`include "smb_regs.vh"

module tb_layout;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // The file list's -G values arrive here, and the test stops unless they
  // are those of the layout build.
  parameter NUM_CTRL = 1;
  parameter NUM_A    = 4;
  parameter NUM_B    = 4;
  parameter NUM_C    = 0;
  parameter NUM_D    = 0;

  localparam LAYOUT_NUM_CTRL = 1;
  localparam LAYOUT_NUM_A    = 4;
  localparam LAYOUT_NUM_B    = 4;

  localparam NI = NUM_A + NUM_B;
  localparam NC = NUM_CTRL;

  localparam DW_A = `SMB_A_DATA_W;
  localparam DW_B = `SMB_B_DATA_W;
  localparam AW_A = `SMB_A_ADDR_W;
  localparam AW_B = `SMB_B_ADDR_W;
  localparam MW_A = `SMB_A_MACRO_W;
  localparam MW_B = `SMB_B_MACRO_W;
  localparam SR_A = `SMB_A_SPARE_ROWS;
  localparam SR_B = `SMB_B_SPARE_ROWS;
  localparam SC_A = `SMB_A_SPARE_IO;
  localparam SC_B = `SMB_B_SPARE_IO;
  localparam RB_A = `SMB_A_ROW_BITS;
  localparam RB_B = `SMB_B_ROW_BITS;
  localparam CB_A = `SMB_A_COL_BITS;
  localparam CB_B = `SMB_B_COL_BITS;
  localparam IW_A = `SMB_A_IO_IDX_W;
  localparam IW_B = `SMB_B_IO_IDX_W;

  // geometry of the layout build, checked against the defines at time 0
  localparam LAYOUT_DW_A = 32;
  localparam LAYOUT_RB_A = 4;
  localparam LAYOUT_CB_A = 3;
  localparam LAYOUT_IW_A = 6;
  localparam LAYOUT_DW_B = 64;
  localparam LAYOUT_RB_B = 5;
  localparam LAYOUT_CB_B = 2;
  localparam LAYOUT_IW_B = 7;

  // ==========================================================================
  // Test set-up
  // ==========================================================================
  localparam CLOCK_HALF      = 1.0;
  localparam SETTLE          = 0.5;
  localparam RESET_CYCLES    = 8;
  localparam WATCHDOG_CYCLES = 12000;
  localparam FUSE_LATENCY    = 4;
  localparam REPORT_LIMIT    = 20;
  localparam APB_WAIT_LIMIT  = 16;
  localparam MAX_FAULTS      = 2;
  localparam MAX_FAILS       = 32;

  // rst_n is low from cycle 0 and sampled at edge 1, so edge 3 is the first
  // reset edge and every control output must be known from cycle 3 on. The
  // macros sample their pins one edge later.
  localparam FIRST_RESET_CYCLE = 3;

  // one group on controller 0 with every instance, one solid background
  localparam GROUP      = 0;
  localparam CTRL       = 0;
  localparam PROG_MARCH = 0;
  localparam WEIGHT     = 1;
  localparam BUDGET     = NI * WEIGHT;
  localparam BG_COUNT   = 1;
  localparam BG_SOLID   = 0;

  // ==========================================================================
  // Expected values
  // ==========================================================================
  localparam ID_VALUE     = 32'h534d_4201;
  localparam APB_WAITS    = 2;
  localparam DONE_DELAY   = 8;
  localparam FAIL_DELAY   = 3;
  localparam RA_FINAL_MAX = 96;
  localparam MARCH_OPS    = 14;
  localparam SEG_BITS_A   = 38;
  localparam SEG_BITS_B   = 28;
  localparam LOG_DEPTH    = 32;

  // reset topology, flags of the reset table with TWIST in bit 0, MIRROR,
  // SCR_ROW and SCR_COL in bit 3, and the row and column bits of the build
  localparam TOPO_FLAGS_A = 4'b0110;
  localparam TOPO_FLAGS_B = 4'b1011;
  localparam TOPO_A       = RB_A | (CB_A << 4) | (TOPO_FLAGS_A << `SMB_TOPO_TWIST);
  localparam TOPO_B       = RB_B | (CB_B << 4) | (TOPO_FLAGS_B << `SMB_TOPO_TWIST);

  // words per pass
  localparam COLUMNS_A     = 1 << CB_A;
  localparam COLUMNS_B     = 1 << CB_B;
  localparam SPARE_WORDS_A = 2 * COLUMNS_A;
  localparam SPARE_WORDS_B = COLUMNS_B;
  localparam MAIN_WORDS_A  = 1 << (RB_A + CB_A);
  localparam MAIN_WORDS_B  = 1 << (RB_B + CB_B);

  // Lane cost of the built-in March C+ with B backgrounds, B x (14N + 1) + 1
  // per pass, spare pass first. The group has no user program, no hold, no
  // wait and no log stop, so the count is exact and done rises in cycle
  // s + Cmax - 1 + 8. The RA final allocation may add up to 96 cycles when a
  // slice holds a fail cell at the lanes' end.
  localparam SPARE_COST_A = BG_COUNT * (MARCH_OPS * SPARE_WORDS_A + 1) + 1;
  localparam SPARE_COST_B = BG_COUNT * (MARCH_OPS * SPARE_WORDS_B + 1) + 1;
  localparam MAIN_COST_A  = BG_COUNT * (MARCH_OPS * MAIN_WORDS_A + 1) + 1;
  localparam MAIN_COST_B  = BG_COUNT * (MARCH_OPS * MAIN_WORDS_B + 1) + 1;
  localparam COST_A       = SPARE_COST_A + MAIN_COST_A;
  localparam COST_B       = SPARE_COST_B + MAIN_COST_B;
  localparam COST_MAX     = COST_A > COST_B ? COST_A : COST_B;
  localparam DONE_CYCLES  = COST_MAX - 1 + DONE_DELAY;

  // boot load bound for a blank array, one word read
  localparam CHAIN_BITS = NUM_A * SEG_BITS_A + NUM_B * SEG_BITS_B;
  localparam BOOT_MAX   = 32 + 1 * (FUSE_LATENCY + 4) + CHAIN_BITS + NUM_A + NUM_B + 16;
  localparam RUN_MAX    = NI + 16 + DONE_CYCLES + RA_FINAL_MAX + 16;

  localparam STATUS_READY = 1 << `SMB_ST_REPAIR_READY;
  localparam STATUS_BUSY  = STATUS_READY | (1 << `SMB_ST_BUSY) |
                            (1 << (`SMB_ST_CTRL_BUSY_LO + CTRL));
  localparam STATUS_DONE = STATUS_READY | (1 << `SMB_ST_DONE);

  // one stuck data cell is covered by spare column 0 alone
  localparam RA_RESULT_COLUMN = (`SMB_RA_REPAIRED << `SMB_RAR_STATE_LO) | (1 << `SMB_RAR_COL_EN_LO);

  // ==========================================================================
  // Faults
  // ==========================================================================
  // Main array: instance 1 (A) at row 9, column 5, data bit 13 stuck at 1,
  // and instance 6 (B) at row 12, column 2, data bit 41 stuck at 0. Bit 41
  // of shape B is in the second macro.
  localparam MAIN_INST_A  = 1;
  localparam MAIN_ROW_A   = 9;
  localparam MAIN_COL_A   = 5;
  localparam MAIN_BIT_A   = 13;
  localparam MAIN_VALUE_A = 1;
  localparam MAIN_INST_B  = 6;
  localparam MAIN_ROW_B   = 12;
  localparam MAIN_COL_B   = 2;
  localparam MAIN_BIT_B   = 41;
  localparam MAIN_VALUE_B = 0;

  // Spare rows: instance 2 (A) spare row 1, column 6, data bit 22 stuck at
  // 0, and instance 5 (B) spare row 0, column 3, data bit 8 stuck at 1.
  localparam SPARE_INST_A  = 2;
  localparam SPARE_ROW_A   = 1;
  localparam SPARE_COL_A   = 6;
  localparam SPARE_BIT_A   = 22;
  localparam SPARE_VALUE_A = 0;
  localparam SPARE_INST_B  = 5;
  localparam SPARE_ROW_B   = 0;
  localparam SPARE_COL_B   = 3;
  localparam SPARE_BIT_B   = 8;
  localparam SPARE_VALUE_B = 1;

  // ==========================================================================
  // Ports
  // ==========================================================================
  reg                        clk;
  reg                        rst_n;
  reg                        tck;
  reg                        trst_n;
  reg                        s_apb_psel;
  reg                        s_apb_penable;
  reg                        s_apb_pwrite;
  reg  [   `SMB_PADDR_W-1:0] s_apb_paddr;
  reg  [               31:0] s_apb_pwdata;
  reg  [                3:0] s_apb_pstrb;
  reg  [                2:0] s_apb_pprot;
  wire                       s_apb_pready;
  wire [               31:0] s_apb_prdata;
  wire                       s_apb_pslverr;
  reg                        tms;
  reg                        tdi;
  wire                       tdo;
  wire                       tdo_en;

  reg  [             NC-1:0] mbist_hold;
  wire                       mbist_done;
  wire                       mbist_fail;
  wire                       mbist_busy;
  wire [             NC-1:0] mbist_paused;
  wire [             NI-1:0] mbist_dyn_fail;
  wire                       repair_ready;
  wire                       repair_error;
  reg                        scan_mode;
  reg  [                1:0] scan_iso_mode;
  wire                       m_bitmap_tvalid;
  reg                        m_bitmap_tready;
  wire [  `SMB_BITMAP_W-1:0] m_bitmap_tdata;
  wire                       m_bitmap_tlast;
  wire [                9:0] m_fuse_addr;
  wire                       m_fuse_rd;
  wire [               31:0] m_fuse_rdata;
  wire                       m_fuse_rvalid;
  wire                       m_fuse_prog;
  wire [               31:0] m_fuse_wdata;

  reg  [          NUM_A-1:0] s_func_a_ce;
  reg  [          NUM_A-1:0] s_func_a_we;
  reg  [     NUM_A*DW_A-1:0] s_func_a_wmask;
  reg  [     NUM_A*AW_A-1:0] s_func_a_addr;
  reg  [     NUM_A*DW_A-1:0] s_func_a_wdata;
  wire [     NUM_A*DW_A-1:0] s_func_a_rdata;
  wire [     NUM_A*MW_A-1:0] m_mem_a_wmask;
  wire [     NUM_A*SR_A-1:0] m_mem_a_rep_row_en;
  wire [NUM_A*SR_A*RB_A-1:0] m_mem_a_rep_row;
  wire [     NUM_A*SC_A-1:0] m_mem_a_rep_col_en;
  wire [NUM_A*SC_A*IW_A-1:0] m_mem_a_rep_col;

  reg  [          NUM_B-1:0] s_func_b_ce;
  reg  [          NUM_B-1:0] s_func_b_we;
  reg  [     NUM_B*DW_B-1:0] s_func_b_wmask;
  reg  [     NUM_B*AW_B-1:0] s_func_b_addr;
  reg  [     NUM_B*DW_B-1:0] s_func_b_wdata;
  wire [     NUM_B*DW_B-1:0] s_func_b_rdata;
  wire [     NUM_B*MW_B-1:0] m_mem_b_wmask;
  wire [     NUM_B*SR_B-1:0] m_mem_b_rep_row_en;
  wire [NUM_B*SR_B*RB_B-1:0] m_mem_b_rep_row;
  wire [     NUM_B*SC_B-1:0] m_mem_b_rep_col_en;
  wire [NUM_B*SC_B*IW_B-1:0] m_mem_b_rep_col;

  // ==========================================================================
  // Design
  // ==========================================================================
  // The netlist has its parameters built in, so only the RTL takes them.
`ifdef GATE_RTL
  defparam u_dut.NUM_CTRL = NUM_CTRL;
  defparam u_dut.NUM_A = NUM_A;
  defparam u_dut.NUM_B = NUM_B;
  defparam u_dut.NUM_C = NUM_C;
  defparam u_dut.NUM_D = NUM_D;
`endif

  smb_layout u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .tck               (tck),
      .trst_n            (trst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .tms               (tms),
      .tdi               (tdi),
      .tdo               (tdo),
      .tdo_en            (tdo_en),
      .mbist_hold        (mbist_hold),
      .mbist_done        (mbist_done),
      .mbist_fail        (mbist_fail),
      .mbist_busy        (mbist_busy),
      .mbist_paused      (mbist_paused),
      .mbist_dyn_fail    (mbist_dyn_fail),
      .repair_ready      (repair_ready),
      .repair_error      (repair_error),
      .scan_mode         (scan_mode),
      .scan_iso_mode     (scan_iso_mode),
      .m_bitmap_tvalid   (m_bitmap_tvalid),
      .m_bitmap_tready   (m_bitmap_tready),
      .m_bitmap_tdata    (m_bitmap_tdata),
      .m_bitmap_tlast    (m_bitmap_tlast),
      .m_fuse_addr       (m_fuse_addr),
      .m_fuse_rd         (m_fuse_rd),
      .m_fuse_rdata      (m_fuse_rdata),
      .m_fuse_rvalid     (m_fuse_rvalid),
      .m_fuse_prog       (m_fuse_prog),
      .m_fuse_wdata      (m_fuse_wdata),
      .s_func_a_ce       (s_func_a_ce),
      .s_func_a_we       (s_func_a_we),
      .s_func_a_wmask    (s_func_a_wmask),
      .s_func_a_addr     (s_func_a_addr),
      .s_func_a_wdata    (s_func_a_wdata),
      .s_func_a_rdata    (s_func_a_rdata),
      .m_mem_a_wmask     (m_mem_a_wmask),
      .m_mem_a_rep_row_en(m_mem_a_rep_row_en),
      .m_mem_a_rep_row   (m_mem_a_rep_row),
      .m_mem_a_rep_col_en(m_mem_a_rep_col_en),
      .m_mem_a_rep_col   (m_mem_a_rep_col),
      .s_func_b_ce       (s_func_b_ce),
      .s_func_b_we       (s_func_b_we),
      .s_func_b_wmask    (s_func_b_wmask),
      .s_func_b_addr     (s_func_b_addr),
      .s_func_b_wdata    (s_func_b_wdata),
      .s_func_b_rdata    (s_func_b_rdata),
      .m_mem_b_wmask     (m_mem_b_wmask),
      .m_mem_b_rep_row_en(m_mem_b_rep_row_en),
      .m_mem_b_rep_row   (m_mem_b_rep_row),
      .m_mem_b_rep_col_en(m_mem_b_rep_col_en),
      .m_mem_b_rep_col   (m_mem_b_rep_col)
  );

  gate_fuse #(
      .READ_LATENCY(FUSE_LATENCY)
  ) u_fuse (
      .clk   (clk),
      .addr  (m_fuse_addr),
      .rd    (m_fuse_rd),
      .rdata (m_fuse_rdata),
      .rvalid(m_fuse_rvalid),
      .prog  (m_fuse_prog),
      .wdata (m_fuse_wdata)
  );

  // The netlist run forces every leaf of the clock tree to its root, because
  // the buffers of the tree have no delay here and would otherwise let one
  // flop see the new output of another at the same edge.
`ifdef GATE_CLOCK_FORCES
  initial begin
    `include "gate_clock_forces.vh"
  end
`endif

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
      $display("FAIL tb_layout: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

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
      $display("FAIL tb_layout: %0d errors", errors + 1);
      $finish;
    end
  endtask

  task expect_value;
    input [8*32-1:0] name;
    input integer seen;
    input integer expected;
    begin
      if (seen !== expected) begin
        errors = errors + 1;
        $display("ERROR cycle %0d: %0s is %0d, expected %0d", cycle, name, seen, expected);
      end
    end
  endtask

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Every output that is not a data or address bus, and the repair outputs.
  // From the first reset edge on each one must be 0 or 1 in every cycle.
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

  always @(negedge clk) begin
    if (cycle >= FIRST_RESET_CYCLE) begin
      check_known("s_apb_pready", s_apb_pready);
      check_known("s_apb_pslverr", s_apb_pslverr);
      check_known("tdo_en", tdo_en);
      check_known("mbist_done", mbist_done);
      check_known("mbist_fail", mbist_fail);
      check_known("mbist_busy", mbist_busy);
      check_known("mbist_paused", mbist_paused);
      check_known("mbist_dyn_fail", mbist_dyn_fail);
      check_known("repair_ready", repair_ready);
      check_known("repair_error", repair_error);
      check_known("m_bitmap_tvalid", m_bitmap_tvalid);
      check_known("m_bitmap_tlast", m_bitmap_tlast);
      check_known("m_fuse_rd", m_fuse_rd);
      check_known("m_fuse_prog", m_fuse_prog);
      check_known("m_mem_a_rep_row_en", m_mem_a_rep_row_en);
      check_known("m_mem_a_rep_row", m_mem_a_rep_row);
      check_known("m_mem_a_rep_col_en", m_mem_a_rep_col_en);
      check_known("m_mem_a_rep_col", m_mem_a_rep_col);
      check_known("m_mem_b_rep_row_en", m_mem_b_rep_row_en);
      check_known("m_mem_b_rep_row", m_mem_b_rep_row);
      check_known("m_mem_b_rep_col_en", m_mem_b_rep_col_en);
      check_known("m_mem_b_rep_col", m_mem_b_rep_col);
    end
  end

  // A macro takes the pins of cycle n at edge n+1, so the enable pins are
  // checked from the edge after the first reset edge on.
  always @(negedge clk) begin
    if (cycle == FIRST_RESET_CYCLE) begin
      gate_macro_ctl.check_pins = 1'b1;
    end
  end

  // ==========================================================================
  // Reset values
  // ==========================================================================
  // While the domain is in reset the APB, status and repair outputs hold
  // their reset values, zero.
  integer reset_end_cycle;

  wire [255:0] reset_outputs = {
    s_apb_pready,
    mbist_done,
    mbist_fail,
    mbist_busy,
    mbist_paused,
    repair_ready,
    repair_error,
    m_bitmap_tvalid,
    m_fuse_rd,
    m_fuse_prog,
    m_mem_a_rep_row_en,
    m_mem_a_rep_row,
    m_mem_a_rep_col_en,
    m_mem_a_rep_col,
    m_mem_b_rep_row_en,
    m_mem_b_rep_row,
    m_mem_b_rep_col_en,
    m_mem_b_rep_col
  };

  initial reset_end_cycle = WATCHDOG_CYCLES;

  always @(negedge clk) begin
    if (cycle >= FIRST_RESET_CYCLE && cycle <= reset_end_cycle && reset_outputs !== 256'd0) begin
      errors = errors + 1;
      if (reports < REPORT_LIMIT) begin
        $display("ERROR cycle %0d: outputs in reset are 0x%0h, expected zero", cycle,
                 reset_outputs);
      end
      reports = reports + 1;
    end
  end

  // ==========================================================================
  // Expected fails
  // ==========================================================================
  // Each fault is one stuck cell. Its failing reads follow from March C+
  // (8.2), the column-fast order (9.2), the pass costs (10.2) and the bit
  // scramble of the topology (9.1, 9.3). The macro stores the pin value, so a
  // read fails when the stuck value differs from the expected pin value.
  integer fault_count;
  integer fault_instance  [0:MAX_FAULTS-1];
  integer fault_spare     [0:MAX_FAULTS-1];
  integer fault_row       [0:MAX_FAULTS-1];
  integer fault_column    [0:MAX_FAULTS-1];
  integer fault_bit       [0:MAX_FAULTS-1];
  integer fault_value     [0:MAX_FAULTS-1];

  // failing reads in order of their cycle, ties by instance
  integer fail_count;
  integer fail_offset     [ 0:MAX_FAILS-1];
  integer fail_instance   [ 0:MAX_FAILS-1];
  integer fail_pass       [ 0:MAX_FAILS-1];
  integer fail_instruction[ 0:MAX_FAILS-1];
  integer fail_operation  [ 0:MAX_FAILS-1];
  integer fail_address    [ 0:MAX_FAILS-1];
  integer fail_bit        [ 0:MAX_FAILS-1];

  function integer march_op_count;
    input integer element;
    march_op_count = (element == 0 || element == 5) ? 1 : 3;
  endfunction

  function integer march_down;
    input integer element;
    march_down = element >= 3;
  endfunction

  // op code {invert, write} of op j of element e
  function [1:0] march_op;
    input integer element;
    input integer op;
    begin
      case (element * 4 + op)
        0:       march_op = 2'b01;
        4:       march_op = 2'b00;
        5:       march_op = 2'b11;
        6:       march_op = 2'b10;
        8:       march_op = 2'b10;
        9:       march_op = 2'b01;
        10:      march_op = 2'b00;
        12:      march_op = 2'b00;
        13:      march_op = 2'b11;
        14:      march_op = 2'b10;
        16:      march_op = 2'b10;
        17:      march_op = 2'b01;
        18:      march_op = 2'b00;
        20:      march_op = 2'b00;
        default: march_op = 2'bxx;
      endcase
    end
  endfunction

  task add_fail;
    input integer offset;
    input integer instance_number;
    input integer pass;
    input integer instruction;
    input integer operation;
    input integer address;
    input integer data_bit;
    integer slot;
    begin
      if (fail_count >= MAX_FAILS) begin
        fatal("too many expected fails");
      end
      slot = fail_count;
      while (slot > 0 && (fail_offset[slot-1] > offset ||
                          (fail_offset[slot-1] == offset &&
                           fail_instance[slot-1] > instance_number))) begin
        fail_offset[slot]      = fail_offset[slot-1];
        fail_instance[slot]    = fail_instance[slot-1];
        fail_pass[slot]        = fail_pass[slot-1];
        fail_instruction[slot] = fail_instruction[slot-1];
        fail_operation[slot]   = fail_operation[slot-1];
        fail_address[slot]     = fail_address[slot-1];
        fail_bit[slot]         = fail_bit[slot-1];
        slot                   = slot - 1;
      end
      fail_offset[slot]      = offset;
      fail_instance[slot]    = instance_number;
      fail_pass[slot]        = pass;
      fail_instruction[slot] = instruction;
      fail_operation[slot]   = operation;
      fail_address[slot]     = address;
      fail_bit[slot]         = data_bit;
      fail_count             = fail_count + 1;
    end
  endtask

  task expect_fault_fails;
    input integer index;
    integer       shape_b;
    integer       columns;
    integer       words;
    integer       row;
    integer       column;
    integer       address;
    integer       flags;
    integer       phys_row_0;
    integer       phys_col_0;
    integer       scramble;
    integer       start;
    integer       element;
    integer       op;
    integer       step;
    reg     [1:0] code;
    begin
      shape_b = fault_instance[index] >= NUM_A;
      columns = shape_b ? COLUMNS_B : COLUMNS_A;
      flags   = shape_b ? TOPO_FLAGS_B : TOPO_FLAGS_A;
      row     = fault_row[index];
      column  = fault_column[index];
      address = row * columns + column;

      // spare row k has row parity k[0] and no twist
      if (fault_spare[index]) begin
        words      = shape_b ? SPARE_WORDS_B : SPARE_WORDS_A;
        start      = 0;
        phys_row_0 = row % 2;
      end else begin
        words      = shape_b ? MAIN_WORDS_B : MAIN_WORDS_A;
        start      = shape_b ? SPARE_COST_B : SPARE_COST_A;
        phys_row_0 = (row % 2) ^ (flags[0] & ((row >> 1) % 2));
      end
      phys_col_0 = (column % 2) ^ (flags[1] & (fault_bit[index] % 2));
      scramble   = (flags[2] & phys_row_0) ^ (flags[3] & phys_col_0);

      for (element = 0; element < 6; element = element + 1) begin
        step = march_down(element) ? words - 1 - address : address;
        for (op = 0; op < march_op_count(element); op = op + 1) begin
          code = march_op(element, op);
          if (!code[0] && fault_value[index] != (scramble ^ code[1])) begin
            add_fail(start + step * march_op_count(element) + op, fault_instance[index],
                     !fault_spare[index], element, op, address, fault_bit[index]);
          end
        end
        start = start + march_op_count(element) * words;
      end
    end
  endtask

  task expect_fails;
    integer index;
    begin
      fail_count = 0;
      for (index = 0; index < fault_count; index = index + 1) begin
        expect_fault_fails(index);
      end
    end
  endtask

  // ==========================================================================
  // Run monitor
  // ==========================================================================
  integer first_op_cycle;
  integer done_cycle;
  integer ops_before;
  integer pulse_count    [          0:NI-1];
  integer pulse_cycle    [0:NI*MAX_FAILS-1];
  reg     done_before;
  reg     monitor_on;
  integer instance_index;

  task monitor_clear;
    begin
      first_op_cycle = -1;
      done_cycle     = -1;
      ops_before     = gate_macro_ctl.sram_ops;
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        pulse_count[instance_index] = 0;
      end
    end
  endtask

  initial begin
    monitor_on  = 1'b0;
    done_before = 1'b0;
  end

  // An operation at the pins in cycle n is counted by the macro at edge n+1.
  always @(negedge clk) begin
    if (monitor_on) begin
      if (first_op_cycle < 0 && gate_macro_ctl.sram_ops != ops_before) begin
        first_op_cycle = cycle - 1;
      end
      if (done_cycle < 0 && mbist_done === 1'b1 && done_before === 1'b0) begin
        done_cycle = cycle;
      end
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        if (mbist_dyn_fail[instance_index] === 1'b1) begin
          if (pulse_count[instance_index] < MAX_FAILS) begin
            pulse_cycle[instance_index*MAX_FAILS+pulse_count[instance_index]] = cycle;
          end
          pulse_count[instance_index] = pulse_count[instance_index] + 1;
        end
      end
    end
    done_before = mbist_done;
  end

  // ==========================================================================
  // APB
  // ==========================================================================
  // Inputs change at the falling edge and PREADY is taken half a cycle
  // later, ahead of the rising edge that completes the transfer.
  integer apb_waits;

  task apb_transfer;
    input write;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    output [31:0] read_data;
    output slave_error;
    begin
      @(negedge clk);
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = write;
      s_apb_paddr   = address;
      s_apb_pwdata  = write_data;
      s_apb_pstrb   = 4'hf;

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

  task apb_write;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    reg [31:0] read_data;
    reg        slave_error;
    begin
      apb_transfer(1'b1, address, write_data, read_data, slave_error);
      if (slave_error !== 1'b0) begin
        $display("ERROR cycle %0d: write 0x%08h to 0x%04h refused", cycle, write_data, address);
        errors = errors + 1;
      end
    end
  endtask

  task apb_write_refused;
    input [`SMB_PADDR_W-1:0] address;
    input [31:0] write_data;
    reg [31:0] read_data;
    reg        slave_error;
    begin
      apb_transfer(1'b1, address, write_data, read_data, slave_error);
      if (slave_error !== 1'b1) begin
        $display("ERROR cycle %0d: write 0x%08h to 0x%04h accepted, expected PSLVERR", cycle,
                 write_data, address);
        errors = errors + 1;
      end
    end
  endtask

  task apb_read_refused;
    input [`SMB_PADDR_W-1:0] address;
    reg [31:0] read_data;
    reg        slave_error;
    begin
      apb_transfer(1'b0, address, 32'd0, read_data, slave_error);
      if (slave_error !== 1'b1 || read_data !== 32'd0) begin
        $display("ERROR cycle %0d: read of 0x%04h gave 0x%08h with PSLVERR %b, expected zero and 1",
                 cycle, address, read_data, slave_error);
        errors = errors + 1;
      end
    end
  endtask

  task apb_read;
    input [`SMB_PADDR_W-1:0] address;
    output [31:0] read_data;
    reg slave_error;
    begin
      apb_transfer(1'b0, address, 32'd0, read_data, slave_error);
      if (slave_error !== 1'b0) begin
        $display("ERROR cycle %0d: read of 0x%04h refused", cycle, address);
        errors = errors + 1;
      end
    end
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
  // Fault selection
  // ==========================================================================
  // A functional write of one set data bit to the instance, with the capture
  // window open, reaches exactly one macro. That macro makes the bit stuck
  // in macro word capture_word, which may be a spare-row word.
  task select_fault;
    input integer index;
    integer captures_before;
    integer slot;
    integer macro_word;
    begin
      if (fault_spare[index]) begin
        macro_word = (fault_instance[index] < NUM_A ? MAIN_WORDS_A : MAIN_WORDS_B) +
            fault_row[index] * (fault_instance[index] < NUM_A ? COLUMNS_A : COLUMNS_B) +
            fault_column[index];
      end else begin
        macro_word = fault_row[index] * (fault_instance[index] < NUM_A ? COLUMNS_A : COLUMNS_B) +
            fault_column[index];
      end
      captures_before              = gate_macro_ctl.captures;
      gate_macro_ctl.capture_word  = macro_word;
      gate_macro_ctl.capture_value = fault_value[index];
      gate_macro_ctl.capture       = 1'b1;

      @(negedge clk);
      if (fault_instance[index] < NUM_A) begin
        slot                                       = fault_instance[index];
        s_func_a_ce[slot]                          = 1'b1;
        s_func_a_we[slot]                          = 1'b1;
        s_func_a_wmask[slot*DW_A+:DW_A]            = {DW_A{1'b1}};
        s_func_a_addr[slot*AW_A+:AW_A]             = macro_word % MAIN_WORDS_A;
        s_func_a_wdata[slot*DW_A+:DW_A]            = {DW_A{1'b0}};
        s_func_a_wdata[slot*DW_A+fault_bit[index]] = 1'b1;
      end else begin
        slot                                       = fault_instance[index] - NUM_A;
        s_func_b_ce[slot]                          = 1'b1;
        s_func_b_we[slot]                          = 1'b1;
        s_func_b_wmask[slot*DW_B+:DW_B]            = {DW_B{1'b1}};
        s_func_b_addr[slot*AW_B+:AW_B]             = macro_word % MAIN_WORDS_B;
        s_func_b_wdata[slot*DW_B+:DW_B]            = {DW_B{1'b0}};
        s_func_b_wdata[slot*DW_B+fault_bit[index]] = 1'b1;
      end

      @(negedge clk);
      functional_idle;
      repeat (3) @(negedge clk);
      gate_macro_ctl.capture = 1'b0;
      if (gate_macro_ctl.captures != captures_before + 1) begin
        $display("ERROR cycle %0d: the write to instance %0d reached %0d macros, expected one",
                 cycle, fault_instance[index], gate_macro_ctl.captures - captures_before);
        errors = errors + 1;
      end
    end
  endtask

  task functional_idle;
    begin
      s_func_a_ce    = {NUM_A{1'b0}};
      s_func_a_we    = {NUM_A{1'b0}};
      s_func_a_wmask = {NUM_A * DW_A{1'b0}};
      s_func_a_addr  = {NUM_A * AW_A{1'b0}};
      s_func_a_wdata = {NUM_A * DW_A{1'b0}};
      s_func_b_ce    = {NUM_B{1'b0}};
      s_func_b_we    = {NUM_B{1'b0}};
      s_func_b_wmask = {NUM_B * DW_B{1'b0}};
      s_func_b_addr  = {NUM_B * AW_B{1'b0}};
      s_func_b_wdata = {NUM_B * DW_B{1'b0}};
    end
  endtask

  task add_fault;
    input integer instance_number;
    input integer spare;
    input integer row;
    input integer column;
    input integer data_bit;
    input integer value;
    begin
      fault_instance[fault_count] = instance_number;
      fault_spare[fault_count]    = spare;
      fault_row[fault_count]      = row;
      fault_column[fault_count]   = column;
      fault_bit[fault_count]      = data_bit;
      fault_value[fault_count]    = value;
      $display("fault: instance %0d %0s row %0d column %0d data bit %0d stuck at %0d",
               instance_number, spare ? "spare" : "main", row, column, data_bit, value);
      select_fault(fault_count);
      fault_count = fault_count + 1;
    end
  endtask

  task clear_faults;
    begin
      ->gate_macro_ctl.clear_faults;
      fault_count = 0;
    end
  endtask

  // ==========================================================================
  // Checks after a run
  // ==========================================================================
  // dyn_fail pulses of every instance, FAIL_DELAY cycles after each failing
  // read at the pins
  task check_pulses;
    integer slot;
    integer seen;
    integer expected;
    begin
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        seen     = 0;
        expected = 0;
        for (slot = 0; slot < fail_count; slot = slot + 1) begin
          if (fail_instance[slot] == instance_index) begin
            if (seen < pulse_count[instance_index] && seen < MAX_FAILS &&
                pulse_cycle[instance_index*MAX_FAILS+seen] !=
                first_op_cycle + fail_offset[slot] + FAIL_DELAY) begin
              $display("ERROR: mbist_dyn_fail pulse %0d of instance %0d in cycle %0d, expected %0d",
                       seen, instance_index, pulse_cycle[instance_index*MAX_FAILS+seen],
                       first_op_cycle + fail_offset[slot] + FAIL_DELAY);
              errors = errors + 1;
            end
            seen     = seen + 1;
            expected = expected + 1;
          end
        end
        if (pulse_count[instance_index] != expected) begin
          $display("ERROR: %0d mbist_dyn_fail pulses of instance %0d, expected %0d",
                   pulse_count[instance_index], instance_index, expected);
          errors = errors + 1;
        end
      end
    end
  endtask

  // In count mode one fail per cycle is logged, the lowest instance first,
  // and the others of that cycle are counted as overflow.
  task check_log;
    integer    slot;
    integer    logged;
    integer    overflow;
    integer    word;
    reg [31:0] read_data;
    reg [31:0] log_status;
    reg [191:0] record;
    reg [`SMB_FAIL_VEC_W-1:0] fail_bits;
    reg [`SMB_REC_ADDR_HI-`SMB_REC_ADDR_LO:0] address;
    reg [`SMB_REC_OP_HI-`SMB_REC_OP_LO:0] operation;
    reg [`SMB_REC_INSTR_HI-`SMB_REC_INSTR_LO:0] instruction;
    reg [`SMB_REC_INST_HI-`SMB_REC_INST_LO:0] instance_field;
    reg [`SMB_REC_CTRL_HI-`SMB_REC_CTRL_LO:0] controller;
    reg [`SMB_REC_BG_HI-`SMB_REC_BG_LO:0] background;
    begin
      logged   = 0;
      overflow = 0;
      for (slot = 0; slot < fail_count; slot = slot + 1) begin
        if (slot > 0 && fail_offset[slot] == fail_offset[slot-1]) begin
          overflow = overflow + 1;
        end else begin
          logged = logged + 1;
        end
      end
      $display("run: %0d failing reads expected, %0d logged and %0d counted as overflow",
               fail_count, logged, overflow);
      log_status = logged | ((logged == 0) << `SMB_LST_EMPTY) |
          ((logged == LOG_DEPTH) << `SMB_LST_FULL);
      apb_expect(`SMB_REG_LOG_BASE + `SMB_LREG_STATUS, log_status, "LOG_STATUS");
      apb_expect(`SMB_REG_LOG_BASE + `SMB_LREG_OVERFLOW, overflow, "OVERFLOW");

      for (slot = 0; slot < fail_count; slot = slot + 1) begin
        if (!(slot > 0 && fail_offset[slot] == fail_offset[slot-1])) begin
          fail_bits = {`SMB_FAIL_VEC_W{1'b0}};
          fail_bits[fail_bit[slot]] = 1'b1;
          address = fail_address[slot];
          operation = fail_operation[slot];
          instruction = fail_instruction[slot];
          instance_field = fail_instance[slot];
          controller = CTRL;
          background = 0;
          record = {
            12'd0,
            fail_bits,
            address,
            operation,
            instruction,
            background,
            fail_pass[slot] == 1,
            controller,
            instance_field
          };
          for (word = 0; word < 6; word = word + 1) begin
            apb_read(`SMB_REG_LOG_BASE + `SMB_LREG_ENTRY0 + 4 * word, read_data);
            if (read_data !== record[32*word+:32]) begin
              $display("ERROR cycle %0d: log record of the read in cycle %0d, ENTRY%0d is 0x%08h,",
                       cycle, first_op_cycle + fail_offset[slot], word, read_data,
                       " expected 0x%08h", record[32*word+:32]);
              errors = errors + 1;
            end
          end
          apb_write(`SMB_REG_LOG_BASE + `SMB_LREG_CMD, 1 << `SMB_LCMD_POP);
        end
      end
      apb_expect(`SMB_REG_LOG_BASE + `SMB_LREG_STATUS, 1 << `SMB_LST_EMPTY, "LOG_STATUS");
    end
  endtask

  // RA status of every instance: a main-array cell is covered by spare
  // column 0, and a spare-row cell only adds to S(k) and leaves it clean.
  task check_repair;
    integer    slot;
    integer    result;
    integer    column_io;
    reg [31:0] repaired;
    reg [31:0] read_data;
    begin
      repaired = 32'd0;
      for (slot = 0; slot < fault_count; slot = slot + 1) begin
        if (!fault_spare[slot]) begin
          repaired[fault_instance[slot]] = 1'b1;
        end
      end
      apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_REPAIRED_LO, repaired, "RA_REPAIRED_LO");
      apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_UNREP_LO, 0, "RA_UNREP_LO");

      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        result    = 0;
        column_io = -1;
        for (slot = 0; slot < fault_count; slot = slot + 1) begin
          if (fault_instance[slot] == instance_index && !fault_spare[slot]) begin
            result    = RA_RESULT_COLUMN;
            column_io = fault_bit[slot];
          end
        end
        apb_write(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_SEL, instance_index);
        apb_read(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_RESULT, read_data);
        if (read_data !== result) begin
          $display("ERROR cycle %0d: RA_RESULT of instance %0d is 0x%08h, expected 0x%08h", cycle,
                   instance_index, read_data, result);
          errors = errors + 1;
        end
        if (column_io >= 0) begin
          apb_read(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_COLS, read_data);
          if (read_data[7:0] !== column_io) begin
            $display("ERROR cycle %0d: RA_COLS column 0 of instance %0d is I/O %0d, expected %0d",
                     cycle, instance_index, read_data[7:0], column_io);
            errors = errors + 1;
          end
        end
      end
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  task run_march;
    integer        wait_cycles;
    integer        elapsed;
    integer        slot;
    reg            expect_fail;
    reg            expect_spare_fail;
    reg     [31:0] inst_fail;
    reg     [31:0] spare_fail;
    begin
      expect_fails;
      inst_fail  = 32'd0;
      spare_fail = 32'd0;
      for (slot = 0; slot < fault_count; slot = slot + 1) begin
        if (fault_spare[slot]) begin
          spare_fail[fault_instance[slot]] = 1'b1;
        end else begin
          inst_fail[fault_instance[slot]] = 1'b1;
        end
      end
      expect_fail       = inst_fail != 32'd0;
      expect_spare_fail = spare_fail != 32'd0;

      monitor_clear;
      monitor_on = 1'b1;
      apb_write(`SMB_REG_CMD, 32'd1 << `SMB_CMD_INVOKE);

      // while the group runs
      wait_cycles = 0;
      while (first_op_cycle < 0) begin
        wait_cycles = wait_cycles + 1;
        if (wait_cycles > NI + 16 + 8) begin
          fatal("no macro operation after the invoke");
        end
        @(negedge clk);
      end
      apb_expect(`SMB_REG_STATUS, STATUS_BUSY, "STATUS");
      apb_expect(`SMB_REG_ACTIVE_WEIGHT, NI * WEIGHT, "ACTIVE_WEIGHT");
      if (mbist_busy !== 1'b1) begin
        error("mbist_busy low during the run");
      end

      while (done_cycle < 0) begin
        wait_cycles = wait_cycles + 1;
        if (wait_cycles > RUN_MAX) begin
          fatal("mbist_done did not rise");
        end
        @(negedge clk);
      end
      @(negedge clk);
      monitor_on = 1'b0;

      // done from the first operation at the pins
      elapsed = done_cycle - first_op_cycle;
      $display("run: first operation in cycle %0d, done in cycle %0d, %0d cycles apart",
               first_op_cycle, done_cycle, elapsed);
      if (!expect_fail && elapsed != DONE_CYCLES) begin
        $display("ERROR: done %0d cycles after the first operation, expected %0d", elapsed,
                 DONE_CYCLES);
        errors = errors + 1;
      end else if (expect_fail && (elapsed < DONE_CYCLES ||
                                   elapsed > DONE_CYCLES + RA_FINAL_MAX)) begin
        $display("ERROR: done %0d cycles after the first operation, expected %0d to %0d", elapsed,
                 DONE_CYCLES, DONE_CYCLES + RA_FINAL_MAX);
        errors = errors + 1;
      end

      // pins
      if (mbist_fail !== expect_fail) begin
        $display("ERROR: mbist_fail is %b after done, expected %b", mbist_fail, expect_fail);
        errors = errors + 1;
      end
      if (mbist_busy !== 1'b0) begin
        error("mbist_busy high after done");
      end
      check_pulses;

      // status
      apb_expect(
          `SMB_REG_STATUS,
          STATUS_DONE | (expect_fail << `SMB_ST_FAIL) | (expect_spare_fail << `SMB_ST_SPARE_FAIL),
          "STATUS");
      apb_expect(`SMB_REG_ACTIVE_WEIGHT, 0, "ACTIVE_WEIGHT");
      apb_expect(`SMB_REG_GROUP_STARTED, 1 << GROUP, "GROUP_STARTED");
      apb_expect(`SMB_REG_GROUP_DONE, 1 << GROUP, "GROUP_DONE");
      apb_expect(`SMB_REG_GROUP_FAIL, expect_fail << GROUP, "GROUP_FAIL");
      apb_expect(`SMB_REG_GROUP_ERROR, 0, "GROUP_ERROR");
      apb_expect(`SMB_REG_GROUP_ABORTED, 0, "GROUP_ABORTED");
      apb_expect(`SMB_REG_INST_FAIL_LO, inst_fail, "INST_FAIL_LO");
      apb_expect(`SMB_REG_INST_FAIL_HI, 0, "INST_FAIL_HI");
      apb_expect(`SMB_REG_SPARE_FAIL_LO, spare_fail, "SPARE_FAIL_LO");
      apb_expect(`SMB_REG_SPARE_FAIL_HI, 0, "SPARE_FAIL_HI");

      check_repair;
      check_log;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  integer reset_release_cycle;
  integer ready_cycle;
  integer instance_number;

  initial begin
    // every input known from time 0, both resets asserted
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
    fault_count     = 0;
    fail_count      = 0;
    functional_idle;

`ifdef GATE_RTL
    $display("tb_layout: RTL");
`else
    $display("tb_layout: netlist");
`endif

    if (NUM_CTRL != LAYOUT_NUM_CTRL || NUM_A != LAYOUT_NUM_A || NUM_B != LAYOUT_NUM_B ||
        NUM_C != 0 || NUM_D != 0) begin
      fatal("instance counts differ from the layout build");
    end
    if (DW_A != LAYOUT_DW_A || RB_A != LAYOUT_RB_A || CB_A != LAYOUT_CB_A ||
        IW_A != LAYOUT_IW_A || DW_B != LAYOUT_DW_B || RB_B != LAYOUT_RB_B ||
        CB_B != LAYOUT_CB_B || IW_B != LAYOUT_IW_B) begin
      fatal("shape defines differ from the layout build");
    end

    // reset release, the domain leaves reset three edges later
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n               = 1'b1;
    trst_n              = 1'b1;
    reset_release_cycle = cycle;
    reset_end_cycle     = cycle + 2;

    // boot load of a blank fuse array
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

    apb_expect(`SMB_REG_ID, ID_VALUE, "ID");
    apb_expect(`SMB_REG_STATUS, STATUS_READY, "STATUS");
    apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_FUSE_STATUS, 0, "FUSE_STATUS");

    // controller 1 is not built, and there is no ROM
    apb_write_refused(`SMB_REG_GROUP_CFG + 4 * 1, 1 << `SMB_GCFG_CTRL_LO);
    apb_expect(`SMB_REG_GROUP_CFG + 4 * 1, 0, "GROUP_CFG[1]");
    apb_read_refused(`SMB_REG_CTRL_BASE + 1 * `SMB_REG_CTRL_STRIDE + `SMB_CREG_BG_COUNT);
    apb_read_refused(`SMB_REG_UCODE_BASE + 1 * `SMB_REG_UCODE_STRIDE);
    apb_write(`SMB_REG_HOLD, ~(32'd1 << CTRL) & 32'hf);
    apb_expect(`SMB_REG_HOLD, 0, "HOLD");
    apb_write(`SMB_REG_CMD, 32'd1 << (`SMB_CMD_RELEASE_LO + 1));
    apb_read_refused(`SMB_REG_ROM_BASE + `SMB_MREG_SIG_LO);

    // the reset topology has the full rows of the layout macros
    apb_expect(`SMB_REG_TOPO_BASE + `SMB_SHAPE_A * `SMB_REG_TOPO_STRIDE, TOPO_A, "TOPO[A]");
    apb_expect(`SMB_REG_TOPO_BASE + `SMB_SHAPE_B * `SMB_REG_TOPO_STRIDE, TOPO_B, "TOPO[B]");

    // controller 0, group 0 and every instance
    apb_write(`SMB_REG_CTRL_BASE + CTRL * `SMB_REG_CTRL_STRIDE + `SMB_CREG_BG_COUNT, BG_COUNT);
    apb_write(`SMB_REG_CTRL_BASE + CTRL * `SMB_REG_CTRL_STRIDE + `SMB_CREG_BG_LIST, BG_SOLID);
    apb_write(`SMB_REG_GROUP_CFG + 4 * GROUP,
              (CTRL << `SMB_GCFG_CTRL_LO) | (PROG_MARCH << `SMB_GCFG_PROG_LO));
    for (instance_number = 0; instance_number < NI; instance_number = instance_number + 1) begin
      apb_write(
          `SMB_REG_INST_CFG + 4 * instance_number,
          (1 << `SMB_ICFG_EN) | (GROUP << `SMB_ICFG_GROUP_LO) | (WEIGHT << `SMB_ICFG_WEIGHT_LO));
    end
    apb_write(`SMB_REG_BUDGET, BUDGET);
    apb_write(`SMB_REG_GROUP_ENABLE, 1 << GROUP);

    // fault-free run
    $display("run 1: fault-free memories");
    run_march;

    // stuck cells in the main array
    $display("run 2: stuck cells in the main array of one instance per shape");
    add_fault(MAIN_INST_A, 0, MAIN_ROW_A, MAIN_COL_A, MAIN_BIT_A, MAIN_VALUE_A);
    add_fault(MAIN_INST_B, 0, MAIN_ROW_B, MAIN_COL_B, MAIN_BIT_B, MAIN_VALUE_B);
    run_march;

    // stuck cells in spare rows
    $display("run 3: stuck cells in a spare row of one instance per shape");
    clear_faults;
    apb_write(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_CMD, 1 << `SMB_RACMD_CLEAR);
    apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_REPAIRED_LO, 0, "RA_REPAIRED_LO");
    add_fault(SPARE_INST_A, 1, SPARE_ROW_A, SPARE_COL_A, SPARE_BIT_A, SPARE_VALUE_A);
    add_fault(SPARE_INST_B, 1, SPARE_ROW_B, SPARE_COL_B, SPARE_BIT_B, SPARE_VALUE_B);
    run_march;

    if (gate_macro_ctl.unknown_pins != 0) begin
      $display("ERROR: %0d unknown macro enable samples", gate_macro_ctl.unknown_pins);
      errors = errors + 1;
    end

    repeat (4) @(negedge clk);
    $display("%0d cycles simulated, %0d unknown control output samples from cycle %0d on", cycle,
             unknown_samples, FIRST_RESET_CYCLE);
    if (errors == 0) begin
`ifdef GATE_RTL
      $display("PASS tb_layout (RTL)");
`else
      $display("PASS tb_layout (netlist)");
`endif
    end else begin
      $display("FAIL tb_layout: %0d errors", errors);
    end
    $finish;
  end

endmodule
