// ============================================================================
// smb_layout.v : smb_top with its SRAMs on ASAP7 fake macros
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_layout #(
    parameter NUM_CTRL = 1,
    parameter NUM_A    = 4,
    parameter NUM_B    = 4,
    parameter NUM_C    = 0,
    parameter NUM_D    = 0
) (
    // ------------------------------------------------------------------------
    // clocks, resets, APB, JTAG
    // ------------------------------------------------------------------------
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    tck,
    input  wire                    trst_n,
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    input  wire [             2:0] s_apb_pprot,
    output wire                    s_apb_pready,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pslverr,
    input  wire                    tms,
    input  wire                    tdi,
    output wire                    tdo,
    output wire                    tdo_en,

    // ------------------------------------------------------------------------
    // test control, scan, bitmap stream, fuse
    // ------------------------------------------------------------------------
    input  wire [                     NUM_CTRL-1:0] mbist_hold,
    output wire                                     mbist_done,
    output wire                                     mbist_fail,
    output wire                                     mbist_busy,
    output wire [                     NUM_CTRL-1:0] mbist_paused,
    output wire [NUM_A + NUM_B + NUM_C + NUM_D-1:0] mbist_dyn_fail,
    output wire [NUM_A + NUM_B + NUM_C + NUM_D-1:0] mbist_test_active,
    output wire [NUM_A + NUM_B + NUM_C + NUM_D-1:0] mbist_restored,
    output wire                                     repair_ready,
    output wire                                     repair_error,
    input  wire                                     scan_mode,
    input  wire [                              1:0] scan_iso_mode,
    output wire                                     m_bitmap_tvalid,
    input  wire                                     m_bitmap_tready,
    output wire [                `SMB_BITMAP_W-1:0] m_bitmap_tdata,
    output wire                                     m_bitmap_tlast,
    output wire [                              9:0] m_fuse_addr,
    output wire                                     m_fuse_rd,
    input  wire [                             31:0] m_fuse_rdata,
    input  wire                                     m_fuse_rvalid,
    output wire                                     m_fuse_prog,
    output wire [                             31:0] m_fuse_wdata,

    // ------------------------------------------------------------------------
    // fuse link
    // ------------------------------------------------------------------------
    input  wire [`SMB_ROLE_W-1:0] fuse_role,
    input  wire [`SMB_TILE_W-1:0] tile_id,
    input  wire                   s_link_req,
    input  wire [`SMB_LINK_W-1:0] s_link_data,
    output wire                   s_link_ack,
    output wire                   m_link_req,
    output wire [`SMB_LINK_W-1:0] m_link_data,
    input  wire                   m_link_ack,

    // ------------------------------------------------------------------------
    // shape A, functional side and repair
    // ------------------------------------------------------------------------
    input  wire [                                  NUM_A-1:0] s_func_a_ce,
    input  wire [                                  NUM_A-1:0] s_func_a_we,
    input  wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_wmask,
    input  wire [                    NUM_A*`SMB_A_ADDR_W-1:0] s_func_a_addr,
    input  wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_wdata,
    output wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_rdata,
    output wire [                   NUM_A*`SMB_A_MACRO_W-1:0] m_mem_a_wmask,
    output wire [                NUM_A*`SMB_A_SPARE_ROWS-1:0] m_mem_a_rep_row_en,
    output wire [NUM_A*`SMB_A_SPARE_ROWS*`SMB_A_ROW_BITS-1:0] m_mem_a_rep_row,
    output wire [                  NUM_A*`SMB_A_SPARE_IO-1:0] m_mem_a_rep_col_en,
    output wire [  NUM_A*`SMB_A_SPARE_IO*`SMB_A_IO_IDX_W-1:0] m_mem_a_rep_col,
    input  wire [                    NUM_A*`SMB_MARGIN_W-1:0] s_func_a_margin,
    output wire [                    NUM_A*`SMB_MARGIN_W-1:0] m_mem_a_margin,

    // ------------------------------------------------------------------------
    // shape B, functional side and repair
    // ------------------------------------------------------------------------
    input  wire [                                  NUM_B-1:0] s_func_b_ce,
    input  wire [                                  NUM_B-1:0] s_func_b_we,
    input  wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_wmask,
    input  wire [                    NUM_B*`SMB_B_ADDR_W-1:0] s_func_b_addr,
    input  wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_wdata,
    output wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_rdata,
    output wire [                   NUM_B*`SMB_B_MACRO_W-1:0] m_mem_b_wmask,
    output wire [                NUM_B*`SMB_B_SPARE_ROWS-1:0] m_mem_b_rep_row_en,
    output wire [NUM_B*`SMB_B_SPARE_ROWS*`SMB_B_ROW_BITS-1:0] m_mem_b_rep_row,
    output wire [                  NUM_B*`SMB_B_SPARE_IO-1:0] m_mem_b_rep_col_en,
    output wire [  NUM_B*`SMB_B_SPARE_IO*`SMB_B_IO_IDX_W-1:0] m_mem_b_rep_col,
    input  wire [                    NUM_B*`SMB_MARGIN_W-1:0] s_func_b_margin,
    output wire [                    NUM_B*`SMB_MARGIN_W-1:0] m_mem_b_margin
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam AW_A  = `SMB_A_ADDR_W;
  localparam AW_B  = `SMB_B_ADDR_W;
  localparam AW_C  = `SMB_C_ADDR_W;
  localparam AW_D  = `SMB_D_ADDR_W;
  localparam DW_C  = `SMB_C_DATA_W;
  localparam DW_D  = `SMB_D_DATA_W;
  localparam MW_A  = `SMB_A_MACRO_W;
  localparam MW_B  = `SMB_B_MACRO_W;
  localparam MGN_W = `SMB_MARGIN_W;

  localparam PORTS_C = `SMB_SLOTS(NUM_C);
  localparam PORTS_D = `SMB_SLOTS(NUM_D);

  // ==========================================================================
  // Macro buses
  // ==========================================================================
  wire [     NUM_A-1:0] mem_a_ce;
  wire [     NUM_A-1:0] mem_a_we;
  wire [NUM_A*AW_A-1:0] mem_a_addr;
  wire [NUM_A*MW_A-1:0] mem_a_wdata;
  wire [     NUM_A-1:0] mem_a_spare;
  wire [NUM_A*MW_A-1:0] mem_a_rdata;

  wire [     NUM_B-1:0] mem_b_ce;
  wire [     NUM_B-1:0] mem_b_we;
  wire [NUM_B*AW_B-1:0] mem_b_addr;
  wire [NUM_B*MW_B-1:0] mem_b_wdata;
  wire [     NUM_B-1:0] mem_b_spare;
  wire [NUM_B*MW_B-1:0] mem_b_rdata;

  // ==========================================================================
  // MBIST
  // ==========================================================================
  smb_top #(
      .NUM_CTRL(NUM_CTRL),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_top (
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
      .mbist_test_active (mbist_test_active),
      .mbist_restored    (mbist_restored),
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
      .fuse_role         (fuse_role),
      .tile_id           (tile_id),
      .s_link_req        (s_link_req),
      .s_link_data       (s_link_data),
      .s_link_ack        (s_link_ack),
      .m_link_req        (m_link_req),
      .m_link_data       (m_link_data),
      .m_link_ack        (m_link_ack),
      .s_func_a_ce       (s_func_a_ce),
      .s_func_a_we       (s_func_a_we),
      .s_func_a_wmask    (s_func_a_wmask),
      .s_func_a_addr     (s_func_a_addr),
      .s_func_a_wdata    (s_func_a_wdata),
      .s_func_a_rdata    (s_func_a_rdata),
      .m_mem_a_ce        (mem_a_ce),
      .m_mem_a_we        (mem_a_we),
      .m_mem_a_wmask     (m_mem_a_wmask),
      .m_mem_a_addr      (mem_a_addr),
      .m_mem_a_wdata     (mem_a_wdata),
      .m_mem_a_spare     (mem_a_spare),
      .m_mem_a_rdata     (mem_a_rdata),
      .m_mem_a_rep_row_en(m_mem_a_rep_row_en),
      .m_mem_a_rep_row   (m_mem_a_rep_row),
      .m_mem_a_rep_col_en(m_mem_a_rep_col_en),
      .m_mem_a_rep_col   (m_mem_a_rep_col),
      .s_func_a_margin   (s_func_a_margin),
      .m_mem_a_margin    (m_mem_a_margin),
      .s_func_b_ce       (s_func_b_ce),
      .s_func_b_we       (s_func_b_we),
      .s_func_b_wmask    (s_func_b_wmask),
      .s_func_b_addr     (s_func_b_addr),
      .s_func_b_wdata    (s_func_b_wdata),
      .s_func_b_rdata    (s_func_b_rdata),
      .m_mem_b_ce        (mem_b_ce),
      .m_mem_b_we        (mem_b_we),
      .m_mem_b_wmask     (m_mem_b_wmask),
      .m_mem_b_addr      (mem_b_addr),
      .m_mem_b_wdata     (mem_b_wdata),
      .m_mem_b_spare     (mem_b_spare),
      .m_mem_b_rdata     (mem_b_rdata),
      .m_mem_b_rep_row_en(m_mem_b_rep_row_en),
      .m_mem_b_rep_row   (m_mem_b_rep_row),
      .m_mem_b_rep_col_en(m_mem_b_rep_col_en),
      .m_mem_b_rep_col   (m_mem_b_rep_col),
      .s_func_b_margin   (s_func_b_margin),
      .m_mem_b_margin    (m_mem_b_margin),
      .s_func_c_wen      ({PORTS_C{1'b0}}),
      .s_func_c_waddr    ({(PORTS_C * AW_C) {1'b0}}),
      .s_func_c_wmask    ({(PORTS_C * DW_C) {1'b0}}),
      .s_func_c_wdata    ({(PORTS_C * DW_C) {1'b0}}),
      .s_func_c_ren      ({PORTS_C{1'b0}}),
      .s_func_c_raddr    ({(PORTS_C * AW_C) {1'b0}}),
      .s_func_c_rdata    (),
      .m_mem_c_wen       (),
      .m_mem_c_waddr     (),
      .m_mem_c_wmask     (),
      .m_mem_c_wdata     (),
      .m_mem_c_ren       (),
      .m_mem_c_raddr     (),
      .m_mem_c_rdata     ({(PORTS_C * DW_C) {1'b0}}),
      .s_func_c_margin   ({(PORTS_C * MGN_W) {1'b0}}),
      .m_mem_c_margin    (),
      .s_func_d_ce       ({PORTS_D{1'b0}}),
      .s_func_d_addr     ({(PORTS_D * AW_D) {1'b0}}),
      .s_func_d_rdata    (),
      .m_mem_d_ce        (),
      .m_mem_d_addr      (),
      .m_mem_d_rdata     ({(PORTS_D * DW_D) {1'b0}}),
      .s_func_d_margin   ({(PORTS_D * MGN_W) {1'b0}}),
      .m_mem_d_margin    ()
  );

  // ==========================================================================
  // Macros
  // ==========================================================================
  genvar inst;
  generate
    for (inst = 0; inst < NUM_A; inst = inst + 1) begin : g_a
      smb_layout_sram #(
          .ADDR_W    (AW_A),
          .COL_BITS  (`SMB_A_COL_BITS),
          .SPARE_ROWS(`SMB_A_SPARE_ROWS),
          .MACRO_W   (MW_A)
      ) u_sram (
          .clk  (clk),
          .ce   (mem_a_ce[inst]),
          .we   (mem_a_we[inst]),
          .spare(mem_a_spare[inst]),
          .addr (mem_a_addr[inst*AW_A+:AW_A]),
          .wdata(mem_a_wdata[inst*MW_A+:MW_A]),
          .rdata(mem_a_rdata[inst*MW_A+:MW_A])
      );
    end

    for (inst = 0; inst < NUM_B; inst = inst + 1) begin : g_b
      smb_layout_sram #(
          .ADDR_W    (AW_B),
          .COL_BITS  (`SMB_B_COL_BITS),
          .SPARE_ROWS(`SMB_B_SPARE_ROWS),
          .MACRO_W   (MW_B)
      ) u_sram (
          .clk  (clk),
          .ce   (mem_b_ce[inst]),
          .we   (mem_b_we[inst]),
          .spare(mem_b_spare[inst]),
          .addr (mem_b_addr[inst*AW_B+:AW_B]),
          .wdata(mem_b_wdata[inst*MW_B+:MW_B]),
          .rdata(mem_b_rdata[inst*MW_B+:MW_B])
      );
    end
  endgenerate

endmodule
