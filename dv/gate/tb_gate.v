// ============================================================================
// tb_gate.v : reset and March test of smb_top from X
// ============================================================================
`timescale 1ns / 10ps
`include "smb_defs.vh"
`include "smb_regs.vh"

module tb_gate;

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // reduced build
  localparam NUM_A = 4;
  localparam NUM_B = 2;
  localparam NUM_C = 2;
  localparam NUM_D = 2;
  localparam NI    = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NC    = `SMB_NUM_CTRL;

  localparam AW_A = `SMB_A_ADDR_W;
  localparam AW_B = `SMB_B_ADDR_W;
  localparam AW_C = `SMB_C_ADDR_W;
  localparam AW_D = `SMB_D_ADDR_W;
  localparam DW_A = `SMB_A_DATA_W;
  localparam DW_B = `SMB_B_DATA_W;
  localparam DW_C = `SMB_C_DATA_W;
  localparam DW_D = `SMB_D_DATA_W;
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
  localparam CB_C = `SMB_C_COL_BITS;
  localparam CB_D = `SMB_D_COL_BITS;
  localparam IW_A = `SMB_A_IO_IDX_W;
  localparam IW_B = `SMB_B_IO_IDX_W;
  localparam MG_W = `SMB_MARGIN_W;

  // ==========================================================================
  // Test set-up
  // ==========================================================================
  localparam BENCH           = "tb_gate";
  localparam CLOCK_HALF      = 1.0;
  localparam SETTLE          = 0.5;
  localparam RESET_CYCLES    = 8;
  localparam WATCHDOG_CYCLES = 4000;
  localparam FUSE_LATENCY    = 4;
  localparam REPORT_LIMIT    = 20;
  localparam APB_WAIT_LIMIT  = 16;

  // rst_n is low from cycle 0 and sampled at edge 1, so edge 3 is the first
  // reset edge and every control output must be known from cycle 3 on
  localparam FIRST_RESET_CYCLE = 3;

  // every lane tests two rows, one solid background
  localparam TEST_ROW_BITS = 1;
  localparam BG_COUNT      = 1;

  // group 0 runs March C+ on shapes A to C, group 1 the ROM read
  localparam MARCH_GROUP = 0;
  localparam ROM_GROUP   = 1;
  localparam MARCH_CTRL  = 0;
  localparam ROM_CTRL    = 1;
  localparam PROG_MARCH  = 0;
  localparam PROG_ROM    = 1;
  localparam WEIGHT      = 1;

  // stuck-at-1 cell of instance 1, word 9 (row 1, column 1), data bit 5
  localparam FAULT_INSTANCE = 1;
  localparam FAULT_ADDR     = 9;
  localparam FAULT_BIT      = 5;
  localparam FAULT_VALUE    = 1;

  // ==========================================================================
  // Expected values
  // ==========================================================================
  localparam ID_VALUE         = 32'h534d_4201;
  localparam APB_WAITS        = 2;
  localparam DONE_DELAY       = 8;
  localparam RA_FINAL_MAX     = 96;
  localparam MARCH_OPS        = 14;
  localparam MARCH_READS_ZERO = 5;
  localparam MARCH_READS_ONE  = 4;
  localparam SEG_BITS_A       = 38;
  localparam SEG_BITS_B       = 28;

  // reset topology flags, TWIST in bit 0, MIRROR, SCR_ROW, SCR_COL in bit 3
  localparam TOPO_FLAGS_A = 4'b0110;
  localparam TOPO_FLAGS_B = 4'b1011;
  localparam TOPO_FLAGS_C = 4'b0010;
  localparam TOPO_FLAGS_D = 4'b0000;

  // TOPO with ROW_BITS lowered
  localparam TOPO_A = TEST_ROW_BITS | (CB_A << 4) | (TOPO_FLAGS_A << `SMB_TOPO_TWIST);
  localparam TOPO_B = TEST_ROW_BITS | (CB_B << 4) | (TOPO_FLAGS_B << `SMB_TOPO_TWIST);
  localparam TOPO_C = TEST_ROW_BITS | (CB_C << 4) | (TOPO_FLAGS_C << `SMB_TOPO_TWIST);
  localparam TOPO_D = TEST_ROW_BITS | (CB_D << 4) | (TOPO_FLAGS_D << `SMB_TOPO_TWIST);

  // words per pass
  localparam SPARE_WORDS_A = 2 * (1 << CB_A);
  localparam SPARE_WORDS_B = 1 << CB_B;
  localparam MAIN_WORDS_A  = 1 << (TEST_ROW_BITS + CB_A);
  localparam MAIN_WORDS_B  = 1 << (TEST_ROW_BITS + CB_B);
  localparam MAIN_WORDS_C  = 1 << (TEST_ROW_BITS + CB_C);
  localparam ROM_WORDS     = 1 << (TEST_ROW_BITS + CB_D);

  // lane cost of March C+, B x (14N + 1) + 1 per pass
  localparam COST_A = BG_COUNT * (MARCH_OPS * SPARE_WORDS_A + 1) + 1 +
                      BG_COUNT * (MARCH_OPS * MAIN_WORDS_A + 1) + 1;
  localparam COST_B = BG_COUNT * (MARCH_OPS * SPARE_WORDS_B + 1) + 1 +
                      BG_COUNT * (MARCH_OPS * MAIN_WORDS_B + 1) + 1;
  localparam COST_C      = BG_COUNT * (MARCH_OPS * MAIN_WORDS_C + 1) + 1;
  localparam COST_MAX_AB = COST_A > COST_B ? COST_A : COST_B;
  localparam COST_MAX    = COST_MAX_AB > COST_C ? COST_MAX_AB : COST_C;

  // first operation to done, and the boot load bound for a blank array
  localparam DONE_CYCLES = COST_MAX - 1 + DONE_DELAY;
  localparam CHAIN_BITS  = NUM_A * SEG_BITS_A + NUM_B * SEG_BITS_B;
  localparam BOOT_MAX    = 32 + 1 * (FUSE_LATENCY + 4) + CHAIN_BITS + NUM_A + NUM_B + 16;
  localparam RUN_MAX     = NI + 16 + DONE_CYCLES + RA_FINAL_MAX + 16;

  // STATUS after a run with and without a fail
  localparam STATUS_PASS = (1 << `SMB_ST_DONE) | (1 << `SMB_ST_REPAIR_READY);
  localparam STATUS_FAIL = STATUS_PASS | (1 << `SMB_ST_FAIL);

  // one stuck data cell is covered by spare column 0 alone
  localparam RA_RESULT_COLUMN = 32'h0000_1001;

  `include "gate_rom_data.vh"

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

  wire [          NUM_A-1:0] m_mem_a_ce;
  wire [          NUM_A-1:0] m_mem_a_we;
  wire [     NUM_A*MW_A-1:0] m_mem_a_wmask;
  wire [     NUM_A*AW_A-1:0] m_mem_a_addr;
  wire [     NUM_A*MW_A-1:0] m_mem_a_wdata;
  wire [          NUM_A-1:0] m_mem_a_spare;
  wire [     NUM_A*MW_A-1:0] m_mem_a_rdata;
  wire [     NUM_A*SR_A-1:0] m_mem_a_rep_row_en;
  wire [NUM_A*SR_A*RB_A-1:0] m_mem_a_rep_row;
  wire [     NUM_A*SC_A-1:0] m_mem_a_rep_col_en;
  wire [NUM_A*SC_A*IW_A-1:0] m_mem_a_rep_col;
  wire [     NUM_A*DW_A-1:0] s_func_a_rdata;
  wire [     NUM_A*MG_W-1:0] m_mem_a_margin;

  wire [          NUM_B-1:0] m_mem_b_ce;
  wire [          NUM_B-1:0] m_mem_b_we;
  wire [     NUM_B*MW_B-1:0] m_mem_b_wmask;
  wire [     NUM_B*AW_B-1:0] m_mem_b_addr;
  wire [     NUM_B*MW_B-1:0] m_mem_b_wdata;
  wire [          NUM_B-1:0] m_mem_b_spare;
  wire [     NUM_B*MW_B-1:0] m_mem_b_rdata;
  wire [     NUM_B*SR_B-1:0] m_mem_b_rep_row_en;
  wire [NUM_B*SR_B*RB_B-1:0] m_mem_b_rep_row;
  wire [     NUM_B*SC_B-1:0] m_mem_b_rep_col_en;
  wire [NUM_B*SC_B*IW_B-1:0] m_mem_b_rep_col;
  wire [     NUM_B*DW_B-1:0] s_func_b_rdata;
  wire [     NUM_B*MG_W-1:0] m_mem_b_margin;

  wire [          NUM_C-1:0] m_mem_c_wen;
  wire [     NUM_C*AW_C-1:0] m_mem_c_waddr;
  wire [     NUM_C*DW_C-1:0] m_mem_c_wmask;
  wire [     NUM_C*DW_C-1:0] m_mem_c_wdata;
  wire [          NUM_C-1:0] m_mem_c_ren;
  wire [     NUM_C*AW_C-1:0] m_mem_c_raddr;
  wire [     NUM_C*DW_C-1:0] m_mem_c_rdata;
  wire [     NUM_C*DW_C-1:0] s_func_c_rdata;
  wire [     NUM_C*MG_W-1:0] m_mem_c_margin;

  wire [          NUM_D-1:0] m_mem_d_ce;
  wire [     NUM_D*AW_D-1:0] m_mem_d_addr;
  wire [     NUM_D*DW_D-1:0] m_mem_d_rdata;
  wire [     NUM_D*DW_D-1:0] s_func_d_rdata;
  wire [     NUM_D*MG_W-1:0] m_mem_d_margin;

  // ==========================================================================
  // Design
  // ==========================================================================
  // The netlist has its parameters built in, so only the RTL takes them.
`ifdef GATE_RTL
  defparam u_dut.NUM_A = NUM_A;
  defparam u_dut.NUM_B = NUM_B;
  defparam u_dut.NUM_C = NUM_C;
  defparam u_dut.NUM_D = NUM_D;
`endif

  smb_top u_dut (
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
      .s_func_a_ce       ({NUM_A{1'b0}}),
      .s_func_a_we       ({NUM_A{1'b0}}),
      .s_func_a_wmask    ({NUM_A * DW_A{1'b0}}),
      .s_func_a_addr     ({NUM_A * AW_A{1'b0}}),
      .s_func_a_wdata    ({NUM_A * DW_A{1'b0}}),
      .s_func_a_rdata    (s_func_a_rdata),
      .m_mem_a_ce        (m_mem_a_ce),
      .m_mem_a_we        (m_mem_a_we),
      .m_mem_a_wmask     (m_mem_a_wmask),
      .m_mem_a_addr      (m_mem_a_addr),
      .m_mem_a_wdata     (m_mem_a_wdata),
      .m_mem_a_spare     (m_mem_a_spare),
      .m_mem_a_rdata     (m_mem_a_rdata),
      .m_mem_a_rep_row_en(m_mem_a_rep_row_en),
      .m_mem_a_rep_row   (m_mem_a_rep_row),
      .m_mem_a_rep_col_en(m_mem_a_rep_col_en),
      .m_mem_a_rep_col   (m_mem_a_rep_col),
      .s_func_a_margin   ({NUM_A * MG_W{1'b0}}),
      .m_mem_a_margin    (m_mem_a_margin),
      .s_func_b_ce       ({NUM_B{1'b0}}),
      .s_func_b_we       ({NUM_B{1'b0}}),
      .s_func_b_wmask    ({NUM_B * DW_B{1'b0}}),
      .s_func_b_addr     ({NUM_B * AW_B{1'b0}}),
      .s_func_b_wdata    ({NUM_B * DW_B{1'b0}}),
      .s_func_b_rdata    (s_func_b_rdata),
      .m_mem_b_ce        (m_mem_b_ce),
      .m_mem_b_we        (m_mem_b_we),
      .m_mem_b_wmask     (m_mem_b_wmask),
      .m_mem_b_addr      (m_mem_b_addr),
      .m_mem_b_wdata     (m_mem_b_wdata),
      .m_mem_b_spare     (m_mem_b_spare),
      .m_mem_b_rdata     (m_mem_b_rdata),
      .m_mem_b_rep_row_en(m_mem_b_rep_row_en),
      .m_mem_b_rep_row   (m_mem_b_rep_row),
      .m_mem_b_rep_col_en(m_mem_b_rep_col_en),
      .m_mem_b_rep_col   (m_mem_b_rep_col),
      .s_func_b_margin   ({NUM_B * MG_W{1'b0}}),
      .m_mem_b_margin    (m_mem_b_margin),
      .s_func_c_wen      ({NUM_C{1'b0}}),
      .s_func_c_waddr    ({NUM_C * AW_C{1'b0}}),
      .s_func_c_wmask    ({NUM_C * DW_C{1'b0}}),
      .s_func_c_wdata    ({NUM_C * DW_C{1'b0}}),
      .s_func_c_ren      ({NUM_C{1'b0}}),
      .s_func_c_raddr    ({NUM_C * AW_C{1'b0}}),
      .s_func_c_rdata    (s_func_c_rdata),
      .m_mem_c_wen       (m_mem_c_wen),
      .m_mem_c_waddr     (m_mem_c_waddr),
      .m_mem_c_wmask     (m_mem_c_wmask),
      .m_mem_c_wdata     (m_mem_c_wdata),
      .m_mem_c_ren       (m_mem_c_ren),
      .m_mem_c_raddr     (m_mem_c_raddr),
      .m_mem_c_rdata     (m_mem_c_rdata),
      .s_func_c_margin   ({NUM_C * MG_W{1'b0}}),
      .m_mem_c_margin    (m_mem_c_margin),
      .s_func_d_ce       ({NUM_D{1'b0}}),
      .s_func_d_addr     ({NUM_D * AW_D{1'b0}}),
      .s_func_d_rdata    (s_func_d_rdata),
      .m_mem_d_ce        (m_mem_d_ce),
      .m_mem_d_addr      (m_mem_d_addr),
      .m_mem_d_rdata     (m_mem_d_rdata),
      .s_func_d_margin   ({NUM_D * MG_W{1'b0}}),
      .m_mem_d_margin    (m_mem_d_margin)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================
  reg            fault_on;
  reg [  NI-1:0] fault_enable;
  reg [AW_A-1:0] fault_addr;
  reg [     7:0] fault_bit;
  reg            fault_value;

  always @(*) begin
    fault_enable = {NI{1'b0}};
    fault_enable[FAULT_INSTANCE] = fault_on;
  end

  genvar i;

  generate
    for (i = 0; i < NUM_A; i = i + 1) begin : g_sram_a
      gate_sram #(
          .DATA_W    (DW_A),
          .SPARE_IO  (SC_A),
          .ADDR_W    (AW_A),
          .ROW_BITS  (RB_A),
          .COL_BITS  (CB_A),
          .SPARE_ROWS(SR_A),
          .IO_IDX_W  (IW_A)
      ) u_sram (
          .clk         (clk),
          .ce          (m_mem_a_ce[i]),
          .we          (m_mem_a_we[i]),
          .wmask       (m_mem_a_wmask[i*MW_A+:MW_A]),
          .addr        (m_mem_a_addr[i*AW_A+:AW_A]),
          .wdata       (m_mem_a_wdata[i*MW_A+:MW_A]),
          .spare       (m_mem_a_spare[i]),
          .rdata       (m_mem_a_rdata[i*MW_A+:MW_A]),
          .rep_row_en  (m_mem_a_rep_row_en[i*SR_A+:SR_A]),
          .rep_row     (m_mem_a_rep_row[i*SR_A*RB_A+:SR_A*RB_A]),
          .rep_col_en  (m_mem_a_rep_col_en[i*SC_A+:SC_A]),
          .rep_col     (m_mem_a_rep_col[i*SC_A*IW_A+:SC_A*IW_A]),
          .fault_enable(fault_enable[i]),
          .fault_addr  (fault_addr[AW_A-1:0]),
          .fault_bit   (fault_bit),
          .fault_value (fault_value)
      );
    end

    for (i = 0; i < NUM_B; i = i + 1) begin : g_sram_b
      gate_sram #(
          .DATA_W    (DW_B),
          .SPARE_IO  (SC_B),
          .ADDR_W    (AW_B),
          .ROW_BITS  (RB_B),
          .COL_BITS  (CB_B),
          .SPARE_ROWS(SR_B),
          .IO_IDX_W  (IW_B)
      ) u_sram (
          .clk         (clk),
          .ce          (m_mem_b_ce[i]),
          .we          (m_mem_b_we[i]),
          .wmask       (m_mem_b_wmask[i*MW_B+:MW_B]),
          .addr        (m_mem_b_addr[i*AW_B+:AW_B]),
          .wdata       (m_mem_b_wdata[i*MW_B+:MW_B]),
          .spare       (m_mem_b_spare[i]),
          .rdata       (m_mem_b_rdata[i*MW_B+:MW_B]),
          .rep_row_en  (m_mem_b_rep_row_en[i*SR_B+:SR_B]),
          .rep_row     (m_mem_b_rep_row[i*SR_B*RB_B+:SR_B*RB_B]),
          .rep_col_en  (m_mem_b_rep_col_en[i*SC_B+:SC_B]),
          .rep_col     (m_mem_b_rep_col[i*SC_B*IW_B+:SC_B*IW_B]),
          .fault_enable(fault_enable[NUM_A+i]),
          .fault_addr  (fault_addr[AW_B-1:0]),
          .fault_bit   (fault_bit),
          .fault_value (fault_value)
      );
    end

    for (i = 0; i < NUM_C; i = i + 1) begin : g_rf
      gate_rf #(
          .DATA_W(DW_C),
          .ADDR_W(AW_C)
      ) u_rf (
          .clk  (clk),
          .wen  (m_mem_c_wen[i]),
          .waddr(m_mem_c_waddr[i*AW_C+:AW_C]),
          .wmask(m_mem_c_wmask[i*DW_C+:DW_C]),
          .wdata(m_mem_c_wdata[i*DW_C+:DW_C]),
          .ren  (m_mem_c_ren[i]),
          .raddr(m_mem_c_raddr[i*AW_C+:AW_C]),
          .rdata(m_mem_c_rdata[i*DW_C+:DW_C])
      );
    end

    for (i = 0; i < NUM_D; i = i + 1) begin : g_rom
      gate_rom #(
          .ROM_INDEX(i),
          .DATA_W   (DW_D),
          .ADDR_W   (AW_D)
      ) u_rom (
          .clk  (clk),
          .ce   (m_mem_d_ce[i]),
          .addr (m_mem_d_addr[i*AW_D+:AW_D]),
          .rdata(m_mem_d_rdata[i*DW_D+:DW_D])
      );
    end
  endgenerate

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

  `include "gate_tb_tasks.vh"

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Every output that is not a data or address bus. From the first reset edge
  // on each one must be 0 or 1 in every cycle.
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
      check_known("m_mem_a_ce", m_mem_a_ce);
      check_known("m_mem_a_we", m_mem_a_we);
      check_known("m_mem_a_spare", m_mem_a_spare);
      check_known("m_mem_a_rep_row_en", m_mem_a_rep_row_en);
      check_known("m_mem_a_rep_col_en", m_mem_a_rep_col_en);
      check_known("m_mem_b_ce", m_mem_b_ce);
      check_known("m_mem_b_we", m_mem_b_we);
      check_known("m_mem_b_spare", m_mem_b_spare);
      check_known("m_mem_b_rep_row_en", m_mem_b_rep_row_en);
      check_known("m_mem_b_rep_col_en", m_mem_b_rep_col_en);
      check_known("m_mem_c_wen", m_mem_c_wen);
      check_known("m_mem_c_ren", m_mem_c_ren);
      check_known("m_mem_d_ce", m_mem_d_ce);
    end
  end

  // ==========================================================================
  // Reset values
  // ==========================================================================
  // While the domain is in reset the APB, status and repair outputs hold
  // their reset values and no macro sees an operation.
  wire [63:0] reset_outputs = {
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
    m_mem_a_ce,
    m_mem_a_rep_row_en,
    m_mem_a_rep_col_en,
    m_mem_b_ce,
    m_mem_b_rep_row_en,
    m_mem_b_rep_col_en,
    m_mem_c_wen,
    m_mem_c_ren,
    m_mem_d_ce
  };

  always @(negedge clk) begin
    if (cycle >= FIRST_RESET_CYCLE && cycle <= reset_end_cycle && reset_outputs !== 64'd0) begin
      errors = errors + 1;
      if (reports < REPORT_LIMIT) begin
        $display("ERROR cycle %0d: outputs in reset are %b, expected zero", cycle,
                 reset_outputs[46:0]);
      end
      reports = reports + 1;
    end
  end

  // ==========================================================================
  // Run monitor
  // ==========================================================================
  integer dyn_fail_count [0:NI-1];
  reg     done_before;
  reg     monitor_on;
  integer instance_index;

  task monitor_clear;
    begin
      first_op_cycle = -1;
      done_cycle     = -1;
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        dyn_fail_count[instance_index] = 0;
      end
    end
  endtask

  initial begin
    monitor_on  = 1'b0;
    done_before = 1'b0;
    monitor_clear;
  end

  always @(negedge clk) begin
    if (monitor_on) begin
      if (first_op_cycle < 0 && m_mem_a_ce !== {NUM_A{1'b0}}) begin
        first_op_cycle = cycle;
      end
      if (done_cycle < 0 && mbist_done === 1'b1 && done_before === 1'b0) begin
        done_cycle = cycle;
      end
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        if (mbist_dyn_fail[instance_index] === 1'b1) begin
          dyn_fail_count[instance_index] = dyn_fail_count[instance_index] + 1;
        end
      end
    end
    done_before = mbist_done;
  end

  // ==========================================================================
  // ROM signature
  // ==========================================================================
  // MISR over the ROM read up(r0), x^64 + x^4 + x^3 + x + 1
  function [63:0] rom_signature;
    input integer rom_index;
    integer address;
    reg [63:0] misr;
    begin
      misr = 64'd0;
      for (address = 0; address < ROM_WORDS; address = address + 1) begin
        misr = {misr[62:0], 1'b0} ^ (misr[63] ? 64'h1b : 64'h0) ^ gate_rom_word(rom_index, address);
      end
      rom_signature = misr;
    end
  endfunction

  // ==========================================================================
  // Fails of the stuck cell
  // ==========================================================================
  // The cell stores the inverse of the pin when its scramble is set, so with
  // a solid background a read of 0 expects the scramble value at the pin.
  // Row bit 1 counts as zero for the twist because a pass has one row bit.
  function integer stuck_fails;
    input integer address;
    input integer bit_index;
    input integer value;
    integer row;
    integer column;
    integer phys_row_0;
    integer phys_col_0;
    integer scramble;
    begin
      row         = address >> CB_A;
      column      = address % (1 << CB_A);
      phys_row_0  = row % 2;
      phys_col_0  = (column % 2) ^ (TOPO_FLAGS_A[1] & (bit_index % 2));
      scramble    = (TOPO_FLAGS_A[2] & phys_row_0) ^ (TOPO_FLAGS_A[3] & phys_col_0);
      stuck_fails = (value == scramble) ? MARCH_READS_ONE : MARCH_READS_ZERO;
    end
  endfunction

  // ==========================================================================
  // Run
  // ==========================================================================
  task run_march;
    input expect_fail;
    integer elapsed;
    integer rom_index;
    reg [63:0] signature;
    begin
      monitor_clear;
      monitor_on = 1'b1;
      apb_write(`SMB_REG_CMD, 32'd1 << `SMB_CMD_INVOKE);

      wait_done(RUN_MAX);
      monitor_on = 1'b0;

      // done timing from the first operation at the pins
      elapsed = done_cycle - first_op_cycle;
      $display("run: first operation in cycle %0d, done in cycle %0d, %0d cycles apart",
               first_op_cycle, done_cycle, elapsed);
      if (first_op_cycle < 0) begin
        error("no operation of shape A reached the pins");
      end else if (!expect_fail && elapsed != DONE_CYCLES) begin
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
      check_done_pins(expect_fail);
      for (instance_index = 0; instance_index < NI; instance_index = instance_index + 1) begin
        if (expect_fail && instance_index == FAULT_INSTANCE) begin
          if (dyn_fail_count[instance_index] != stuck_fails(
                  FAULT_ADDR, FAULT_BIT, FAULT_VALUE
              )) begin
            $display("ERROR: %0d mbist_dyn_fail pulses of instance %0d, expected %0d",
                     dyn_fail_count[instance_index], instance_index, stuck_fails(
                     FAULT_ADDR, FAULT_BIT, FAULT_VALUE));
            errors = errors + 1;
          end
        end else if (dyn_fail_count[instance_index] != 0) begin
          $display("ERROR: %0d mbist_dyn_fail pulses of fault-free instance %0d",
                   dyn_fail_count[instance_index], instance_index);
          errors = errors + 1;
        end
      end

      // status
      apb_expect(`SMB_REG_STATUS, expect_fail ? STATUS_FAIL : STATUS_PASS, "STATUS");
      check_groups((1 << MARCH_GROUP) | (1 << ROM_GROUP), expect_fail ? 1 << MARCH_GROUP : 0);
      apb_expect(`SMB_REG_INST_FAIL_LO, expect_fail ? 1 << FAULT_INSTANCE : 0, "INST_FAIL_LO");
      apb_expect(`SMB_REG_SPARE_FAIL_LO, 0, "SPARE_FAIL_LO");

      // ROM signatures
      for (rom_index = 0; rom_index < NUM_D; rom_index = rom_index + 1) begin
        signature = rom_signature(rom_index);
        apb_expect(`SMB_REG_ROM_BASE + rom_index * `SMB_MREG_STRIDE + `SMB_MREG_SIG_LO,
                   signature[31:0], "SIG_LO");
        apb_expect(`SMB_REG_ROM_BASE + rom_index * `SMB_MREG_STRIDE + `SMB_MREG_SIG_HI,
                   signature[63:32], "SIG_HI");
      end

      // redundancy analysis
      apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_REPAIRED_LO,
                 expect_fail ? 1 << FAULT_INSTANCE : 0, "RA_REPAIRED_LO");
      apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_UNREP_LO, 0, "RA_UNREP_LO");
      if (expect_fail) begin
        apb_write(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_SEL, FAULT_INSTANCE);
        apb_expect(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_RESULT, RA_RESULT_COLUMN, "RA_RESULT");
        apb_read(`SMB_REG_REPAIR_BASE + `SMB_RREG_RA_COLS, signature[31:0]);
        if (signature[7:0] !== FAULT_BIT) begin
          $display("ERROR: RA_COLS column 0 is I/O %0d, expected %0d", signature[7:0], FAULT_BIT);
          errors = errors + 1;
        end
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  integer    instance_number;
  reg [63:0] signature;

  initial begin
    idle_inputs;
    fault_on    = 1'b0;
    fault_addr  = FAULT_ADDR;
    fault_bit   = FAULT_BIT;
    fault_value = FAULT_VALUE;
    announce_source;

    reset_and_boot;

    apb_expect(`SMB_REG_ID, ID_VALUE, "ID");
    apb_expect(`SMB_REG_STATUS, 1 << `SMB_ST_REPAIR_READY, "STATUS");

    // two rows per lane
    apb_write(`SMB_REG_TOPO_BASE + 0 * `SMB_REG_TOPO_STRIDE, TOPO_A);
    apb_write(`SMB_REG_TOPO_BASE + 1 * `SMB_REG_TOPO_STRIDE, TOPO_B);
    apb_write(`SMB_REG_TOPO_BASE + 2 * `SMB_REG_TOPO_STRIDE, TOPO_C);
    apb_write(`SMB_REG_TOPO_BASE + 3 * `SMB_REG_TOPO_STRIDE, TOPO_D);

    // groups and instances
    apb_write(`SMB_REG_GROUP_CFG + 4 * MARCH_GROUP, MARCH_CTRL | (PROG_MARCH << 4));
    apb_write(`SMB_REG_GROUP_CFG + 4 * ROM_GROUP, ROM_CTRL | (PROG_ROM << 4));
    for (instance_number = 0; instance_number < NI; instance_number = instance_number + 1) begin
      apb_write(`SMB_REG_INST_CFG + 4 * instance_number,
                1 | ((instance_number < NUM_A + NUM_B + NUM_C ? MARCH_GROUP : ROM_GROUP) << 4) |
                    (WEIGHT << 8));
    end
    apb_write(`SMB_REG_GROUP_ENABLE, (1 << MARCH_GROUP) | (1 << ROM_GROUP));

    // expected ROM signatures
    for (instance_number = 0; instance_number < NUM_D; instance_number = instance_number + 1) begin
      signature = rom_signature(instance_number);
      apb_write(`SMB_REG_ROM_BASE + instance_number * `SMB_MREG_STRIDE + `SMB_MREG_EXP_SIG_LO,
                signature[31:0]);
      apb_write(`SMB_REG_ROM_BASE + instance_number * `SMB_MREG_STRIDE + `SMB_MREG_EXP_SIG_HI,
                signature[63:32]);
    end

    // fault-free run
    $display("run 1: fault-free memories");
    run_march(1'b0);

    // stuck-at run
    $display("run 2: instance %0d word %0d bit %0d stuck at %0d", FAULT_INSTANCE, FAULT_ADDR,
             FAULT_BIT, FAULT_VALUE);
    fault_on = 1'b1;
    run_march(1'b1);

    finish_test;
  end

endmodule
