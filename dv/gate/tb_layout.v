// ============================================================================
// tb_layout.v : reset, March and user microcode test of smb_layout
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
  localparam MG_W = `SMB_MARGIN_W;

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
  localparam BENCH           = "tb_layout";
  localparam CLOCK_HALF      = 1.0;
  localparam SETTLE          = 0.5;
  localparam RESET_CYCLES    = 8;
  localparam WATCHDOG_CYCLES = 12000;
  localparam FUSE_LATENCY    = 4;
  localparam REPORT_LIMIT    = 20;
  localparam APB_WAIT_LIMIT  = 16;
  localparam MAX_FAULTS      = 2;
  localparam MAX_FAILS       = 32;
  localparam MAX_WINDOWS     = 16;
  localparam SCHEDULE_SLOTS  = 2048;

  // rst_n is low from cycle 0 and sampled at edge 1, so edge 3 is the first
  // reset edge and every control output must be known from cycle 3 on. The
  // macros sample their pins one edge later.
  localparam FIRST_RESET_CYCLE = 3;

  // one group on controller 0 with every instance, one solid background
  localparam GROUP      = 0;
  localparam CTRL       = 0;
  localparam PROG_MARCH = `SMB_PROG_MARCH_CP;
  localparam PROG_USER  = `SMB_PROG_USER;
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

  // controller STATUS while a hold freezes the group's two lanes
  localparam CTRL_STATUS_FROZEN = (2'b11 << `SMB_CST_LANE_ACTIVE_LO) | (1 << `SMB_CST_BUSY) |
                                  (1 << `SMB_CST_FROZEN) | (GROUP << `SMB_CST_GROUP_LO);

  // ==========================================================================
  // User program run
  // ==========================================================================
  // The main pass is cut to 4 rows of shape A and 8 of shape B through TOPO,
  // which keeps the run short and leaves every consecutive pair of
  // instructions at least SMB_FETCH_WINDOW cycles long in both lanes.
  localparam USER_ROWS_A   = 2;
  localparam USER_ROWS_B   = 3;
  localparam FETCH_WINDOW  = `SMB_FETCH_WINDOW;
  localparam FETCH_STALL   = `SMB_FETCH_STALL_MAX;
  localparam HOLD_REGISTER = 1;
  localparam HOLD_PIN      = 0;

  // Instance 3 (A) at row 3, column 5, data bit 20 stuck at 0. The cell is
  // in an odd physical row, so it stores the inverse and fails every r0.
  localparam USER_INST  = 3;
  localparam USER_ROW   = 3;
  localparam USER_COL   = 5;
  localparam USER_BIT   = 20;
  localparam USER_VALUE = 0;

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
  wire [     NUM_A*MG_W-1:0] m_mem_a_margin;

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
  wire [     NUM_B*MG_W-1:0] m_mem_b_margin;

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
      .fuse_role         (`SMB_ROLE_STANDALONE),
      .tile_id           ({`SMB_TILE_W{1'b0}}),
      .s_link_req        (1'b0),
      .s_link_data       ({`SMB_LINK_W{1'b0}}),
      .s_link_ack        (),
      .m_link_req        (),
      .m_link_data       (),
      .m_link_ack        (1'b0),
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
      .s_func_a_margin   ({NUM_A * MG_W{1'b0}}),
      .m_mem_a_margin    (m_mem_a_margin),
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
      .m_mem_b_rep_col   (m_mem_b_rep_col),
      .s_func_b_margin   ({NUM_B * MG_W{1'b0}}),
      .m_mem_b_margin    (m_mem_b_margin)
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

  `include "gate_tb_tasks.vh"

  // count or cycle against its expected value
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
  // Programs
  // ==========================================================================
  localparam UC_DEPTH   = `SMB_UC_DEPTH;
  localparam LANE_A     = 0;
  localparam LANE_B     = 1;
  localparam LANES      = 2;
  localparam PASS_SPARE = `SMB_PASS_SPARE;
  localparam PASS_MAIN  = `SMB_PASS_MAIN;

  function integer instance_lane;
    input integer instance_number;
    instance_lane = instance_number >= NUM_A ? LANE_B : LANE_A;
  endfunction

  // the shape A or shape B value of a lane
  function integer lane_value;
    input integer lane;
    input integer value_a;
    input integer value_b;
    lane_value = lane == LANE_B ? value_b : value_a;
  endfunction

  // op codes {invert, write}
  localparam [1:0] OP_R0 = 2'b00;
  localparam [1:0] OP_W0 = 2'b01;
  localparam [1:0] OP_R1 = 2'b10;
  localparam [1:0] OP_W1 = 2'b11;

  localparam [1:0] COLUMN_FAST = `SMB_ORDER_COL_FAST;
  localparam [1:0] ROW_FAST    = `SMB_ORDER_ROW_FAST;
  localparam [1:0] COMPLEMENT  = `SMB_ORDER_ADDR_COMP;
  localparam       UP          = `SMB_DIR_UP;
  localparam       DOWN        = `SMB_DIR_DOWN;

  reg     [31:0] program_word    [0:UC_DEPTH-1];
  integer        program_length;
  reg            program_builtin;

  function [31:0] element;
    input mark;
    input [1:0] order;
    input direction;
    input integer count;
    input [1:0] op0;
    input [1:0] op1;
    input [1:0] op2;
    begin
      element = (`SMB_KIND_ELEM << `SMB_UC_KIND_LO) | (mark << `SMB_UC_MARK) |
          (order << `SMB_UC_ORDER_LO) | (direction << `SMB_UC_DIR) |
          ((count - 1) << `SMB_UC_NOPS_LO) | (op0 | (op1 << 2) | (op2 << 4));
    end
  endfunction

  function [31:0] control_word;
    input [`SMB_KIND_W-1:0] kind;
    control_word = kind << `SMB_UC_KIND_LO;
  endfunction

  task clear_program;
    integer word;
    begin
      for (word = 0; word < UC_DEPTH; word = word + 1) begin
        program_word[word] = 32'd0;
      end
    end
  endtask

  // built-in March C+
  task load_march_c_plus;
    begin
      clear_program;
      program_word[0] = element(1, COLUMN_FAST, UP, 1, OP_W0, OP_R0, OP_R0);
      program_word[1] = element(0, COLUMN_FAST, UP, 3, OP_R0, OP_W1, OP_R1);
      program_word[2] = element(0, COLUMN_FAST, UP, 3, OP_R1, OP_W0, OP_R0);
      program_word[3] = element(0, COLUMN_FAST, DOWN, 3, OP_R0, OP_W1, OP_R1);
      program_word[4] = element(0, COLUMN_FAST, DOWN, 3, OP_R1, OP_W0, OP_R0);
      program_word[5] = element(0, COLUMN_FAST, DOWN, 1, OP_R0, OP_R0, OP_R0);
      program_word[6] = control_word(`SMB_KIND_LOOP);
      program_word[7] = control_word(`SMB_KIND_END);
      program_length  = 8;
      program_builtin = 1'b1;
    end
  endtask

  // March C- with a double read in the last element, one element row-fast,
  // one in address-complement order
  task load_user_program;
    begin
      clear_program;
      program_word[0] = element(0, COLUMN_FAST, UP, 1, OP_W0, OP_R0, OP_R0);
      program_word[1] = element(0, ROW_FAST, UP, 2, OP_R0, OP_W1, OP_R0);
      program_word[2] = element(0, COMPLEMENT, UP, 2, OP_R1, OP_W0, OP_R0);
      program_word[3] = element(0, COLUMN_FAST, DOWN, 2, OP_R0, OP_W1, OP_R0);
      program_word[4] = element(0, ROW_FAST, DOWN, 2, OP_R1, OP_W0, OP_R0);
      program_word[5] = element(0, COLUMN_FAST, DOWN, 2, OP_R0, OP_R0, OP_R0);
      program_word[6] = control_word(`SMB_KIND_END);
      program_length  = 7;
      program_builtin = 1'b0;
    end
  endtask

  // ==========================================================================
  // Schedules
  // ==========================================================================
  // The operation of each lane in every cycle of an unheld run, slot 0 being
  // cycle s. Instructions execute as in 8.1, the addresses follow 9.2 and the
  // costs 10.2.
  localparam OP_NONE  = 0;
  localparam OP_READ  = 1;
  localparam OP_WRITE = 2;

  integer schedule_kind         [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_pass         [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_address      [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_instruction  [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_operation    [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_invert       [0:LANES*SCHEDULE_SLOTS-1];
  integer schedule_background   [0:LANES*SCHEDULE_SLOTS-1];

  integer lane_cost             [               0:LANES-1];
  integer lane_ops              [               0:LANES-1];
  integer lane_instructions     [               0:LANES-1];
  integer topo_rows             [               0:LANES-1];
  integer cost_max;
  integer executed_instructions;
  reg     schedule_exact;

  function integer order_address;
    input [1:0] order;
    input integer step;
    input integer words;
    input integer row_bits;
    input integer col_bits;
    begin
      case (order)
        ROW_FAST:   order_address = ((step % (1 << row_bits)) << col_bits) | (step >> row_bits);
        COMPLEMENT: order_address = (step % 2) ? words - 1 - step / 2 : step / 2;
        default:    order_address = step;
      endcase
    end
  endfunction

  task schedule_slot;
    input integer lane;
    input integer kind;
    input integer pass;
    input integer address;
    input integer instruction;
    input integer operation;
    input integer invert;
    input integer background;
    integer entry;
    begin
      if (lane_cost[lane] >= SCHEDULE_SLOTS) begin
        fatal("program longer than the schedule");
      end
      entry                       = lane * SCHEDULE_SLOTS + lane_cost[lane];
      schedule_kind[entry]        = kind;
      schedule_pass[entry]        = pass;
      schedule_address[entry]     = address;
      schedule_instruction[entry] = instruction;
      schedule_operation[entry]   = operation;
      schedule_invert[entry]      = invert;
      schedule_background[entry]  = background;
      lane_cost[lane]             = lane_cost[lane] + 1;
      if (kind != OP_NONE) begin
        lane_ops[lane] = lane_ops[lane] + 1;
      end
    end
  endtask

  // The count of a user program is exact only while every two consecutive
  // instructions of a lane last at least FETCH_WINDOW cycles together (10.3).
  task build_schedule;
    input integer lane;
    integer    pass;
    integer    row_bits;
    integer    col_bits;
    integer    words;
    integer    pc;
    integer    next_pc;
    integer    loop_start;
    integer    background;
    integer    finished;
    integer    step;
    integer    address;
    integer    op;
    integer    cycles;
    integer    start;
    integer    previous_length;
    reg [31:0] instruction;
    reg [ 1:0] code;
    begin
      lane_cost[lane]         = 0;
      lane_ops[lane]          = 0;
      lane_instructions[lane] = 0;
      previous_length         = -1;
      col_bits                = lane_value(lane, CB_A, CB_B);
      for (pass = PASS_SPARE; pass <= PASS_MAIN; pass = pass + 1) begin
        if (pass == PASS_SPARE) begin
          row_bits = lane == LANE_B ? 0 : 1;
        end else begin
          row_bits = topo_rows[lane];
        end
        words      = 1 << (row_bits + col_bits);
        pc         = 0;
        loop_start = 0;
        background = 0;
        finished   = 0;
        while (!finished) begin
          instruction = pc < UC_DEPTH ? program_word[pc] : control_word(`SMB_KIND_END);
          next_pc     = pc + 1;
          start       = lane_cost[lane];
          if (instruction[`SMB_UC_MARK]) begin
            loop_start = pc;
          end
          case (instruction[`SMB_UC_KIND_HI:`SMB_UC_KIND_LO])
            `SMB_KIND_ELEM: begin
              for (step = 0; step < words; step = step + 1) begin
                address = order_address(
                    instruction[`SMB_UC_ORDER_HI:`SMB_UC_ORDER_LO],
                    instruction[`SMB_UC_DIR] ? words - 1 - step : step,
                    words,
                    row_bits,
                    col_bits
                );
                for (op = 0; op <= instruction[`SMB_UC_NOPS_HI:`SMB_UC_NOPS_LO]; op = op + 1) begin
                  code = instruction[2*op+:2];
                  schedule_slot(lane, code[`SMB_OP_WRITE_BIT] ? OP_WRITE : OP_READ, pass, address,
                                pc, op, code[`SMB_OP_INVERT_BIT], background);
                end
              end
            end
            `SMB_KIND_LOOP: begin
              schedule_slot(lane, OP_NONE, pass, 0, pc, 0, 0, background);
              if (background < BG_COUNT - 1) begin
                background = background + 1;
                next_pc    = loop_start;
              end
            end
            `SMB_KIND_PAUSE: begin
              cycles = instruction[`SMB_UC_PAUSE_HI:`SMB_UC_PAUSE_LO];
              if (cycles == 0) begin
                cycles = 1;
              end
              for (step = 0; step < cycles; step = step + 1) begin
                schedule_slot(lane, OP_NONE, pass, 0, pc, 0, 0, background);
              end
            end
            `SMB_KIND_WAIT: begin
              fatal("a wait for release has no schedule");
            end
            default: begin
              schedule_slot(lane, OP_NONE, pass, 0, pc, 0, 0, background);
              finished = 1;
            end
          endcase
          if (!program_builtin && previous_length >= 0 &&
              previous_length + lane_cost[lane] - start < FETCH_WINDOW) begin
            schedule_exact = 1'b0;
          end
          previous_length         = lane_cost[lane] - start;
          lane_instructions[lane] = lane_instructions[lane] + 1;
          pc                      = next_pc;
        end
      end
    end
  endtask

  task build_schedules;
    integer lane;
    begin
      schedule_exact        = 1'b1;
      cost_max              = 0;
      executed_instructions = 0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        build_schedule(lane);
        if (lane_cost[lane] > cost_max) begin
          cost_max = lane_cost[lane];
        end
        executed_instructions = executed_instructions + lane_instructions[lane];
      end
    end
  endtask

  // ==========================================================================
  // Expected fails
  // ==========================================================================
  // Each fault is one stuck cell. Its failing reads are the reads of its
  // word in the schedule whose pin value differs from the stuck value, after
  // the bit scramble of the topology (9.1, 9.3) on the solid background. The
  // macro stores the pin value.
  integer fault_count;
  integer fault_instance  [0:MAX_FAULTS-1];
  integer fault_spare     [0:MAX_FAULTS-1];
  integer fault_row       [0:MAX_FAULTS-1];
  integer fault_column    [0:MAX_FAULTS-1];
  integer fault_bit       [0:MAX_FAULTS-1];
  integer fault_value     [0:MAX_FAULTS-1];

  // failing reads in order of their slot, ties by instance
  integer fail_count;
  integer fail_offset     [ 0:MAX_FAILS-1];
  integer fail_instance   [ 0:MAX_FAILS-1];
  integer fail_pass       [ 0:MAX_FAILS-1];
  integer fail_instruction[ 0:MAX_FAILS-1];
  integer fail_operation  [ 0:MAX_FAILS-1];
  integer fail_address    [ 0:MAX_FAILS-1];
  integer fail_bit        [ 0:MAX_FAILS-1];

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
    integer lane;
    integer columns;
    integer row;
    integer address;
    integer pass;
    integer flags;
    integer phys_row_0;
    integer phys_col_0;
    integer scramble;
    integer slot;
    integer entry;
    begin
      lane    = instance_lane(fault_instance[index]);
      columns = lane_value(lane, COLUMNS_A, COLUMNS_B);
      flags   = lane_value(lane, TOPO_FLAGS_A, TOPO_FLAGS_B);
      row     = fault_row[index];
      address = row * columns + fault_column[index];
      pass    = fault_spare[index] ? PASS_SPARE : PASS_MAIN;

      // spare row k has row parity k[0] and no twist, and r[1] is zero with
      // one row bit
      if (fault_spare[index]) begin
        phys_row_0 = row % 2;
      end else begin
        phys_row_0 = (row % 2) ^ (flags[0] & (topo_rows[lane] > 1) & ((row >> 1) % 2));
      end
      phys_col_0 = (fault_column[index] % 2) ^ (flags[1] & (fault_bit[index] % 2));
      scramble   = (flags[2] & phys_row_0) ^ (flags[3] & phys_col_0);

      for (slot = 0; slot < lane_cost[lane]; slot = slot + 1) begin
        entry = lane * SCHEDULE_SLOTS + slot;
        if (schedule_kind[entry] == OP_READ && schedule_pass[entry] == pass &&
            schedule_address[entry] == address &&
            fault_value[index] != (scramble ^ schedule_invert[entry])) begin
          add_fail(slot, fault_instance[index], pass, schedule_instruction[entry],
                   schedule_operation[entry], address, fault_bit[index]);
        end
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
  integer ops_before;
  integer pulse_count    [            0:NI-1];
  integer pulse_cycle    [  0:NI*MAX_FAILS-1];
  reg     done_before;
  reg     monitor_on;
  integer instance_index;

  // slots passed at the pins, the pin cycle of each, and the frozen cycles
  // before the last slot of the longest lane
  integer slot_count;
  integer slot_cycle     [0:SCHEDULE_SLOTS-1];
  integer held_cycles;

  task monitor_clear;
    integer macro;
    begin
      first_op_cycle = -1;
      done_cycle     = -1;
      ops_before     = gate_macro_ctl.sram_ops;
      slot_count     = 0;
      held_cycles    = 0;
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        pulse_count[instance_index] = 0;
      end
      for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
        gate_macro_ctl.pin_count[macro] = 0;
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
      if (first_op_cycle >= 0) begin
        check_pin_cycle(cycle - 1);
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
      if (mbist_paused !== {NC{1'b0}}) begin
        error("mbist_paused set during a run");
      end
    end
    clear_pin_ops;
    done_before = mbist_done;
  end

  // ==========================================================================
  // Pin trace
  // ==========================================================================
  // A hold pin or HOLD bit high in cycle h leaves the pins idle in cycle h+2
  // (11.1). A HOLD write at edge w sets the bit from cycle w on. Every
  // other cycle from s on takes the next slot of each lane's schedule, so
  // each macro must show exactly that slot's operation or none.
  reg     [2:0] hold_history;
  integer       hold_set_edge;
  integer       hold_clear_edge;

  initial begin
    hold_history    = 3'b000;
    hold_set_edge   = -1;
    hold_clear_edge = -1;
  end

  always @(posedge clk) hold_history <= {hold_history[1:0], mbist_hold[CTRL]};

  function [8*5-1:0] op_name;
    input integer kind;
    case (kind)
      OP_READ:  op_name = "read";
      OP_WRITE: op_name = "write";
      default:  op_name = "none";
    endcase
  endfunction

  task check_pin_cycle;
    input integer pin_cycle;
    integer macro;
    integer lane;
    integer entry;
    integer expected_kind;
    integer expected_word;
    integer seen_kind;
    reg     gap;
    begin
      gap = hold_history[2] === 1'b1 ||
          (hold_set_edge <= pin_cycle - 2 && pin_cycle - 2 < hold_clear_edge);
      if (gap && slot_count < cost_max) begin
        held_cycles = held_cycles + 1;
      end
      if (!gap && slot_count < SCHEDULE_SLOTS) begin
        slot_cycle[slot_count] = pin_cycle;
      end

      for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
        lane          = instance_lane(gate_macro_ctl.macro_owner[macro]);
        expected_kind = OP_NONE;
        expected_word = 0;
        if (!gap && slot_count < lane_cost[lane]) begin
          entry         = lane * SCHEDULE_SLOTS + slot_count;
          expected_kind = schedule_kind[entry];
          expected_word = schedule_address[entry];
          // spare rows sit above the main array in the macro
          if (schedule_pass[entry] == PASS_SPARE) begin
            expected_word = expected_word + lane_value(lane, MAIN_WORDS_A, MAIN_WORDS_B);
          end
        end
        seen_kind = OP_NONE;
        if (gate_macro_ctl.pin_op[macro] === 1'b1) begin
          seen_kind = gate_macro_ctl.pin_write[macro] === 1'b1 ? OP_WRITE : OP_READ;
        end
        if (seen_kind != expected_kind || (seen_kind != OP_NONE &&
                                           gate_macro_ctl.pin_address[macro] !==
                                           expected_word)) begin
          errors = errors + 1;
          if (reports < REPORT_LIMIT) begin
            $display("ERROR cycle %0d: macro %0d of instance %0d has %0s of word %0d in cycle %0d,",
                     cycle, macro, gate_macro_ctl.macro_owner[macro], op_name(seen_kind),
                     gate_macro_ctl.pin_address[macro], pin_cycle,
                     " expected %0s of word %0d (slot %0d%0s)", op_name(expected_kind),
                     expected_word, slot_count, gap ? ", held" : "");
          end
          reports = reports + 1;
        end
      end

      if (!gap) begin
        slot_count = slot_count + 1;
      end
    end
  endtask

  task clear_pin_ops;
    integer macro;
    begin
      for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
        gate_macro_ctl.pin_op[macro] = 1'b0;
      end
    end
  endtask

  // every macro took each operation of its lane once
  task check_pin_counts;
    integer macro;
    integer lane;
    begin
      for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
        lane = instance_lane(gate_macro_ctl.macro_owner[macro]);
        if (gate_macro_ctl.pin_count[macro] != lane_ops[lane]) begin
          $display("ERROR: macro %0d of instance %0d took %0d operations, expected %0d", macro,
                   gate_macro_ctl.macro_owner[macro], gate_macro_ctl.pin_count[macro],
                   lane_ops[lane]);
          errors = errors + 1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Hold plan
  // ==========================================================================
  // A window is given by the slot that its gap starts at and its length in
  // cycles, so it lands at the same point of the program whatever s is.
  integer window_count;
  integer window_slot    [0:MAX_WINDOWS-1];
  integer window_length  [0:MAX_WINDOWS-1];
  reg     window_register[0:MAX_WINDOWS-1];

  task add_window;
    input integer slot;
    input integer length;
    input register;
    begin
      if (window_count >= MAX_WINDOWS) begin
        fatal("too many hold windows");
      end
      window_slot[window_count]     = slot;
      window_length[window_count]   = length;
      window_register[window_count] = register;
      window_count                  = window_count + 1;
    end
  endtask

  // pin cycle of a slot behind the windows ahead of it
  function integer window_cycle;
    input integer slot;
    integer window;
    begin
      window_cycle = first_op_cycle + slot;
      for (window = 0; window < window_count; window = window + 1) begin
        if (window_slot[window] < slot) begin
          window_cycle = window_cycle + window_length[window];
        end
      end
    end
  endfunction

  // Both hold drivers wait here at once, so the task is automatic.
  task automatic wait_for_cycle;
    input integer target;
    input [8*96-1:0] late_message;
    begin
      if (cycle > target) begin
        error(late_message);
      end
      while (cycle < target) @(negedge clk);
    end
  endtask

  task drive_pin_holds;
    integer window;
    integer hold_cycle;
    begin
      while (first_op_cycle < 0) @(negedge clk);
      for (window = 0; window < window_count; window = window + 1) begin
        if (!window_register[window]) begin
          hold_cycle = window_cycle(window_slot[window]) - 2;
          wait_for_cycle(hold_cycle, "hold window missed");
          mbist_hold[CTRL] = 1'b1;
          repeat (window_length[window]) @(negedge clk);
          mbist_hold[CTRL] = 1'b0;
        end
      end
    end
  endtask

  // A write is granted in the first access cycle, so it acts at the edge
  // two cycles after its setup cycle (6.1).
  task drive_register_holds;
    integer window;
    integer set_edge;
    integer clear_edge;
    begin
      for (window = 0; window < window_count; window = window + 1) begin
        if (window_register[window]) begin
          set_edge   = window_cycle(window_slot[window]) - 2;
          clear_edge = set_edge + window_length[window];
          wait_for_cycle(set_edge - 3, "HOLD window missed");
          hold_clear_edge = WATCHDOG_CYCLES;
          hold_set_edge   = set_edge;
          apb_write(`SMB_REG_HOLD, 1 << CTRL);
          expect_value("HOLD set edge", apb_setup_cycle + 2, set_edge);
          apb_expect(`SMB_REG_CTRL_BASE + CTRL * `SMB_REG_CTRL_STRIDE + `SMB_CREG_STATUS,
                     CTRL_STATUS_FROZEN, "controller STATUS");
          wait_for_cycle(clear_edge - 3, "HOLD window too short");
          hold_clear_edge = clear_edge;
          apb_write(`SMB_REG_HOLD, 0);
          expect_value("HOLD clear edge", apb_setup_cycle + 2, clear_edge);
        end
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
    integer lane;
    integer main_words;
    integer captures_before;
    integer macro_word;
    begin
      lane       = instance_lane(fault_instance[index]);
      main_words = lane_value(lane, MAIN_WORDS_A, MAIN_WORDS_B);
      macro_word = fault_row[index] * lane_value(lane, COLUMNS_A, COLUMNS_B) + fault_column[index];
      if (fault_spare[index]) begin
        macro_word = macro_word + main_words;
      end
      captures_before              = gate_macro_ctl.captures;
      gate_macro_ctl.capture_word  = macro_word;
      gate_macro_ctl.capture_value = fault_value[index];
      gate_macro_ctl.capture       = 1'b1;

      functional_write(fault_instance[index], macro_word % main_words, fault_bit[index]);
      repeat (3) @(negedge clk);
      gate_macro_ctl.capture = 1'b0;
      if (gate_macro_ctl.captures != captures_before + 1) begin
        $display("ERROR cycle %0d: the write to instance %0d reached %0d macros, expected one",
                 cycle, fault_instance[index], gate_macro_ctl.captures - captures_before);
        errors = errors + 1;
      end
    end
  endtask

  // one functional write with all mask bits set and data bit data_bit alone
  // set, or none when it is negative
  task functional_write;
    input integer instance_number;
    input integer word;
    input integer data_bit;
    integer slot;
    begin
      @(negedge clk);
      if (instance_number < NUM_A) begin
        slot                            = instance_number;
        s_func_a_ce[slot]               = 1'b1;
        s_func_a_we[slot]               = 1'b1;
        s_func_a_wmask[slot*DW_A+:DW_A] = {DW_A{1'b1}};
        s_func_a_addr[slot*AW_A+:AW_A]  = word;
        s_func_a_wdata[slot*DW_A+:DW_A] = {DW_A{1'b0}};
        if (data_bit >= 0) begin
          s_func_a_wdata[slot*DW_A+data_bit] = 1'b1;
        end
      end else begin
        slot                            = instance_number - NUM_A;
        s_func_b_ce[slot]               = 1'b1;
        s_func_b_we[slot]               = 1'b1;
        s_func_b_wmask[slot*DW_B+:DW_B] = {DW_B{1'b1}};
        s_func_b_addr[slot*AW_B+:AW_B]  = word;
        s_func_b_wdata[slot*DW_B+:DW_B] = {DW_B{1'b0}};
        if (data_bit >= 0) begin
          s_func_b_wdata[slot*DW_B+data_bit] = 1'b1;
        end
      end

      @(negedge clk);
      functional_idle;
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

  // the faults of the last run and the RA state they left
  task clear_faults;
    begin
      ->gate_macro_ctl.clear_faults;
      fault_count = 0;
      apb_write(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_CMD, 1 << `SMB_RACMD_CLEAR);
      apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_REPAIRED_LO, 0, "RA_REPAIRED_LO");
    end
  endtask

  // ==========================================================================
  // Macro identification
  // ==========================================================================
  // A functional write to one instance names that instance the owner of
  // every macro that takes it, which is how the pin trace finds the lane of
  // each macro.
  task identify_macros;
    integer instance_number;
    integer macro;
    integer owned;
    begin
      if (gate_macro_ctl.macros > gate_macro_ctl.MAX_MACROS) begin
        fatal("more SRAM macros than the pin trace holds");
      end
      gate_macro_ctl.identify = 1'b1;
      for (instance_number = 0; instance_number < NI; instance_number = instance_number + 1) begin
        gate_macro_ctl.identify_instance = instance_number;
        functional_write(instance_number, 0, -1);
        repeat (3) @(negedge clk);
      end
      gate_macro_ctl.identify = 1'b0;

      for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
        if (gate_macro_ctl.macro_owner[macro] < 0) begin
          $display("an SRAM macro took no functional write");
        end
      end
      for (instance_number = 0; instance_number < NI; instance_number = instance_number + 1) begin
        owned = 0;
        for (macro = 0; macro < gate_macro_ctl.macros; macro = macro + 1) begin
          if (gate_macro_ctl.macro_owner[macro] == instance_number) begin
            owned = owned + 1;
          end
        end
        if (owned == 0) begin
          fatal("an instance has no SRAM macro");
        end
      end
      $display("macros: %0d SRAM macros, each taken by the writes of one instance",
               gate_macro_ctl.macros);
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
                slot_cycle[fail_offset[slot]] + FAIL_DELAY) begin
              $display("ERROR: mbist_dyn_fail pulse %0d of instance %0d in cycle %0d, expected %0d",
                       seen, instance_index, pulse_cycle[instance_index*MAX_FAILS+seen],
                       slot_cycle[fail_offset[slot]] + FAIL_DELAY);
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
                       cycle, slot_cycle[fail_offset[slot]], word, read_data, " expected 0x%08h",
                       record[32*word+:32]);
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
  // Done rises in cycle s + Cmax - 1 + 8 + H (10.3), with H the frozen cycles
  // up to the lanes' end (11.1). A program that breaks the fetch window has
  // only the bound s + Cmax + 8 + 8F + H (10.4). A fail cell left for the
  // final allocation may add up to SMB_RA_FINAL_MAX (20.3).
  integer done_earliest;
  integer done_latest;

  task wait_first_op;
    integer wait_cycles;
    begin
      wait_cycles = 0;
      while (first_op_cycle < 0) begin
        wait_cycles = wait_cycles + 1;
        if (wait_cycles > NI + 16 + 8) begin
          fatal("no macro operation after the invoke");
        end
        @(negedge clk);
      end
    end
  endtask

  task run_test;
    integer        elapsed;
    integer        slot;
    reg            expect_fail;
    reg            expect_spare_fail;
    reg     [31:0] inst_fail;
    reg     [31:0] spare_fail;
    begin
      build_schedules;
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

      fork
        drive_pin_holds;
        begin
          wait_first_op;
          apb_expect(`SMB_REG_STATUS, STATUS_BUSY, "STATUS");
          apb_expect(`SMB_REG_ACTIVE_WEIGHT, NI * WEIGHT, "ACTIVE_WEIGHT");
          if (mbist_busy !== 1'b1) begin
            error("mbist_busy low during the run");
          end
          drive_register_holds;
          wait_done(RUN_MAX + window_count * 32);
        end
      join
      monitor_on = 1'b0;

      // done from the first operation at the pins
      done_earliest = first_op_cycle + cost_max - 1 + DONE_DELAY + held_cycles;
      done_latest = done_earliest;
      if (!schedule_exact) begin
        done_latest = first_op_cycle + cost_max + DONE_DELAY + FETCH_STALL * executed_instructions +
            held_cycles;
      end
      if (expect_fail) begin
        done_latest = done_latest + RA_FINAL_MAX;
      end
      elapsed = done_cycle - first_op_cycle;
      $display("run: first operation in cycle %0d, done in cycle %0d, %0d cycles apart",
               first_op_cycle, done_cycle, elapsed);
      $display("run: Cmax %0d, %0d frozen cycles, %0s count, done expected in cycle %0d to %0d",
               cost_max, held_cycles, schedule_exact ? "exact" : "bounded", done_earliest,
               done_latest);
      if (done_cycle < done_earliest || done_cycle > done_latest) begin
        $display("ERROR: done in cycle %0d, expected %0d to %0d", done_cycle, done_earliest,
                 done_latest);
        errors = errors + 1;
      end
      if (slot_count < cost_max) begin
        $display("ERROR: %0d of %0d slots at the pins before done", slot_count, cost_max);
        errors = errors + 1;
      end
      check_pin_counts;

      // pins
      check_done_pins(expect_fail);
      check_pulses;

      // status
      apb_expect(
          `SMB_REG_STATUS,
          STATUS_DONE | (expect_fail << `SMB_ST_FAIL) | (expect_spare_fail << `SMB_ST_SPARE_FAIL),
          "STATUS");
      apb_expect(`SMB_REG_ACTIVE_WEIGHT, 0, "ACTIVE_WEIGHT");
      check_groups(1 << GROUP, expect_fail << GROUP);
      apb_expect(`SMB_REG_INST_FAIL_LO, inst_fail, "INST_FAIL_LO");
      apb_expect(`SMB_REG_INST_FAIL_HI, 0, "INST_FAIL_HI");
      apb_expect(`SMB_REG_SPARE_FAIL_LO, spare_fail, "SPARE_FAIL_LO");
      apb_expect(`SMB_REG_SPARE_FAIL_HI, 0, "SPARE_FAIL_HI");

      check_repair;
      check_log;
    end
  endtask

  // TOPO of one shape with the reset flags and the given row bits
  task set_rows;
    input integer lane;
    input integer rows;
    reg [31:0] address;
    reg [31:0] value;
    begin
      address = `SMB_REG_TOPO_BASE +
          (lane == LANE_B ? `SMB_SHAPE_B : `SMB_SHAPE_A) * `SMB_REG_TOPO_STRIDE;
      value = rows | (lane_value(lane, CB_A, CB_B) << `SMB_TOPO_COL_BITS_LO) |
          (lane_value(lane, TOPO_FLAGS_A, TOPO_FLAGS_B) << `SMB_TOPO_TWIST);
      apb_write(address, value);
      apb_expect(address, value, lane == LANE_B ? "TOPO[B]" : "TOPO[A]");
      topo_rows[lane] = rows;
    end
  endtask

  // the program into the store of controller 0, read back with the word
  // after it, which the clear after reset left zero
  task write_program;
    integer word;
    begin
      for (word = 0; word < program_length; word = word + 1) begin
        apb_write(`SMB_REG_UCODE_BASE + CTRL * `SMB_REG_UCODE_STRIDE + 4 * word,
                  program_word[word]);
      end
      for (word = 0; word <= program_length; word = word + 1) begin
        apb_expect(`SMB_REG_UCODE_BASE + CTRL * `SMB_REG_UCODE_STRIDE + 4 * word,
                   program_word[word], "UCODE");
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  integer instance_number;

  initial begin
    idle_inputs;
    fault_count       = 0;
    fail_count        = 0;
    window_count      = 0;
    topo_rows[LANE_A] = RB_A;
    topo_rows[LANE_B] = RB_B;
    functional_idle;
    load_march_c_plus;

    announce_source;

    if (NUM_CTRL != LAYOUT_NUM_CTRL || NUM_A != LAYOUT_NUM_A || NUM_B != LAYOUT_NUM_B ||
        NUM_C != 0 || NUM_D != 0) begin
      fatal("instance counts differ from the layout build");
    end
    if (DW_A != LAYOUT_DW_A || RB_A != LAYOUT_RB_A || CB_A != LAYOUT_CB_A ||
        IW_A != LAYOUT_IW_A || DW_B != LAYOUT_DW_B || RB_B != LAYOUT_RB_B ||
        CB_B != LAYOUT_CB_B || IW_B != LAYOUT_IW_B) begin
      fatal("shape defines differ from the layout build");
    end

    reset_and_boot;

    identify_macros;
    build_schedules;
    expect_value("March C+ cost of lane A", lane_cost[LANE_A], COST_A);
    expect_value("March C+ cost of lane B", lane_cost[LANE_B], COST_B);

    apb_expect(`SMB_REG_ID, ID_VALUE, "ID");
    apb_expect(`SMB_REG_STATUS, STATUS_READY, "STATUS");
    apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_FUSE_STATUS, 0, "FUSE_STATUS");

    // controller 1 is not built, and there is no ROM
    apb_write_refused(`SMB_REG_GROUP_CFG + 4 * 1, 1 << `SMB_GCFG_CTRL_LO);
    apb_write_refused(`SMB_REG_GROUP_CFG + 4 * 1, (1 << `SMB_GCFG_CTRL_LO) | (3 << `SMB_GCFG_PROG_LO));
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
    run_test;

    // stuck cells in the main array
    $display("run 2: stuck cells in the main array of one instance per shape");
    add_fault(MAIN_INST_A, 0, MAIN_ROW_A, MAIN_COL_A, MAIN_BIT_A, MAIN_VALUE_A);
    add_fault(MAIN_INST_B, 0, MAIN_ROW_B, MAIN_COL_B, MAIN_BIT_B, MAIN_VALUE_B);
    run_test;

    // stuck cells in spare rows
    $display("run 3: stuck cells in a spare row of one instance per shape");
    clear_faults;
    add_fault(SPARE_INST_A, 1, SPARE_ROW_A, SPARE_COL_A, SPARE_BIT_A, SPARE_VALUE_A);
    add_fault(SPARE_INST_B, 1, SPARE_ROW_B, SPARE_COL_B, SPARE_BIT_B, SPARE_VALUE_B);
    run_test;

    // user program in the store, fetched across holds
    $display("run 4: user microcode across holds, one stuck cell in the main array");
    clear_faults;
    add_fault(USER_INST, 0, USER_ROW, USER_COL, USER_BIT, USER_VALUE);
    set_rows(LANE_A, USER_ROWS_A);
    set_rows(LANE_B, USER_ROWS_B);
    load_user_program;
    write_program;
    apb_write(`SMB_REG_GROUP_CFG + 4 * GROUP,
              (CTRL << `SMB_GCFG_CTRL_LO) | (PROG_USER << `SMB_GCFG_PROG_LO));

    // Gaps by slot of the unheld run. Lane A has 16 spare and 32 main words,
    // lane B 4 and 32, and instance 3 fails in slots 255, 341, 469 and 470.
    add_window(4, 1, HOLD_PIN);  // B spare, first element change
    add_window(10, 2, HOLD_PIN);  // B spare, two ahead of an element change
    add_window(19, 3, HOLD_PIN);  // B spare, one ahead of an element change
    add_window(43, 2, HOLD_PIN);  // B spare, last read, END, main pass start
    add_window(140, 1, HOLD_PIN);  // B main, last read of an element
    add_window(176, 3, HOLD_PIN);  // A spare END, main pass start
    add_window(207, 2, HOLD_PIN);  // A main, two ahead of an element change
    add_window(255, 1, HOLD_PIN);  // failing read
    add_window(268, 20, HOLD_PIN);  // B element change at 269, A at 273
    add_window(330, 12, HOLD_REGISTER);  // B element change at 333, A at 337
    add_window(342, 3, HOLD_PIN);  // after a failing read
    add_window(396, 2, HOLD_PIN);  // B main, last read and END
    add_window(463, 1, HOLD_PIN);  // A main, two ahead of the last element
    add_window(470, 1, HOLD_PIN);  // between the two failing reads of a word
    add_window(527, 3, HOLD_PIN);  // A main, last two operations and END
    run_test;
    apb_expect(`SMB_REG_HOLD, 0, "HOLD");

    if (gate_macro_ctl.unknown_pins != 0) begin
      $display("ERROR: %0d unknown macro enable samples", gate_macro_ctl.unknown_pins);
      errors = errors + 1;
    end

    finish_test;
  end

endmodule
