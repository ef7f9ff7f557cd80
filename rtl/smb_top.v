// ============================================================================
// smb_top.v : Smithers-MBIST tile top level
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_top #(
    parameter NUM_CTRL     = `SMB_NUM_CTRL,
    parameter NUM_A        = `SMB_FULL_NUM_A,
    parameter NUM_B        = `SMB_FULL_NUM_B,
    parameter NUM_C        = `SMB_FULL_NUM_C,
    parameter NUM_D        = `SMB_FULL_NUM_D,
    parameter IDCODE       = `SMB_IDCODE_DEFAULT,
    parameter LINK_LIMIT_W = `SMB_LINK_LIMIT_W_TILE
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
    input  wire [               NUM_CTRL-1:0] mbist_hold,
    output wire                               mbist_done,
    output wire                               mbist_fail,
    output wire                               mbist_busy,
    output wire [               NUM_CTRL-1:0] mbist_paused,
    output wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] mbist_dyn_fail,
    output wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] mbist_test_active,
    output wire [NUM_A+NUM_B+NUM_C+NUM_D-1:0] mbist_restored,
    output wire                               repair_ready,
    output wire                               repair_error,
    input  wire                               scan_mode,
    input  wire [                        1:0] scan_iso_mode,
    output wire                               m_bitmap_tvalid,
    input  wire                               m_bitmap_tready,
    output wire [          `SMB_BITMAP_W-1:0] m_bitmap_tdata,
    output wire                               m_bitmap_tlast,
    output wire [                        9:0] m_fuse_addr,
    output wire                               m_fuse_rd,
    input  wire [                       31:0] m_fuse_rdata,
    input  wire                               m_fuse_rvalid,
    output wire                               m_fuse_prog,
    output wire [                       31:0] m_fuse_wdata,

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
    // shape A, single-port SRAM
    // ------------------------------------------------------------------------
    input  wire [                                  NUM_A-1:0] s_func_a_ce,
    input  wire [                                  NUM_A-1:0] s_func_a_we,
    input  wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_wmask,
    input  wire [                    NUM_A*`SMB_A_ADDR_W-1:0] s_func_a_addr,
    input  wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_wdata,
    output wire [                    NUM_A*`SMB_A_DATA_W-1:0] s_func_a_rdata,
    output wire [                                  NUM_A-1:0] m_mem_a_ce,
    output wire [                                  NUM_A-1:0] m_mem_a_we,
    output wire [                   NUM_A*`SMB_A_MACRO_W-1:0] m_mem_a_wmask,
    output wire [                    NUM_A*`SMB_A_ADDR_W-1:0] m_mem_a_addr,
    output wire [                   NUM_A*`SMB_A_MACRO_W-1:0] m_mem_a_wdata,
    output wire [                                  NUM_A-1:0] m_mem_a_spare,
    input  wire [                   NUM_A*`SMB_A_MACRO_W-1:0] m_mem_a_rdata,
    output wire [                NUM_A*`SMB_A_SPARE_ROWS-1:0] m_mem_a_rep_row_en,
    output wire [NUM_A*`SMB_A_SPARE_ROWS*`SMB_A_ROW_BITS-1:0] m_mem_a_rep_row,
    output wire [                  NUM_A*`SMB_A_SPARE_IO-1:0] m_mem_a_rep_col_en,
    output wire [  NUM_A*`SMB_A_SPARE_IO*`SMB_A_IO_IDX_W-1:0] m_mem_a_rep_col,
    input  wire [                    NUM_A*`SMB_MARGIN_W-1:0] s_func_a_margin,
    output wire [                    NUM_A*`SMB_MARGIN_W-1:0] m_mem_a_margin,

    // ------------------------------------------------------------------------
    // shape B, single-port SRAM
    // ------------------------------------------------------------------------
    input  wire [                                  NUM_B-1:0] s_func_b_ce,
    input  wire [                                  NUM_B-1:0] s_func_b_we,
    input  wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_wmask,
    input  wire [                    NUM_B*`SMB_B_ADDR_W-1:0] s_func_b_addr,
    input  wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_wdata,
    output wire [                    NUM_B*`SMB_B_DATA_W-1:0] s_func_b_rdata,
    output wire [                                  NUM_B-1:0] m_mem_b_ce,
    output wire [                                  NUM_B-1:0] m_mem_b_we,
    output wire [                   NUM_B*`SMB_B_MACRO_W-1:0] m_mem_b_wmask,
    output wire [                    NUM_B*`SMB_B_ADDR_W-1:0] m_mem_b_addr,
    output wire [                   NUM_B*`SMB_B_MACRO_W-1:0] m_mem_b_wdata,
    output wire [                                  NUM_B-1:0] m_mem_b_spare,
    input  wire [                   NUM_B*`SMB_B_MACRO_W-1:0] m_mem_b_rdata,
    output wire [                NUM_B*`SMB_B_SPARE_ROWS-1:0] m_mem_b_rep_row_en,
    output wire [NUM_B*`SMB_B_SPARE_ROWS*`SMB_B_ROW_BITS-1:0] m_mem_b_rep_row,
    output wire [                  NUM_B*`SMB_B_SPARE_IO-1:0] m_mem_b_rep_col_en,
    output wire [  NUM_B*`SMB_B_SPARE_IO*`SMB_B_IO_IDX_W-1:0] m_mem_b_rep_col,
    input  wire [                    NUM_B*`SMB_MARGIN_W-1:0] s_func_b_margin,
    output wire [                    NUM_B*`SMB_MARGIN_W-1:0] m_mem_b_margin,

    // ------------------------------------------------------------------------
    // shape C, register file
    // ------------------------------------------------------------------------
    input  wire [              `SMB_SLOTS(NUM_C)-1:0] s_func_c_wen,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_C_ADDR_W-1:0] s_func_c_waddr,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] s_func_c_wmask,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] s_func_c_wdata,
    input  wire [              `SMB_SLOTS(NUM_C)-1:0] s_func_c_ren,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_C_ADDR_W-1:0] s_func_c_raddr,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] s_func_c_rdata,
    output wire [              `SMB_SLOTS(NUM_C)-1:0] m_mem_c_wen,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_C_ADDR_W-1:0] m_mem_c_waddr,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] m_mem_c_wmask,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] m_mem_c_wdata,
    output wire [              `SMB_SLOTS(NUM_C)-1:0] m_mem_c_ren,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_C_ADDR_W-1:0] m_mem_c_raddr,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] m_mem_c_rdata,
    input  wire [`SMB_SLOTS(NUM_C)*`SMB_MARGIN_W-1:0] s_func_c_margin,
    output wire [`SMB_SLOTS(NUM_C)*`SMB_MARGIN_W-1:0] m_mem_c_margin,

    // ------------------------------------------------------------------------
    // shape D, ROM
    // ------------------------------------------------------------------------
    input  wire [              `SMB_SLOTS(NUM_D)-1:0] s_func_d_ce,
    input  wire [`SMB_SLOTS(NUM_D)*`SMB_D_ADDR_W-1:0] s_func_d_addr,
    output wire [`SMB_SLOTS(NUM_D)*`SMB_D_DATA_W-1:0] s_func_d_rdata,
    output wire [              `SMB_SLOTS(NUM_D)-1:0] m_mem_d_ce,
    output wire [`SMB_SLOTS(NUM_D)*`SMB_D_ADDR_W-1:0] m_mem_d_addr,
    input  wire [`SMB_SLOTS(NUM_D)*`SMB_D_DATA_W-1:0] m_mem_d_rdata,
    input  wire [`SMB_SLOTS(NUM_D)*`SMB_MARGIN_W-1:0] s_func_d_margin,
    output wire [`SMB_SLOTS(NUM_D)*`SMB_MARGIN_W-1:0] m_mem_d_margin
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI     = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam BASE_B = NUM_A;
  localparam BASE_C = NUM_A + NUM_B;
  localparam BASE_D = NUM_A + NUM_B + NUM_C;
  localparam LFSR_W = `SMB_LFSR_W;
  localparam UC_W   = `SMB_UC_W;

  // instance slots of shapes C and D, one when the shape has no instance
  localparam SLOTS_C = `SMB_SLOTS(NUM_C);
  localparam SLOTS_D = `SMB_SLOTS(NUM_D);

  // the controllers build a lane only for the shapes that have instances
  localparam [`SMB_NUM_SHAPES-1:0] LANES = {NUM_D > 0, NUM_C > 0, NUM_B > 0, NUM_A > 0};

  // A group names only a built controller, so the bits of a controller
  // number that address one select its signals.
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  // controller fields of the register file
  localparam BG_COUNT_W = 4;
  localparam BG_SLOT_W  = 4;
  localparam BG_LIST_W  = `SMB_MAX_BG * BG_SLOT_W;
  localparam TOPO_W     = `SMB_TOPO_SCR_COL + 1;
  localparam CST_W      = `SMB_CST_GROUP_HI + 1;

  // lane tags
  localparam BG_IDX_W = `SMB_BG_IDX_W;
  localparam INSTR_W  = `SMB_UC_ADDR_W;
  localparam OP_IDX_W = `SMB_OP_IDX_W;
  localparam STEP_W   = `SMB_STEP_W;

  // margin sweep
  localparam MGN_W   = `SMB_MARGIN_W;
  localparam STEPS   = `SMB_MARGIN_STEPS;
  localparam TABLE_W = `SMB_NUM_SHAPES * `SMB_MARGIN_TABLE_W;
  localparam GAP_W   = `SMB_MGN_GAP_W;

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
  localparam IW_A = `SMB_A_IO_IDX_W;
  localparam IW_B = `SMB_B_IO_IDX_W;

  // check bits of the lane buses of shapes A and B
  localparam CHK_W_A = `SMB_ECC_CHECK_W * `SMB_SLOTS(`SMB_ECC_WORDS(DW_A));
  localparam CHK_W_B = `SMB_ECC_CHECK_W * `SMB_SLOTS(`SMB_ECC_WORDS(DW_B));

  // collar ECC results
  localparam ECC_WORD_W = 32;
  localparam ECC_SYN_W  = `SMB_ECC_MAX_WORDS * `SMB_ECC_CHECK_W;
  localparam ECC_TOL_W  = `SMB_ECC_TOL_COUNT_W;

  // ==========================================================================
  // Configuration limits
  // ==========================================================================
  // A configuration outside the limits instantiates a module that does not
  // exist, whose name states the limit, so elaboration stops there. The
  // limits come from the register fields, the fuse record and the log record.
  localparam CTRL_SLOTS = 1 << `SMB_CTRL_W;
  localparam INST_MAX   = 1 << `SMB_INST_W;
  localparam ROM_MAX    = 1 << (`SMB_BLK_ADDR_W - 2);
  localparam TOPO_ROWS  = (1 << (`SMB_TOPO_ROW_BITS_HI - `SMB_TOPO_ROW_BITS_LO + 1)) - 1;

  generate
    if ((NUM_CTRL < 1) || (NUM_CTRL > CTRL_SLOTS)) begin : g_bad_num_ctrl
      smb_error_num_ctrl_out_of_range u_error ();
    end
    if ((NUM_A < 1) || (NUM_B < 1) || (NUM_C < 0) || (NUM_D < 0) || (NI > INST_MAX) ||
        (NUM_D > ROM_MAX)) begin : g_bad_num_inst
      smb_error_instance_count_out_of_range u_error ();
    end
    if ((RB_A < 1) || (RB_A > `SMB_FREC_ROW_W) || (RB_A > TOPO_ROWS) ||
        (IW_A > `SMB_FREC_COL_W) || ((1 << IW_A) < MW_A) || (MW_A > `SMB_FAIL_VEC_W) ||
        (AW_A > `SMB_ADDR_MAX_W)) begin : g_bad_shape_a
      smb_error_shape_a_geometry_out_of_range u_error ();
    end
    if ((RB_B < 1) || (RB_B > `SMB_FREC_ROW_W) || (RB_B > TOPO_ROWS) ||
        (IW_B > `SMB_FREC_COL_W) || ((1 << IW_B) < MW_B) || (MW_B > `SMB_FAIL_VEC_W) ||
        (AW_B > `SMB_ADDR_MAX_W)) begin : g_bad_shape_b
      smb_error_shape_b_geometry_out_of_range u_error ();
    end
    // The link timer also counts the 17 cycles of the fuse drain.
    if ((LINK_LIMIT_W < 5) || (LINK_LIMIT_W > 24)) begin : g_bad_link_limit
      smb_error_link_limit_out_of_range u_error ();
    end
  endgenerate

  // ==========================================================================
  // Reset
  // ==========================================================================
  wire rst_n_sync;

  smb_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_n_sync)
  );

  // ==========================================================================
  // Repair chain and RA results
  // ==========================================================================
  localparam NAB     = NUM_A + NUM_B;
  localparam FROW_W  = `SMB_FREC_ROW_W;
  localparam FCOL_W  = `SMB_FREC_COL_W;
  localparam PULSE_W = `SMB_FUSE_PULSE_W;
  localparam RETRY_W = `SMB_FUSE_RETRY_W;

  // segment i reads chain bit i+1 and drives bit i, the fuse controller
  // drives the top and reads bit 0
  wire [NAB:0] repair_chain;
  wire         chain_shift;
  wire         chain_capture;
  wire         chain_update;
  wire         ra_clear;

  // RA slice state of shapes A and B, two entries of every kind per instance
  wire [         NAB*2-1:0] ra_state;
  wire [           NAB-1:0] ra_busy;
  wire [         NAB*2-1:0] ra_row_en;
  wire [  NAB*2*FROW_W-1:0] ra_row;
  wire [         NAB*2-1:0] ra_col_en;
  wire [  NAB*2*FCOL_W-1:0] ra_col;
  wire [         NAB*2-1:0] ra_row_bad;
  wire [         NAB*2-1:0] ra_col_bad;
  wire [         NAB*2-1:0] ra_row_used;
  wire [         NAB*2-1:0] ra_col_used;

  // fuse controller status and settings
  wire                         fuse_busy;
  wire                         fuse_image;
  wire                         fuse_prog_done;
  wire                         fuse_verify_err;
  wire                         fuse_link_err;
  wire [      `SMB_PERR_W-1:0] fuse_prog_err;
  wire [`SMB_FUSE_WORDS_W-1:0] fuse_words;
  wire [                  7:0] fuse_records;
  wire [                  7:0] fuse_frames;
  wire [                  2:0] fuse_attempts;
  wire                         fuse_waiting;
  wire                         fuse_locked;
  wire                         fuse_pending;
  wire                         fuse_cmd_clear;
  wire                         fuse_cmd_apply;
  wire                         fuse_cmd_program;
  wire [          PULSE_W-1:0] fuse_cfg_pulse;
  wire [          RETRY_W-1:0] fuse_cfg_retry;
  wire [                 15:0] fuse_cfg_tiles;

  // ==========================================================================
  // TAP and command crossing
  // ==========================================================================
  wire                      tap_reset;
  wire                      tap_access_captured;
  wire                      tap_access_update;
  wire                      tap_access_status;
  wire [`SMB_TAP_REQ_W-1:0] tap_access_request;
  wire [`SMB_TAP_RSP_W-1:0] tap_access_response;

  wire                      tap_cmd_valid;
  wire                      tap_cmd_ready;
  wire                      tap_cmd_write;
  wire [  `SMB_PADDR_W-1:0] tap_cmd_addr;
  wire [              31:0] tap_cmd_wdata;
  wire [               3:0] tap_cmd_wstrb;
  wire                      tap_cmd_rvalid;
  wire [              31:0] tap_cmd_rdata;
  wire                      tap_cmd_rerr;

  smb_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .tck            (tck),
      .trst_n         (trst_n),
      .tms            (tms),
      .tdi            (tdi),
      .tdo            (tdo),
      .tdo_en         (tdo_en),
      .tap_reset      (tap_reset),
      .access_captured(tap_access_captured),
      .access_update  (tap_access_update),
      .access_status  (tap_access_status),
      .access_request (tap_access_request),
      .access_response(tap_access_response)
  );

  smb_tap_cdc u_tap_cdc (
      .tck            (tck),
      .trst_n         (trst_n),
      .tap_reset      (tap_reset),
      .access_captured(tap_access_captured),
      .access_update  (tap_access_update),
      .access_status  (tap_access_status),
      .access_request (tap_access_request),
      .access_response(tap_access_response),
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .m_cmd_valid    (tap_cmd_valid),
      .m_cmd_ready    (tap_cmd_ready),
      .m_cmd_write    (tap_cmd_write),
      .m_cmd_addr     (tap_cmd_addr),
      .m_cmd_wdata    (tap_cmd_wdata),
      .m_cmd_wstrb    (tap_cmd_wstrb),
      .m_cmd_rvalid   (tap_cmd_rvalid),
      .m_cmd_rdata    (tap_cmd_rdata),
      .m_cmd_rerr     (tap_cmd_rerr)
  );

  // ==========================================================================
  // Command path
  // ==========================================================================
  wire                    apb_cmd_valid;
  wire                    apb_cmd_ready;
  wire                    apb_cmd_write;
  wire [`SMB_PADDR_W-1:0] apb_cmd_addr;
  wire [            31:0] apb_cmd_wdata;
  wire [             3:0] apb_cmd_wstrb;
  wire                    apb_cmd_rvalid;
  wire [            31:0] apb_cmd_rdata;
  wire                    apb_cmd_rerr;

  wire                    csr_cmd_valid;
  wire                    csr_cmd_ready;
  wire                    csr_cmd_write;
  wire [`SMB_PADDR_W-1:0] csr_cmd_addr;
  wire [            31:0] csr_cmd_wdata;
  wire [             3:0] csr_cmd_wstrb;
  wire                    csr_cmd_rvalid;
  wire [            31:0] csr_cmd_rdata;
  wire                    csr_cmd_rerr;

  smb_apb_slave u_apb_slave (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .m_cmd_valid  (apb_cmd_valid),
      .m_cmd_ready  (apb_cmd_ready),
      .m_cmd_write  (apb_cmd_write),
      .m_cmd_addr   (apb_cmd_addr),
      .m_cmd_wdata  (apb_cmd_wdata),
      .m_cmd_wstrb  (apb_cmd_wstrb),
      .m_cmd_rvalid (apb_cmd_rvalid),
      .m_cmd_rdata  (apb_cmd_rdata),
      .m_cmd_rerr   (apb_cmd_rerr)
  );

  smb_cmd_arbiter u_cmd_arbiter (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .s_apb_cmd_valid (apb_cmd_valid),
      .s_apb_cmd_ready (apb_cmd_ready),
      .s_apb_cmd_write (apb_cmd_write),
      .s_apb_cmd_addr  (apb_cmd_addr),
      .s_apb_cmd_wdata (apb_cmd_wdata),
      .s_apb_cmd_wstrb (apb_cmd_wstrb),
      .s_apb_cmd_rvalid(apb_cmd_rvalid),
      .s_apb_cmd_rdata (apb_cmd_rdata),
      .s_apb_cmd_rerr  (apb_cmd_rerr),
      .s_tap_cmd_valid (tap_cmd_valid),
      .s_tap_cmd_ready (tap_cmd_ready),
      .s_tap_cmd_write (tap_cmd_write),
      .s_tap_cmd_addr  (tap_cmd_addr),
      .s_tap_cmd_wdata (tap_cmd_wdata),
      .s_tap_cmd_wstrb (tap_cmd_wstrb),
      .s_tap_cmd_rvalid(tap_cmd_rvalid),
      .s_tap_cmd_rdata (tap_cmd_rdata),
      .s_tap_cmd_rerr  (tap_cmd_rerr),
      .m_cmd_valid     (csr_cmd_valid),
      .m_cmd_ready     (csr_cmd_ready),
      .m_cmd_write     (csr_cmd_write),
      .m_cmd_addr      (csr_cmd_addr),
      .m_cmd_wdata     (csr_cmd_wdata),
      .m_cmd_wstrb     (csr_cmd_wstrb),
      .m_cmd_rvalid    (csr_cmd_rvalid),
      .m_cmd_rdata     (csr_cmd_rdata),
      .m_cmd_rerr      (csr_cmd_rerr)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire [              `SMB_BUDGET_W-1:0] cfg_budget;
  wire [            `SMB_NUM_GROUPS-1:0] cfg_group_enable;
  wire [`SMB_NUM_GROUPS*`SMB_CTRL_W-1:0] cfg_group_ctrl;
  wire [`SMB_NUM_GROUPS*`SMB_PROG_W-1:0] cfg_group_prog;
  wire [            `SMB_NUM_GROUPS-1:0] cfg_group_tp;
  wire [            `SMB_NUM_GROUPS-1:0] cfg_group_ecc;
  wire [            `SMB_NUM_GROUPS-1:0] cfg_group_ecc_corr;
  wire [      `SMB_NUM_GROUPS*STEPS-1:0] cfg_group_margin;
  wire [                         NI-1:0] cfg_inst_en;
  wire [            NI*`SMB_GROUP_W-1:0] cfg_inst_group;
  wire [           NI*`SMB_WEIGHT_W-1:0] cfg_inst_weight;
  wire [        NUM_CTRL*BG_COUNT_W-1:0] cfg_bg_count;
  wire [         NUM_CTRL*BG_LIST_W-1:0] cfg_bg_list;
  wire [            NUM_CTRL*LFSR_W-1:0] cfg_lfsr_seed;
  wire [     `SMB_NUM_SHAPES*TOPO_W-1:0] cfg_topo;
  wire [                   NUM_CTRL-1:0] cfg_sw_hold;
  wire [                    TABLE_W-1:0] cfg_margin;
  wire [                      GAP_W-1:0] cfg_margin_gap;

  wire                cmd_invoke;
  wire                cmd_abort;
  wire [NUM_CTRL-1:0] cmd_release;
  wire [NUM_CTRL-1:0] cmd_resume;

  // register blocks of the log, repair, ROM signature and ECC units
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       `SMB_NUM_BLK-1:0] blk_req;
  wire                           blk_write;
  wire [`SMB_ECC_BLK_ADDR_W-1:0] blk_addr;
  wire [                   31:0] blk_wdata;
  wire [                    3:0] blk_wstrb;
  wire                           blk_lock;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       `SMB_NUM_BLK-1:0] blk_err;
  wire [    `SMB_NUM_BLK*32-1:0] blk_rdata;

  // the log, repair and ROM signature blocks take the low word index bits
  wire [    `SMB_BLK_ADDR_W-1:0] blk_word = blk_addr[`SMB_BLK_ADDR_W-1:0];

  wire [                31:0] log_blk_rdata;
  wire [                31:0] rom_blk_rdata;
  wire                        log_blk_err;
  wire                        rom_blk_err;

  assign blk_err[`SMB_BLK_LOG]                   = log_blk_err;
  assign blk_rdata[`SMB_BLK_LOG*32+:32]          = log_blk_rdata;
  assign blk_err[`SMB_BLK_ROM]                   = rom_blk_err;
  assign blk_rdata[`SMB_BLK_ROM*32+:32]          = rom_blk_rdata;

  // ECC counts and capture of the collars of shapes A and B
  wire [NUM_A*ECC_WORD_W-1:0] ecc_count_a;
  wire [NUM_A*ECC_WORD_W-1:0] ecc_capture_a;
  wire [ NUM_A*ECC_SYN_W-1:0] ecc_syndrome_a;
  wire [ NUM_A*ECC_TOL_W-1:0] ecc_tolerated_a;
  wire [NUM_B*ECC_WORD_W-1:0] ecc_count_b;
  wire [NUM_B*ECC_WORD_W-1:0] ecc_capture_b;
  wire [ NUM_B*ECC_SYN_W-1:0] ecc_syndrome_b;
  wire [ NUM_B*ECC_TOL_W-1:0] ecc_tolerated_b;

  // controllers stopped by the log, waiting for RESUME
  wire [NUM_CTRL-1:0] log_stopped;
  wire [NUM_CTRL-1:0] log_hold;
  wire [NUM_CTRL-1:0] paused;
  wire                log_busy;

  // per controller, a member's repair analysis or signature compare works
  wire [        NUM_CTRL-1:0] final_busy;
  wire [        NUM_CTRL-1:0] ra_final_busy;
  wire [        NUM_CTRL-1:0] misr_final_busy;
  wire [SLOTS_D*NUM_CTRL-1:0] rom_final_busy;
  wire [        NUM_CTRL-1:0] lanes_end;
  reg  [        NUM_CTRL-1:0] rom_busy_any;

  always @(*) begin : rom_busy_merge
    integer r;
    rom_busy_any = {NUM_CTRL{1'b0}};
    for (r = 0; r < NUM_D; r = r + 1) begin
      rom_busy_any = rom_busy_any | rom_final_busy[r*NUM_CTRL+:NUM_CTRL];
    end
  end

  assign misr_final_busy = rom_busy_any;
  assign final_busy      = ra_final_busy | misr_final_busy;

  wire [      NUM_CTRL-1:0] ucode_wr_en;
  wire [`SMB_UC_ADDR_W-1:0] ucode_wr_addr;
  wire [          UC_W-1:0] ucode_wr_data;
  wire [      NUM_CTRL-1:0] ucode_rd_en;
  wire [`SMB_UC_ADDR_W-1:0] ucode_rd_addr;
  wire [ NUM_CTRL*UC_W-1:0] ucode_rd_data;

  wire                       run_busy;
  wire                       run_done;
  wire                       run_fail;
  wire                       run_aborted;
  wire                       run_error;
  wire                       invoke_pending;
  wire                       spare_fail_any;
  wire [  `SMB_BUDGET_W-1:0] active_weight;
  wire [`SMB_NUM_GROUPS-1:0] group_done;
  wire [`SMB_NUM_GROUPS-1:0] group_fail;
  wire [`SMB_NUM_GROUPS-1:0] group_error;
  wire [`SMB_NUM_GROUPS-1:0] group_aborted;
  wire [`SMB_NUM_GROUPS-1:0] group_started;

  wire [      NUM_CTRL-1:0] ctrl_busy;
  wire [      NUM_CTRL-1:0] ctrl_done;
  wire [      NUM_CTRL-1:0] ctrl_error;
  wire [      NUM_CTRL-1:0] ctrl_defer;
  wire [      NUM_CTRL-1:0] ctrl_paused;
  wire [NUM_CTRL*CST_W-1:0] ctrl_status;

  wire [NI-1:0] inst_fail;
  wire [NI-1:0] inst_spare_fail;
  wire [NI-1:0] inst_dyn_fail;

  // step-fail bits, and the collars that own their margin pins
  wire [NI*STEPS-1:0] inst_step_fail;
  wire [      NI-1:0] inst_mgn_busy;
  reg  [NUM_CTRL-1:0] ctrl_mgn_busy;

  smb_csr #(
      .NUM_CTRL(NUM_CTRL),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .s_cmd_valid       (csr_cmd_valid),
      .s_cmd_ready       (csr_cmd_ready),
      .s_cmd_write       (csr_cmd_write),
      .s_cmd_addr        (csr_cmd_addr),
      .s_cmd_wdata       (csr_cmd_wdata),
      .s_cmd_wstrb       (csr_cmd_wstrb),
      .s_cmd_rvalid      (csr_cmd_rvalid),
      .s_cmd_rdata       (csr_cmd_rdata),
      .s_cmd_rerr        (csr_cmd_rerr),
      .run_lock          (run_busy),
      .cfg_budget        (cfg_budget),
      .cfg_group_enable  (cfg_group_enable),
      .cfg_group_ctrl    (cfg_group_ctrl),
      .cfg_group_prog    (cfg_group_prog),
      .cfg_group_tp      (cfg_group_tp),
      .cfg_group_ecc     (cfg_group_ecc),
      .cfg_group_ecc_corr(cfg_group_ecc_corr),
      .cfg_group_margin  (cfg_group_margin),
      .cfg_inst_en       (cfg_inst_en),
      .cfg_inst_group    (cfg_inst_group),
      .cfg_inst_weight   (cfg_inst_weight),
      .cfg_bg_count      (cfg_bg_count),
      .cfg_bg_list       (cfg_bg_list),
      .cfg_lfsr_seed     (cfg_lfsr_seed),
      .cfg_topo          (cfg_topo),
      .cfg_sw_hold       (cfg_sw_hold),
      .cfg_margin        (cfg_margin),
      .cfg_margin_gap    (cfg_margin_gap),
      .cmd_invoke        (cmd_invoke),
      .cmd_abort         (cmd_abort),
      .cmd_release       (cmd_release),
      .cmd_resume        (cmd_resume),
      .blk_req           (blk_req),
      .blk_write         (blk_write),
      .blk_addr          (blk_addr),
      .blk_wdata         (blk_wdata),
      .blk_wstrb         (blk_wstrb),
      .blk_lock          (blk_lock),
      .blk_err           (blk_err),
      .blk_rdata         (blk_rdata),
      .ucode_wr_en       (ucode_wr_en),
      .ucode_wr_addr     (ucode_wr_addr),
      .ucode_wr_data     (ucode_wr_data),
      .ucode_rd_en       (ucode_rd_en),
      .ucode_rd_addr     (ucode_rd_addr),
      .ucode_rd_data     (ucode_rd_data),
      .st_busy           (run_busy),
      .st_done           (run_done),
      .st_fail           (run_fail),
      .st_aborted        (run_aborted),
      .st_error          (run_error),
      .st_invoke_pending (invoke_pending),
      .st_repair_ready   (repair_ready),
      .st_repair_error   (repair_error),
      .st_spare_fail     (spare_fail_any),
      .st_paused         (paused),
      .st_waiting        (ctrl_paused),
      .st_stopped        (log_stopped),
      .st_ctrl_busy      (ctrl_busy),
      .st_active_weight  (active_weight),
      .st_group_done     (group_done),
      .st_group_fail     (group_fail),
      .st_group_error    (group_error),
      .st_group_aborted  (group_aborted),
      .st_group_started  (group_started),
      .st_inst_fail      (inst_fail),
      .st_inst_spare_fail(inst_spare_fail),
      .st_ctrl_status    (ctrl_status),
      .st_margin_fail    (inst_step_fail)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  wire [                NUM_CTRL-1:0] ctl_start;
  wire [   NUM_CTRL*`SMB_GROUP_W-1:0] ctl_group;
  wire [    NUM_CTRL*`SMB_PROG_W-1:0] ctl_prog;
  wire [                NUM_CTRL-1:0] ctl_tp;
  wire [                NUM_CTRL-1:0] ctl_ecc;
  wire [                NUM_CTRL-1:0] ctl_ecc_corr;
  wire [          NUM_CTRL*STEPS-1:0] ctl_margin;
  wire [NUM_CTRL*`SMB_NUM_SHAPES-1:0] ctl_lane_en;
  wire                                ctl_abort;
  wire [                      NI-1:0] inst_test_active;
  wire [                      NI-1:0] inst_test_sel;
  wire [          NI*`SMB_CTRL_W-1:0] inst_ctrl_sel;
  wire [                      NI-1:0] inst_restored;
  wire                                clear_fail;

  smb_scheduler #(
      .NUM_CTRL(NUM_CTRL),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_scheduler (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .cfg_budget      (cfg_budget),
      .cfg_group_enable(cfg_group_enable),
      .cfg_group_ctrl  (cfg_group_ctrl),
      .cfg_group_prog  (cfg_group_prog),
      .cfg_group_tp    (cfg_group_tp),
      .cfg_group_ecc   (cfg_group_ecc),
      .cfg_group_ecc_corr(cfg_group_ecc_corr),
      .cfg_group_margin(cfg_group_margin),
      .cfg_inst_en     (cfg_inst_en),
      .cfg_inst_group  (cfg_inst_group),
      .cfg_inst_weight (cfg_inst_weight),
      .cmd_invoke      (cmd_invoke),
      .cmd_abort       (cmd_abort),
      .repair_ready    (repair_ready),
      .inst_fail       (inst_fail),
      .inst_spare_fail (inst_spare_fail),
      .log_busy        (log_busy),
      .mgn_busy        (|inst_mgn_busy),
      .ctl_start       (ctl_start),
      .ctl_group       (ctl_group),
      .ctl_prog        (ctl_prog),
      .ctl_tp          (ctl_tp),
      .ctl_ecc         (ctl_ecc),
      .ctl_ecc_corr    (ctl_ecc_corr),
      .ctl_margin      (ctl_margin),
      .ctl_lane_en     (ctl_lane_en),
      .ctl_abort       (ctl_abort),
      .ctl_busy        (ctrl_busy),
      .ctl_done        (ctrl_done),
      .ctl_error       (ctrl_error),
      .ctl_defer       (ctrl_defer),
      .inst_test_active(inst_test_active),
      .inst_test_sel   (inst_test_sel),
      .inst_ctrl_sel   (inst_ctrl_sel),
      .inst_restored   (inst_restored),
      .clear_fail      (clear_fail),
      .run_busy        (run_busy),
      .run_done        (run_done),
      .run_fail        (run_fail),
      .run_aborted     (run_aborted),
      .run_error       (run_error),
      .invoke_pending  (invoke_pending),
      .spare_fail_any  (spare_fail_any),
      .active_weight   (active_weight),
      .group_done      (group_done),
      .group_fail      (group_fail),
      .group_error     (group_error),
      .group_aborted   (group_aborted),
      .group_started   (group_started)
  );

  // Only the collars take inst_test_sel. The RA slices, the ROM signature
  // registers and the log follow inst_test_active, which starts with the
  // group's start pulse.

  // ctl_abort is raised in the cycle after the scheduler has dropped the
  // selection, so the RA slices take the selection of the cycle before.
  reg  [NI-1:0] abort_sel_reg;
  wire [NI-1:0] inst_abort;

  always @(posedge clk) begin
    if (!rst_n_sync) begin
      abort_sel_reg <= {NI{1'b0}};
    end else begin
      abort_sel_reg <= inst_test_active;
    end
  end

  assign inst_abort = {NI{ctl_abort}} & abort_sel_reg;

  // The log sees the members only up to the abort, so a deferred transparent
  // lane that keeps test_active is never held by a credit or a stop.
  reg           log_abort_reg;
  wire [NI-1:0] log_test_sel;

  always @(posedge clk) begin
    if (!rst_n_sync) begin
      log_abort_reg <= 1'b0;
    end else begin
      log_abort_reg <= (log_abort_reg | ctl_abort) & ~cmd_invoke;
    end
  end

  assign log_test_sel = inst_test_active & ~{NI{ctl_abort | log_abort_reg}};

  // STATUS.PAUSED and mbist_paused also show controllers stopped by the log
  assign paused         = ctrl_paused | log_stopped;

  assign mbist_done     = run_done;
  assign mbist_fail     = run_fail;
  assign mbist_busy     = run_busy;
  assign mbist_paused   = paused;
  assign mbist_dyn_fail = inst_dyn_fail;

  // A collar of a sweep keeps dropping functional requests until its exit
  // gap ends, which after an abort is later than the scheduler's select.
  assign mbist_test_active = inst_test_active | inst_mgn_busy;
  assign mbist_restored    = inst_restored;

  // ==========================================================================
  // Controllers
  // ==========================================================================
  // lane buses, controller c in slot c
  wire [       NUM_CTRL-1:0] lane_a_valid;
  wire [       NUM_CTRL-1:0] lane_a_we;
  wire [       NUM_CTRL-1:0] lane_a_spare;
  wire [  NUM_CTRL*AW_A-1:0] lane_a_addr;
  wire [       NUM_CTRL-1:0] lane_a_lfsr_sel;
  wire [       NUM_CTRL-1:0] lane_a_x_even;
  wire [       NUM_CTRL-1:0] lane_a_x_odd;
  wire [NUM_CTRL*LFSR_W-1:0] lane_a_lfsr;
  wire [       NUM_CTRL-1:0] lane_a_tp;
  wire [       NUM_CTRL-1:0] lane_a_sig_load;
  wire [       NUM_CTRL-1:0] lane_a_sig_check;
  wire [       NUM_CTRL-1:0] lane_a_ecc;
  wire [       NUM_CTRL-1:0] lane_a_ecc_corr;
  wire [NUM_CTRL*CHK_W_A-1:0] lane_a_chk;
  wire [       NUM_CTRL-1:0] lane_a_mgn_set;
  wire [       NUM_CTRL-1:0] lane_a_mgn_exit;
  wire [       NUM_CTRL-1:0] lane_a_mgn_end;
  wire [ NUM_CTRL*MGN_W-1:0] lane_a_mgn_value;
  wire [NUM_CTRL*STEP_W-1:0] lane_a_mgn_step;

  wire [       NUM_CTRL-1:0] lane_b_valid;
  wire [       NUM_CTRL-1:0] lane_b_we;
  wire [       NUM_CTRL-1:0] lane_b_spare;
  wire [  NUM_CTRL*AW_B-1:0] lane_b_addr;
  wire [       NUM_CTRL-1:0] lane_b_lfsr_sel;
  wire [       NUM_CTRL-1:0] lane_b_x_even;
  wire [       NUM_CTRL-1:0] lane_b_x_odd;
  wire [NUM_CTRL*LFSR_W-1:0] lane_b_lfsr;
  wire [       NUM_CTRL-1:0] lane_b_tp;
  wire [       NUM_CTRL-1:0] lane_b_sig_load;
  wire [       NUM_CTRL-1:0] lane_b_sig_check;
  wire [       NUM_CTRL-1:0] lane_b_ecc;
  wire [       NUM_CTRL-1:0] lane_b_ecc_corr;
  wire [NUM_CTRL*CHK_W_B-1:0] lane_b_chk;
  wire [       NUM_CTRL-1:0] lane_b_mgn_set;
  wire [       NUM_CTRL-1:0] lane_b_mgn_exit;
  wire [       NUM_CTRL-1:0] lane_b_mgn_end;
  wire [ NUM_CTRL*MGN_W-1:0] lane_b_mgn_value;
  wire [NUM_CTRL*STEP_W-1:0] lane_b_mgn_step;

  wire [       NUM_CTRL-1:0] lane_c_valid;
  wire [       NUM_CTRL-1:0] lane_c_we;
  wire [       NUM_CTRL-1:0] lane_c_spare;
  wire [  NUM_CTRL*AW_C-1:0] lane_c_addr;
  wire [       NUM_CTRL-1:0] lane_c_lfsr_sel;
  wire [       NUM_CTRL-1:0] lane_c_x_even;
  wire [       NUM_CTRL-1:0] lane_c_x_odd;
  wire [NUM_CTRL*LFSR_W-1:0] lane_c_lfsr;
  wire [       NUM_CTRL-1:0] lane_c_rd_en;
  wire [  NUM_CTRL*AW_C-1:0] lane_c_rd_addr;
  wire [       NUM_CTRL-1:0] lane_c_rd_x_even;
  wire [       NUM_CTRL-1:0] lane_c_rd_x_odd;
  wire [       NUM_CTRL-1:0] lane_c_tp;
  wire [       NUM_CTRL-1:0] lane_c_sig_load;
  wire [       NUM_CTRL-1:0] lane_c_sig_check;
  wire [       NUM_CTRL-1:0] lane_c_mgn_set;
  wire [       NUM_CTRL-1:0] lane_c_mgn_exit;
  wire [       NUM_CTRL-1:0] lane_c_mgn_end;
  wire [ NUM_CTRL*MGN_W-1:0] lane_c_mgn_value;
  wire [NUM_CTRL*STEP_W-1:0] lane_c_mgn_step;

  wire [       NUM_CTRL-1:0] lane_d_valid;
  wire [       NUM_CTRL-1:0] lane_d_we;
  wire [  NUM_CTRL*AW_D-1:0] lane_d_addr;
  wire [       NUM_CTRL-1:0] lane_d_mgn_set;
  wire [       NUM_CTRL-1:0] lane_d_mgn_exit;
  wire [       NUM_CTRL-1:0] lane_d_mgn_end;
  wire [ NUM_CTRL*MGN_W-1:0] lane_d_mgn_value;
  wire [NUM_CTRL*STEP_W-1:0] lane_d_mgn_step;

  wire [  NUM_CTRL*STEP_W-1:0] tag_a_step;
  wire [  NUM_CTRL*STEP_W-1:0] tag_b_step;
  wire [  NUM_CTRL*STEP_W-1:0] tag_c_step;
  wire [         NUM_CTRL-1:0] tag_a_pass;
  wire [NUM_CTRL*BG_IDX_W-1:0] tag_a_bg;
  wire [ NUM_CTRL*INSTR_W-1:0] tag_a_instr;
  wire [NUM_CTRL*OP_IDX_W-1:0] tag_a_op;
  wire [    NUM_CTRL*AW_A-1:0] tag_a_addr;
  wire [         NUM_CTRL-1:0] tag_b_pass;
  wire [NUM_CTRL*BG_IDX_W-1:0] tag_b_bg;
  wire [ NUM_CTRL*INSTR_W-1:0] tag_b_instr;
  wire [NUM_CTRL*OP_IDX_W-1:0] tag_b_op;
  wire [    NUM_CTRL*AW_B-1:0] tag_b_addr;
  wire [         NUM_CTRL-1:0] tag_c_pass;
  wire [NUM_CTRL*BG_IDX_W-1:0] tag_c_bg;
  wire [ NUM_CTRL*INSTR_W-1:0] tag_c_instr;
  wire [NUM_CTRL*OP_IDX_W-1:0] tag_c_op;
  wire [    NUM_CTRL*AW_C-1:0] tag_c_addr;

  // The ROM collar reads only valid, we and addr, and a ROM record carries
  // the fixed signature tag. The log takes a fail from the comparator pulse,
  // so the tag valid flags and the frozen flags only feed the checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       NUM_CTRL-1:0] lane_d_spare;
  wire [       NUM_CTRL-1:0] lane_d_lfsr_sel;
  wire [       NUM_CTRL-1:0] lane_d_x_even;
  wire [       NUM_CTRL-1:0] lane_d_x_odd;
  wire [NUM_CTRL*LFSR_W-1:0] lane_d_lfsr;

  wire [NUM_CTRL-1:0] ctrl_frozen;

  wire [         NUM_CTRL-1:0] tag_a_valid;
  wire [         NUM_CTRL-1:0] tag_b_valid;
  wire [         NUM_CTRL-1:0] tag_c_valid;
  wire [         NUM_CTRL-1:0] tag_d_valid;
  wire [  NUM_CTRL*STEP_W-1:0] tag_d_step;
  wire [         NUM_CTRL-1:0] tag_d_pass;
  wire [NUM_CTRL*BG_IDX_W-1:0] tag_d_bg;
  wire [ NUM_CTRL*INSTR_W-1:0] tag_d_instr;
  wire [NUM_CTRL*OP_IDX_W-1:0] tag_d_op;
  wire [    NUM_CTRL*AW_D-1:0] tag_d_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar c;
  generate
    for (c = 0; c < NUM_CTRL; c = c + 1) begin : g_ctrl
      smb_controller #(
          .CTRL_ID(c),
          .LANES  (LANES)
      ) u_controller (
          .clk              (clk),
          .rst_n            (rst_n_sync),
          .start            (ctl_start[c]),
          .start_group      (ctl_group[c*`SMB_GROUP_W+:`SMB_GROUP_W]),
          .start_prog       (ctl_prog[c*`SMB_PROG_W+:`SMB_PROG_W]),
          .start_tp         (ctl_tp[c]),
          .start_ecc        (ctl_ecc[c]),
          .start_ecc_corr   (ctl_ecc_corr[c]),
          .start_margin     (ctl_margin[c*STEPS+:STEPS]),
          .start_lane_en    (ctl_lane_en[c*`SMB_NUM_SHAPES+:`SMB_NUM_SHAPES]),
          .abort            (ctl_abort),
          .hold_pin         (mbist_hold[c]),
          .sw_hold          (cfg_sw_hold[c]),
          .log_hold         (log_hold[c]),
          .cmd_release      (cmd_release[c]),
          .final_busy       (final_busy[c]),
          .mgn_busy         (ctrl_mgn_busy[c]),
          .cfg_bg_count     (cfg_bg_count[c*BG_COUNT_W+:BG_COUNT_W]),
          .cfg_bg_list      (cfg_bg_list[c*BG_LIST_W+:BG_LIST_W]),
          .cfg_lfsr_seed    (cfg_lfsr_seed[c*LFSR_W+:LFSR_W]),
          .cfg_topo         (cfg_topo),
          .cfg_margin       (cfg_margin),
          .cfg_margin_gap   (cfg_margin_gap),
          .ucode_wr_en      (ucode_wr_en[c]),
          .ucode_wr_addr    (ucode_wr_addr),
          .ucode_wr_data    (ucode_wr_data),
          .ucode_rd_en      (ucode_rd_en[c]),
          .ucode_rd_addr    (ucode_rd_addr),
          .ucode_rd_data    (ucode_rd_data[c*UC_W+:UC_W]),
          .busy             (ctrl_busy[c]),
          .done             (ctrl_done[c]),
          .error            (ctrl_error[c]),
          .defer            (ctrl_defer[c]),
          .lanes_end        (lanes_end[c]),
          .paused           (ctrl_paused[c]),
          .frozen           (ctrl_frozen[c]),
          .status           (ctrl_status[c*CST_W+:CST_W]),
          .m_lane_a_valid   (lane_a_valid[c]),
          .m_lane_a_we      (lane_a_we[c]),
          .m_lane_a_spare   (lane_a_spare[c]),
          .m_lane_a_addr    (lane_a_addr[c*AW_A+:AW_A]),
          .m_lane_a_lfsr_sel(lane_a_lfsr_sel[c]),
          .m_lane_a_x_even  (lane_a_x_even[c]),
          .m_lane_a_x_odd   (lane_a_x_odd[c]),
          .m_lane_a_lfsr    (lane_a_lfsr[c*LFSR_W+:LFSR_W]),
          .m_lane_a_tp       (lane_a_tp[c]),
          .m_lane_a_sig_load (lane_a_sig_load[c]),
          .m_lane_a_sig_check(lane_a_sig_check[c]),
          .m_lane_a_ecc    (lane_a_ecc[c]),
          .m_lane_a_ecc_corr(lane_a_ecc_corr[c]),
          .m_lane_a_chk    (lane_a_chk[c*CHK_W_A+:CHK_W_A]),
          .m_lane_a_mgn_set  (lane_a_mgn_set[c]),
          .m_lane_a_mgn_exit (lane_a_mgn_exit[c]),
          .m_lane_a_mgn_end  (lane_a_mgn_end[c]),
          .m_lane_a_mgn_value(lane_a_mgn_value[c*MGN_W+:MGN_W]),
          .m_lane_a_mgn_step (lane_a_mgn_step[c*STEP_W+:STEP_W]),
          .m_lane_b_valid   (lane_b_valid[c]),
          .m_lane_b_we      (lane_b_we[c]),
          .m_lane_b_spare   (lane_b_spare[c]),
          .m_lane_b_addr    (lane_b_addr[c*AW_B+:AW_B]),
          .m_lane_b_lfsr_sel(lane_b_lfsr_sel[c]),
          .m_lane_b_x_even  (lane_b_x_even[c]),
          .m_lane_b_x_odd   (lane_b_x_odd[c]),
          .m_lane_b_lfsr    (lane_b_lfsr[c*LFSR_W+:LFSR_W]),
          .m_lane_b_tp       (lane_b_tp[c]),
          .m_lane_b_sig_load (lane_b_sig_load[c]),
          .m_lane_b_sig_check(lane_b_sig_check[c]),
          .m_lane_b_ecc    (lane_b_ecc[c]),
          .m_lane_b_ecc_corr(lane_b_ecc_corr[c]),
          .m_lane_b_chk    (lane_b_chk[c*CHK_W_B+:CHK_W_B]),
          .m_lane_b_mgn_set  (lane_b_mgn_set[c]),
          .m_lane_b_mgn_exit (lane_b_mgn_exit[c]),
          .m_lane_b_mgn_end  (lane_b_mgn_end[c]),
          .m_lane_b_mgn_value(lane_b_mgn_value[c*MGN_W+:MGN_W]),
          .m_lane_b_mgn_step (lane_b_mgn_step[c*STEP_W+:STEP_W]),
          .m_lane_c_valid   (lane_c_valid[c]),
          .m_lane_c_we      (lane_c_we[c]),
          .m_lane_c_spare   (lane_c_spare[c]),
          .m_lane_c_addr    (lane_c_addr[c*AW_C+:AW_C]),
          .m_lane_c_lfsr_sel(lane_c_lfsr_sel[c]),
          .m_lane_c_x_even  (lane_c_x_even[c]),
          .m_lane_c_x_odd   (lane_c_x_odd[c]),
          .m_lane_c_lfsr    (lane_c_lfsr[c*LFSR_W+:LFSR_W]),
          .m_lane_c_rd_en    (lane_c_rd_en[c]),
          .m_lane_c_rd_addr  (lane_c_rd_addr[c*AW_C+:AW_C]),
          .m_lane_c_rd_x_even(lane_c_rd_x_even[c]),
          .m_lane_c_rd_x_odd (lane_c_rd_x_odd[c]),
          .m_lane_c_tp       (lane_c_tp[c]),
          .m_lane_c_sig_load (lane_c_sig_load[c]),
          .m_lane_c_sig_check(lane_c_sig_check[c]),
          .m_lane_c_mgn_set  (lane_c_mgn_set[c]),
          .m_lane_c_mgn_exit (lane_c_mgn_exit[c]),
          .m_lane_c_mgn_end  (lane_c_mgn_end[c]),
          .m_lane_c_mgn_value(lane_c_mgn_value[c*MGN_W+:MGN_W]),
          .m_lane_c_mgn_step (lane_c_mgn_step[c*STEP_W+:STEP_W]),
          .m_lane_d_valid   (lane_d_valid[c]),
          .m_lane_d_we      (lane_d_we[c]),
          .m_lane_d_spare   (lane_d_spare[c]),
          .m_lane_d_addr    (lane_d_addr[c*AW_D+:AW_D]),
          .m_lane_d_lfsr_sel(lane_d_lfsr_sel[c]),
          .m_lane_d_x_even  (lane_d_x_even[c]),
          .m_lane_d_x_odd   (lane_d_x_odd[c]),
          .m_lane_d_lfsr    (lane_d_lfsr[c*LFSR_W+:LFSR_W]),
          .m_lane_d_mgn_set  (lane_d_mgn_set[c]),
          .m_lane_d_mgn_exit (lane_d_mgn_exit[c]),
          .m_lane_d_mgn_end  (lane_d_mgn_end[c]),
          .m_lane_d_mgn_value(lane_d_mgn_value[c*MGN_W+:MGN_W]),
          .m_lane_d_mgn_step (lane_d_mgn_step[c*STEP_W+:STEP_W]),
          .m_tag_a_valid    (tag_a_valid[c]),
          .m_tag_a_step     (tag_a_step[c*STEP_W+:STEP_W]),
          .m_tag_a_pass     (tag_a_pass[c]),
          .m_tag_a_bg       (tag_a_bg[c*BG_IDX_W+:BG_IDX_W]),
          .m_tag_a_instr    (tag_a_instr[c*INSTR_W+:INSTR_W]),
          .m_tag_a_op       (tag_a_op[c*OP_IDX_W+:OP_IDX_W]),
          .m_tag_a_addr     (tag_a_addr[c*AW_A+:AW_A]),
          .m_tag_b_valid    (tag_b_valid[c]),
          .m_tag_b_step     (tag_b_step[c*STEP_W+:STEP_W]),
          .m_tag_b_pass     (tag_b_pass[c]),
          .m_tag_b_bg       (tag_b_bg[c*BG_IDX_W+:BG_IDX_W]),
          .m_tag_b_instr    (tag_b_instr[c*INSTR_W+:INSTR_W]),
          .m_tag_b_op       (tag_b_op[c*OP_IDX_W+:OP_IDX_W]),
          .m_tag_b_addr     (tag_b_addr[c*AW_B+:AW_B]),
          .m_tag_c_valid    (tag_c_valid[c]),
          .m_tag_c_step     (tag_c_step[c*STEP_W+:STEP_W]),
          .m_tag_c_pass     (tag_c_pass[c]),
          .m_tag_c_bg       (tag_c_bg[c*BG_IDX_W+:BG_IDX_W]),
          .m_tag_c_instr    (tag_c_instr[c*INSTR_W+:INSTR_W]),
          .m_tag_c_op       (tag_c_op[c*OP_IDX_W+:OP_IDX_W]),
          .m_tag_c_addr     (tag_c_addr[c*AW_C+:AW_C]),
          .m_tag_d_valid    (tag_d_valid[c]),
          .m_tag_d_step     (tag_d_step[c*STEP_W+:STEP_W]),
          .m_tag_d_pass     (tag_d_pass[c]),
          .m_tag_d_bg       (tag_d_bg[c*BG_IDX_W+:BG_IDX_W]),
          .m_tag_d_instr    (tag_d_instr[c*INSTR_W+:INSTR_W]),
          .m_tag_d_op       (tag_d_op[c*OP_IDX_W+:OP_IDX_W]),
          .m_tag_d_addr     (tag_d_addr[c*AW_D+:AW_D])
      );
    end
  endgenerate

  // ==========================================================================
  // Collars
  // ==========================================================================
  // compare differences and ROM signature differences for the fail tree
  wire [  NUM_A*MW_A-1:0] fail_vec_a;
  wire [  NUM_B*MW_B-1:0] fail_vec_b;
  wire [SLOTS_C*DW_C-1:0] fail_vec_c;
  wire [SLOTS_D*DW_D-1:0] fail_vec_d;

  // step of the last signature compare of each ROM
  wire [SLOTS_D*STEP_W-1:0] rom_sig_step;

  genvar i;
  generate
    // shape A
    for (i = 0; i < NUM_A; i = i + 1) begin : g_collar_a
      wire            fail_valid;
      wire            fail_pass;
      wire [AW_A-1:0] fail_addr;

      wire                 repair_load;
      wire [     SR_A-1:0] repair_row_en;
      wire [SR_A*RB_A-1:0] repair_row;
      wire [     SC_A-1:0] repair_col_en;
      wire [SC_A*IW_A-1:0] repair_col;

      smb_collar_sram #(
          .NUM_CTRL  (NUM_CTRL),
          .DATA_W    (DW_A),
          .SPARE_IO  (SC_A),
          .SPARE_ROWS(SR_A),
          .ADDR_W    (AW_A),
          .ROW_BITS  (RB_A),
          .COL_BITS  (`SMB_A_COL_BITS),
          .IO_IDX_W  (IW_A),
          .MACRO_W   (MW_A)
      ) u_collar (
          .clk              (clk),
          .rst_n            (rst_n_sync),
          .test_sel         (inst_test_sel[i]),
          .ctrl_sel         (inst_ctrl_sel[i*`SMB_CTRL_W+:`SMB_CTRL_W]),
          .repair_ready     (repair_ready),
          .scan_mode        (scan_mode),
          .scan_iso_mode    (scan_iso_mode),
          .clear_fail       (clear_fail),
          .s_lane_valid     (lane_a_valid),
          .s_lane_we        (lane_a_we),
          .s_lane_spare     (lane_a_spare),
          .s_lane_addr      (lane_a_addr),
          .s_lane_lfsr_sel  (lane_a_lfsr_sel),
          .s_lane_x_even    (lane_a_x_even),
          .s_lane_x_odd     (lane_a_x_odd),
          .s_lane_lfsr      (lane_a_lfsr),
          .s_lane_tp        (lane_a_tp),
          .s_lane_sig_load  (lane_a_sig_load),
          .s_lane_sig_check (lane_a_sig_check),
          .s_lane_ecc       (lane_a_ecc),
          .s_lane_ecc_corr  (lane_a_ecc_corr),
          .s_lane_chk       (lane_a_chk),
          .s_lane_mgn_set   (lane_a_mgn_set),
          .s_lane_mgn_exit  (lane_a_mgn_exit),
          .s_lane_mgn_end   (lane_a_mgn_end),
          .s_lane_mgn_value (lane_a_mgn_value),
          .s_lane_mgn_step  (lane_a_mgn_step),
          .cfg_margin_gap   (cfg_margin_gap),
          .ra_clear         (fuse_cmd_clear),
          .s_func_ce        (s_func_a_ce[i]),
          .s_func_we        (s_func_a_we[i]),
          .s_func_wmask     (s_func_a_wmask[i*DW_A+:DW_A]),
          .s_func_addr      (s_func_a_addr[i*AW_A+:AW_A]),
          .s_func_wdata     (s_func_a_wdata[i*DW_A+:DW_A]),
          .s_func_rdata     (s_func_a_rdata[i*DW_A+:DW_A]),
          .s_func_margin    (s_func_a_margin[i*MGN_W+:MGN_W]),
          .m_mem_ce         (m_mem_a_ce[i]),
          .m_mem_we         (m_mem_a_we[i]),
          .m_mem_wmask      (m_mem_a_wmask[i*MW_A+:MW_A]),
          .m_mem_addr       (m_mem_a_addr[i*AW_A+:AW_A]),
          .m_mem_wdata      (m_mem_a_wdata[i*MW_A+:MW_A]),
          .m_mem_spare      (m_mem_a_spare[i]),
          .m_mem_rdata      (m_mem_a_rdata[i*MW_A+:MW_A]),
          .m_mem_rep_row_en (m_mem_a_rep_row_en[i*SR_A+:SR_A]),
          .m_mem_rep_row    (m_mem_a_rep_row[i*SR_A*RB_A+:SR_A*RB_A]),
          .m_mem_rep_col_en (m_mem_a_rep_col_en[i*SC_A+:SC_A]),
          .m_mem_rep_col    (m_mem_a_rep_col[i*SC_A*IW_A+:SC_A*IW_A]),
          .m_mem_margin     (m_mem_a_margin[i*MGN_W+:MGN_W]),
          .mgn_busy         (inst_mgn_busy[i]),
          .repair_load      (repair_load),
          .repair_row_en_in (repair_row_en),
          .repair_row_in    (repair_row),
          .repair_col_en_in (repair_col_en),
          .repair_col_in    (repair_col),
          .fail_sticky      (inst_fail[i]),
          .spare_fail_sticky(inst_spare_fail[i]),
          .dyn_fail         (inst_dyn_fail[i]),
          .fail_valid       (fail_valid),
          .fail_vec         (fail_vec_a[i*MW_A+:MW_A]),
          .fail_pass        (fail_pass),
          .fail_addr        (fail_addr),
          .ecc_count        (ecc_count_a[i*ECC_WORD_W+:ECC_WORD_W]),
          .ecc_capture      (ecc_capture_a[i*ECC_WORD_W+:ECC_WORD_W]),
          .ecc_syndrome     (ecc_syndrome_a[i*ECC_SYN_W+:ECC_SYN_W]),
          .ecc_tolerated    (ecc_tolerated_a[i*ECC_TOL_W+:ECC_TOL_W])
      );

      // redundancy analysis
      wire [SR_A-1:0] rep_row_en = m_mem_a_rep_row_en[i*SR_A+:SR_A];
      wire [SC_A-1:0] rep_col_en = m_mem_a_rep_col_en[i*SC_A+:SC_A];

      wire                 ra_busy_inst;
      wire [          1:0] ra_state_inst;
      wire [     SR_A-1:0] ra_row_en_inst;
      wire [SR_A*RB_A-1:0] ra_row_inst;
      wire [     SC_A-1:0] ra_col_en_inst;
      wire [SC_A*IW_A-1:0] ra_col_inst;
      wire [     SR_A-1:0] ra_row_bad_inst;
      wire [     SC_A-1:0] ra_col_bad_inst;

      wire [SLOT_W-1:0] owner = inst_ctrl_sel[i*`SMB_CTRL_W+:SLOT_W];

      smb_ra_slice #(
          .DATA_W    (DW_A),
          .SPARE_IO  (SC_A),
          .SPARE_ROWS(SR_A),
          .ADDR_W    (AW_A),
          .ROW_BITS  (RB_A),
          .COL_BITS  (`SMB_A_COL_BITS),
          .IO_IDX_W  (IW_A),
          .MACRO_W   (MW_A),
          .CELLS     (`SMB_A_RA_CELLS)
      ) u_ra_slice (
          .clk          (clk),
          .rst_n        (rst_n_sync),
          .clear        (ra_clear),
          .group_end    (lanes_end[owner] & inst_test_active[i]),
          .abort        (inst_abort[i]),
          .rep_row_en   (rep_row_en),
          .rep_row      (m_mem_a_rep_row[i*SR_A*RB_A+:SR_A*RB_A]),
          .rep_col_en   (rep_col_en),
          .rep_col      (m_mem_a_rep_col[i*SC_A*IW_A+:SC_A*IW_A]),
          .fail_valid   (fail_valid),
          .fail_vec     (fail_vec_a[i*MW_A+:MW_A]),
          .fail_pass    (fail_pass),
          .fail_addr    (fail_addr),
          .busy         (ra_busy_inst),
          .result_state (ra_state_inst),
          .result_row_en(ra_row_en_inst),
          .result_row   (ra_row_inst),
          .result_col_en(ra_col_en_inst),
          .result_col   (ra_col_inst),
          .row_bad      (ra_row_bad_inst),
          .col_bad      (ra_col_bad_inst)
      );

      // repair chain
      smb_repair_seg #(
          .SPARE_ROWS(SR_A),
          .ROW_BITS  (RB_A),
          .SPARE_IO  (SC_A),
          .IO_IDX_W  (IW_A)
      ) u_repair_seg (
          .clk             (clk),
          .rst_n           (rst_n_sync),
          .shift           (chain_shift),
          .capture         (chain_capture),
          .update          (chain_update),
          .scan_in         (repair_chain[i+1]),
          .scan_out        (repair_chain[i]),
          .result_row_en   (ra_row_en_inst),
          .result_row      (ra_row_inst),
          .result_col_en   (ra_col_en_inst),
          .result_col      (ra_col_inst),
          .repair_load     (repair_load),
          .repair_row_en_in(repair_row_en),
          .repair_row_in   (repair_row),
          .repair_col_en_in(repair_col_en),
          .repair_col_in   (repair_col)
      );

      // register block view, entries widened to the fuse record fields
      assign ra_state[2*i+:2]             = ra_state_inst;
      assign ra_busy[i]                   = ra_busy_inst;
      assign ra_row_en[2*i+:2]            = ra_row_en_inst;
      assign ra_row[2*FROW_W*i+:2*FROW_W] = {
        {(FROW_W - RB_A) {1'b0}},
        ra_row_inst[RB_A+:RB_A],
        {(FROW_W - RB_A) {1'b0}},
        ra_row_inst[0+:RB_A]
      };
      assign ra_col_en[2*i+:2]            = ra_col_en_inst;
      assign ra_col[2*FCOL_W*i+:2*FCOL_W] = {
        {(FCOL_W - IW_A) {1'b0}},
        ra_col_inst[IW_A+:IW_A],
        {(FCOL_W - IW_A) {1'b0}},
        ra_col_inst[0+:IW_A]
      };
      assign ra_row_bad[2*i+:2]           = ra_row_bad_inst;
      assign ra_col_bad[2*i+:2]           = ra_col_bad_inst;
      assign ra_row_used[2*i+:2]          = rep_row_en;
      assign ra_col_used[2*i+:2]          = rep_col_en;
    end

    // shape B
    for (i = 0; i < NUM_B; i = i + 1) begin : g_collar_b
      wire            fail_valid;
      wire            fail_pass;
      wire [AW_B-1:0] fail_addr;

      wire                 repair_load;
      wire [     SR_B-1:0] repair_row_en;
      wire [SR_B*RB_B-1:0] repair_row;
      wire [     SC_B-1:0] repair_col_en;
      wire [SC_B*IW_B-1:0] repair_col;

      smb_collar_sram #(
          .NUM_CTRL  (NUM_CTRL),
          .DATA_W    (DW_B),
          .SPARE_IO  (SC_B),
          .SPARE_ROWS(SR_B),
          .ADDR_W    (AW_B),
          .ROW_BITS  (RB_B),
          .COL_BITS  (`SMB_B_COL_BITS),
          .IO_IDX_W  (IW_B),
          .MACRO_W   (MW_B)
      ) u_collar (
          .clk              (clk),
          .rst_n            (rst_n_sync),
          .test_sel         (inst_test_sel[BASE_B+i]),
          .ctrl_sel         (inst_ctrl_sel[(BASE_B+i)*`SMB_CTRL_W+:`SMB_CTRL_W]),
          .repair_ready     (repair_ready),
          .scan_mode        (scan_mode),
          .scan_iso_mode    (scan_iso_mode),
          .clear_fail       (clear_fail),
          .s_lane_valid     (lane_b_valid),
          .s_lane_we        (lane_b_we),
          .s_lane_spare     (lane_b_spare),
          .s_lane_addr      (lane_b_addr),
          .s_lane_lfsr_sel  (lane_b_lfsr_sel),
          .s_lane_x_even    (lane_b_x_even),
          .s_lane_x_odd     (lane_b_x_odd),
          .s_lane_lfsr      (lane_b_lfsr),
          .s_lane_tp        (lane_b_tp),
          .s_lane_sig_load  (lane_b_sig_load),
          .s_lane_sig_check (lane_b_sig_check),
          .s_lane_ecc       (lane_b_ecc),
          .s_lane_ecc_corr  (lane_b_ecc_corr),
          .s_lane_chk       (lane_b_chk),
          .s_lane_mgn_set   (lane_b_mgn_set),
          .s_lane_mgn_exit  (lane_b_mgn_exit),
          .s_lane_mgn_end   (lane_b_mgn_end),
          .s_lane_mgn_value (lane_b_mgn_value),
          .s_lane_mgn_step  (lane_b_mgn_step),
          .cfg_margin_gap   (cfg_margin_gap),
          .ra_clear         (fuse_cmd_clear),
          .s_func_ce        (s_func_b_ce[i]),
          .s_func_we        (s_func_b_we[i]),
          .s_func_wmask     (s_func_b_wmask[i*DW_B+:DW_B]),
          .s_func_addr      (s_func_b_addr[i*AW_B+:AW_B]),
          .s_func_wdata     (s_func_b_wdata[i*DW_B+:DW_B]),
          .s_func_rdata     (s_func_b_rdata[i*DW_B+:DW_B]),
          .s_func_margin    (s_func_b_margin[i*MGN_W+:MGN_W]),
          .m_mem_ce         (m_mem_b_ce[i]),
          .m_mem_we         (m_mem_b_we[i]),
          .m_mem_wmask      (m_mem_b_wmask[i*MW_B+:MW_B]),
          .m_mem_addr       (m_mem_b_addr[i*AW_B+:AW_B]),
          .m_mem_wdata      (m_mem_b_wdata[i*MW_B+:MW_B]),
          .m_mem_spare      (m_mem_b_spare[i]),
          .m_mem_rdata      (m_mem_b_rdata[i*MW_B+:MW_B]),
          .m_mem_rep_row_en (m_mem_b_rep_row_en[i*SR_B+:SR_B]),
          .m_mem_rep_row    (m_mem_b_rep_row[i*SR_B*RB_B+:SR_B*RB_B]),
          .m_mem_rep_col_en (m_mem_b_rep_col_en[i*SC_B+:SC_B]),
          .m_mem_rep_col    (m_mem_b_rep_col[i*SC_B*IW_B+:SC_B*IW_B]),
          .m_mem_margin     (m_mem_b_margin[i*MGN_W+:MGN_W]),
          .mgn_busy         (inst_mgn_busy[BASE_B+i]),
          .repair_load      (repair_load),
          .repair_row_en_in (repair_row_en),
          .repair_row_in    (repair_row),
          .repair_col_en_in (repair_col_en),
          .repair_col_in    (repair_col),
          .fail_sticky      (inst_fail[BASE_B+i]),
          .spare_fail_sticky(inst_spare_fail[BASE_B+i]),
          .dyn_fail         (inst_dyn_fail[BASE_B+i]),
          .fail_valid       (fail_valid),
          .fail_vec         (fail_vec_b[i*MW_B+:MW_B]),
          .fail_pass        (fail_pass),
          .fail_addr        (fail_addr),
          .ecc_count        (ecc_count_b[i*ECC_WORD_W+:ECC_WORD_W]),
          .ecc_capture      (ecc_capture_b[i*ECC_WORD_W+:ECC_WORD_W]),
          .ecc_syndrome     (ecc_syndrome_b[i*ECC_SYN_W+:ECC_SYN_W]),
          .ecc_tolerated    (ecc_tolerated_b[i*ECC_TOL_W+:ECC_TOL_W])
      );

      // redundancy analysis
      wire [SR_B-1:0] rep_row_en = m_mem_b_rep_row_en[i*SR_B+:SR_B];
      wire [SC_B-1:0] rep_col_en = m_mem_b_rep_col_en[i*SC_B+:SC_B];

      wire                 ra_busy_inst;
      wire [          1:0] ra_state_inst;
      wire [     SR_B-1:0] ra_row_en_inst;
      wire [SR_B*RB_B-1:0] ra_row_inst;
      wire [     SC_B-1:0] ra_col_en_inst;
      wire [SC_B*IW_B-1:0] ra_col_inst;
      wire [     SR_B-1:0] ra_row_bad_inst;
      wire [     SC_B-1:0] ra_col_bad_inst;

      wire [SLOT_W-1:0] owner = inst_ctrl_sel[(BASE_B+i)*`SMB_CTRL_W+:SLOT_W];

      smb_ra_slice #(
          .DATA_W    (DW_B),
          .SPARE_IO  (SC_B),
          .SPARE_ROWS(SR_B),
          .ADDR_W    (AW_B),
          .ROW_BITS  (RB_B),
          .COL_BITS  (`SMB_B_COL_BITS),
          .IO_IDX_W  (IW_B),
          .MACRO_W   (MW_B),
          .CELLS     (`SMB_B_RA_CELLS)
      ) u_ra_slice (
          .clk          (clk),
          .rst_n        (rst_n_sync),
          .clear        (ra_clear),
          .group_end    (lanes_end[owner] & inst_test_active[(BASE_B+i)]),
          .abort        (inst_abort[BASE_B+i]),
          .rep_row_en   (rep_row_en),
          .rep_row      (m_mem_b_rep_row[i*SR_B*RB_B+:SR_B*RB_B]),
          .rep_col_en   (rep_col_en),
          .rep_col      (m_mem_b_rep_col[i*SC_B*IW_B+:SC_B*IW_B]),
          .fail_valid   (fail_valid),
          .fail_vec     (fail_vec_b[i*MW_B+:MW_B]),
          .fail_pass    (fail_pass),
          .fail_addr    (fail_addr),
          .busy         (ra_busy_inst),
          .result_state (ra_state_inst),
          .result_row_en(ra_row_en_inst),
          .result_row   (ra_row_inst),
          .result_col_en(ra_col_en_inst),
          .result_col   (ra_col_inst),
          .row_bad      (ra_row_bad_inst),
          .col_bad      (ra_col_bad_inst)
      );

      // repair chain
      smb_repair_seg #(
          .SPARE_ROWS(SR_B),
          .ROW_BITS  (RB_B),
          .SPARE_IO  (SC_B),
          .IO_IDX_W  (IW_B)
      ) u_repair_seg (
          .clk             (clk),
          .rst_n           (rst_n_sync),
          .shift           (chain_shift),
          .capture         (chain_capture),
          .update          (chain_update),
          .scan_in         (repair_chain[(BASE_B+i)+1]),
          .scan_out        (repair_chain[(BASE_B+i)]),
          .result_row_en   (ra_row_en_inst),
          .result_row      (ra_row_inst),
          .result_col_en   (ra_col_en_inst),
          .result_col      (ra_col_inst),
          .repair_load     (repair_load),
          .repair_row_en_in(repair_row_en),
          .repair_row_in   (repair_row),
          .repair_col_en_in(repair_col_en),
          .repair_col_in   (repair_col)
      );

      // register block view, entries widened to the fuse record fields
      assign ra_state[2*(BASE_B+i)+:2]             = ra_state_inst;
      assign ra_busy[BASE_B+i]                     = ra_busy_inst;
      assign ra_row_en[2*(BASE_B+i)+:2]            = {1'b0, ra_row_en_inst};
      assign ra_row[2*FROW_W*(BASE_B+i)+:2*FROW_W] = {
        {(2 * FROW_W - RB_B) {1'b0}}, ra_row_inst
      };
      assign ra_col_en[2*(BASE_B+i)+:2]            = ra_col_en_inst;
      assign ra_col[2*FCOL_W*(BASE_B+i)+:2*FCOL_W] = {
        {(FCOL_W - IW_B) {1'b0}},
        ra_col_inst[IW_B+:IW_B],
        {(FCOL_W - IW_B) {1'b0}},
        ra_col_inst[0+:IW_B]
      };
      assign ra_row_bad[2*(BASE_B+i)+:2]           = {1'b0, ra_row_bad_inst};
      assign ra_col_bad[2*(BASE_B+i)+:2]           = ra_col_bad_inst;
      assign ra_row_used[2*(BASE_B+i)+:2]          = {1'b0, rep_row_en};
      assign ra_col_used[2*(BASE_B+i)+:2]          = rep_col_en;
    end

    // shape C
    for (i = 0; i < NUM_C; i = i + 1) begin : g_collar_c
      // the log takes its tag from the lane, not from the comparator
      /* verilator lint_off UNUSEDSIGNAL */
      wire            fail_valid;
      wire [AW_C-1:0] fail_addr;
      /* verilator lint_on UNUSEDSIGNAL */

      smb_collar_rf #(
          .NUM_CTRL(NUM_CTRL),
          .DATA_W  (DW_C),
          .ADDR_W  (AW_C)
      ) u_collar (
          .clk            (clk),
          .rst_n          (rst_n_sync),
          .test_sel       (inst_test_sel[BASE_C+i]),
          .ctrl_sel       (inst_ctrl_sel[(BASE_C+i)*`SMB_CTRL_W+:`SMB_CTRL_W]),
          .repair_ready   (repair_ready),
          .scan_mode      (scan_mode),
          .scan_iso_mode  (scan_iso_mode),
          .clear_fail     (clear_fail),
          .s_lane_valid   (lane_c_valid),
          .s_lane_we      (lane_c_we),
          .s_lane_spare   (lane_c_spare),
          .s_lane_addr    (lane_c_addr),
          .s_lane_lfsr_sel(lane_c_lfsr_sel),
          .s_lane_x_even  (lane_c_x_even),
          .s_lane_x_odd   (lane_c_x_odd),
          .s_lane_lfsr    (lane_c_lfsr),
          .s_lane_rd_en   (lane_c_rd_en),
          .s_lane_rd_addr (lane_c_rd_addr),
          .s_lane_rd_x_even(lane_c_rd_x_even),
          .s_lane_rd_x_odd(lane_c_rd_x_odd),
          .s_lane_tp      (lane_c_tp),
          .s_lane_sig_load(lane_c_sig_load),
          .s_lane_sig_check(lane_c_sig_check),
          .s_lane_mgn_set (lane_c_mgn_set),
          .s_lane_mgn_exit(lane_c_mgn_exit),
          .s_lane_mgn_end (lane_c_mgn_end),
          .s_lane_mgn_value(lane_c_mgn_value),
          .s_lane_mgn_step(lane_c_mgn_step),
          .cfg_margin_gap (cfg_margin_gap),
          .s_func_wen     (s_func_c_wen[i]),
          .s_func_waddr   (s_func_c_waddr[i*AW_C+:AW_C]),
          .s_func_wmask   (s_func_c_wmask[i*DW_C+:DW_C]),
          .s_func_wdata   (s_func_c_wdata[i*DW_C+:DW_C]),
          .s_func_ren     (s_func_c_ren[i]),
          .s_func_raddr   (s_func_c_raddr[i*AW_C+:AW_C]),
          .s_func_rdata   (s_func_c_rdata[i*DW_C+:DW_C]),
          .s_func_margin  (s_func_c_margin[i*MGN_W+:MGN_W]),
          .m_mem_wen      (m_mem_c_wen[i]),
          .m_mem_waddr    (m_mem_c_waddr[i*AW_C+:AW_C]),
          .m_mem_wmask    (m_mem_c_wmask[i*DW_C+:DW_C]),
          .m_mem_wdata    (m_mem_c_wdata[i*DW_C+:DW_C]),
          .m_mem_ren      (m_mem_c_ren[i]),
          .m_mem_raddr    (m_mem_c_raddr[i*AW_C+:AW_C]),
          .m_mem_rdata    (m_mem_c_rdata[i*DW_C+:DW_C]),
          .m_mem_margin   (m_mem_c_margin[i*MGN_W+:MGN_W]),
          .mgn_busy       (inst_mgn_busy[BASE_C+i]),
          .fail_sticky    (inst_fail[BASE_C+i]),
          .dyn_fail       (inst_dyn_fail[BASE_C+i]),
          .fail_valid     (fail_valid),
          .fail_vec       (fail_vec_c[i*DW_C+:DW_C]),
          .fail_addr      (fail_addr)
      );

      assign inst_spare_fail[BASE_C+i] = 1'b0;
    end

    // The ports of a shape without instances keep one slot. Its outputs are
    // driven to zero and its inputs are not read.
    if (NUM_C == 0) begin : g_no_shape_c
      assign s_func_c_rdata = {DW_C{1'b0}};
      assign m_mem_c_wen    = 1'b0;
      assign m_mem_c_waddr  = {AW_C{1'b0}};
      assign m_mem_c_wmask  = {DW_C{1'b0}};
      assign m_mem_c_wdata  = {DW_C{1'b0}};
      assign m_mem_c_ren    = 1'b0;
      assign m_mem_c_raddr  = {AW_C{1'b0}};
      assign m_mem_c_margin = {MGN_W{1'b0}};
      assign fail_vec_c     = {DW_C{1'b0}};
    end

    // shape D, checked by a signature register per ROM
    if (NUM_D > 0) begin : g_shape_d
      // expected and last signatures of the ROMs
      wire [NUM_D*`SMB_MISR_W-1:0] rom_exp_sig;
      wire [NUM_D*`SMB_MISR_W-1:0] rom_sig;

      smb_rom_sig_regs #(
          .NUM_D(NUM_D)
      ) u_rom_sig_regs (
          .clk      (clk),
          .rst_n    (rst_n_sync),
          .blk_req  (blk_req[`SMB_BLK_ROM]),
          .blk_write(blk_write),
          .blk_addr (blk_word),
          .blk_wdata(blk_wdata),
          .blk_wstrb(blk_wstrb),
          .blk_lock (blk_lock),
          .blk_err  (rom_blk_err),
          .blk_rdata(rom_blk_rdata),
          .exp_sig  (rom_exp_sig),
          .sig      (rom_sig)
      );

      for (i = 0; i < NUM_D; i = i + 1) begin : g_collar_d
        wire              test_rd_valid;
        wire [  DW_D-1:0] test_rdata;
        wire              misr_step_end;
        wire [STEP_W-1:0] misr_step;

        // the group of the ROM runs a sweep
        wire [SLOT_W-1:0] owner = inst_ctrl_sel[(BASE_D+i)*`SMB_CTRL_W+:SLOT_W];
        wire              sweep = |ctl_margin[owner*STEPS+:STEPS];

        smb_collar_rom #(
            .NUM_CTRL(NUM_CTRL),
            .DATA_W  (DW_D),
            .ADDR_W  (AW_D)
        ) u_collar (
            .clk             (clk),
            .rst_n           (rst_n_sync),
            .test_sel        (inst_test_sel[BASE_D+i]),
            .ctrl_sel        (inst_ctrl_sel[(BASE_D+i)*`SMB_CTRL_W+:`SMB_CTRL_W]),
            .repair_ready    (repair_ready),
            .scan_mode       (scan_mode),
            .s_lane_valid    (lane_d_valid),
            .s_lane_we       (lane_d_we),
            .s_lane_addr     (lane_d_addr),
            .s_lane_mgn_set  (lane_d_mgn_set),
            .s_lane_mgn_exit (lane_d_mgn_exit),
            .s_lane_mgn_end  (lane_d_mgn_end),
            .s_lane_mgn_value(lane_d_mgn_value),
            .s_lane_mgn_step (lane_d_mgn_step),
            .cfg_margin_gap  (cfg_margin_gap),
            .s_func_ce       (s_func_d_ce[i]),
            .s_func_addr     (s_func_d_addr[i*AW_D+:AW_D]),
            .s_func_rdata    (s_func_d_rdata[i*DW_D+:DW_D]),
            .s_func_margin   (s_func_d_margin[i*MGN_W+:MGN_W]),
            .m_mem_ce        (m_mem_d_ce[i]),
            .m_mem_addr      (m_mem_d_addr[i*AW_D+:AW_D]),
            .m_mem_rdata     (m_mem_d_rdata[i*DW_D+:DW_D]),
            .m_mem_margin    (m_mem_d_margin[i*MGN_W+:MGN_W]),
            .mgn_busy        (inst_mgn_busy[BASE_D+i]),
            .test_rd_valid   (test_rd_valid),
            .test_rdata      (test_rdata),
            .misr_step_end   (misr_step_end),
            .misr_step       (misr_step)
        );

        smb_rom_misr #(
            .NUM_CTRL(NUM_CTRL)
        ) u_misr (
            .clk        (clk),
            .rst_n      (rst_n_sync),
            .test_sel   (inst_test_active[BASE_D+i]),
            .ctrl_sel   (inst_ctrl_sel[(BASE_D+i)*`SMB_CTRL_W+:`SMB_CTRL_W]),
            .lanes_end  (lanes_end),
            .abort      (ctl_abort),
            .clear_fail (clear_fail),
            .rd_valid   (test_rd_valid),
            .rd_data    (test_rdata),
            .step_end   (misr_step_end),
            .step       (misr_step),
            .sweep      (sweep),
            .exp_sig    (rom_exp_sig[i*`SMB_MISR_W+:`SMB_MISR_W]),
            .sig        (rom_sig[i*`SMB_MISR_W+:`SMB_MISR_W]),
            .sig_step   (rom_sig_step[i*STEP_W+:STEP_W]),
            .dyn_fail   (inst_dyn_fail[BASE_D+i]),
            .fail_sticky(inst_fail[BASE_D+i]),
            .fail_vec   (fail_vec_d[i*DW_D+:DW_D]),
            .final_busy (rom_final_busy[i*NUM_CTRL+:NUM_CTRL])
        );

        assign inst_spare_fail[BASE_D+i] = 1'b0;
      end
    end else begin : g_no_shape_d
      // the ROM signature block has no register and refuses every access
      assign rom_blk_err    = 1'b1;
      assign rom_blk_rdata  = 32'd0;
      assign s_func_d_rdata = {DW_D{1'b0}};
      assign m_mem_d_ce     = 1'b0;
      assign m_mem_d_addr   = {AW_D{1'b0}};
      assign m_mem_d_margin = {MGN_W{1'b0}};
      assign rom_sig_step   = {STEP_W{1'b0}};
      assign fail_vec_d     = {DW_D{1'b0}};
      assign rom_final_busy = {NUM_CTRL{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Diagnostic log
  // ==========================================================================
  smb_diag_log #(
      .NUM_CTRL(NUM_CTRL),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_diag_log (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .blk_req        (blk_req[`SMB_BLK_LOG]),
      .blk_write      (blk_write),
      .blk_addr       (blk_word),
      .blk_wdata      (blk_wdata),
      .blk_wstrb      (blk_wstrb),
      .blk_lock       (blk_lock),
      .blk_err        (log_blk_err),
      .blk_rdata      (log_blk_rdata),
      .run_invoke     (cmd_invoke),
      .run_abort      (ctl_abort),
      .cmd_resume     (cmd_resume),
      .inst_test_sel  (log_test_sel),
      .inst_ctrl_sel  (inst_ctrl_sel),
      .lane_rd        ({
        lane_d_valid & ~lane_d_we,
        (lane_c_valid & (~lane_c_we | lane_c_rd_en)) | lane_c_sig_check,
        (lane_b_valid & ~lane_b_we) | lane_b_sig_check,
        (lane_a_valid & ~lane_a_we) | lane_a_sig_check
      }),
      .inst_dyn_fail  (inst_dyn_fail),
      .fail_vec_a     (fail_vec_a),
      .fail_vec_b     (fail_vec_b),
      .fail_vec_c     (fail_vec_c),
      .fail_vec_d     (fail_vec_d),
      .tag_a_step     (tag_a_step),
      .tag_a_pass     (tag_a_pass),
      .tag_a_bg       (tag_a_bg),
      .tag_a_instr    (tag_a_instr),
      .tag_a_op       (tag_a_op),
      .tag_a_addr     (tag_a_addr),
      .tag_b_step     (tag_b_step),
      .tag_b_pass     (tag_b_pass),
      .tag_b_bg       (tag_b_bg),
      .tag_b_instr    (tag_b_instr),
      .tag_b_op       (tag_b_op),
      .tag_b_addr     (tag_b_addr),
      .tag_c_step     (tag_c_step),
      .tag_c_pass     (tag_c_pass),
      .tag_c_bg       (tag_c_bg),
      .tag_c_instr    (tag_c_instr),
      .tag_c_op       (tag_c_op),
      .tag_c_addr     (tag_c_addr),
      .sig_step       (rom_sig_step),
      .log_hold       (log_hold),
      .log_stopped    (log_stopped),
      .log_busy       (log_busy),
      .m_bitmap_tvalid(m_bitmap_tvalid),
      .m_bitmap_tready(m_bitmap_tready),
      .m_bitmap_tdata (m_bitmap_tdata),
      .m_bitmap_tlast (m_bitmap_tlast)
  );

  // ==========================================================================
  // Redundancy analysis completion
  // ==========================================================================
  // Done of controller c waits for the busy slices of its group
  reg [NUM_CTRL-1:0] ra_busy_ctrl;

  always @(*) begin : ra_completion
    integer k;
    integer n;
    for (n = 0; n < NUM_CTRL; n = n + 1) begin
      ra_busy_ctrl[n] = 1'b0;
      for (k = 0; k < NAB; k = k + 1) begin
        if (inst_ctrl_sel[k*`SMB_CTRL_W+:`SMB_CTRL_W] == n[`SMB_CTRL_W-1:0]) begin
          ra_busy_ctrl[n] = ra_busy_ctrl[n] | (inst_test_active[k] & ra_busy[k]);
        end
      end
    end
  end

  assign ra_final_busy = ra_busy_ctrl;

  // ==========================================================================
  // Margin sweep
  // ==========================================================================
  // Done of controller c waits while a collar that names it owns its margin
  // pins, which covers the exit gap of every member.
  always @(*) begin : margin_completion
    integer k;
    integer n;
    for (n = 0; n < NUM_CTRL; n = n + 1) begin
      ctrl_mgn_busy[n] = 1'b0;
      for (k = 0; k < NI; k = k + 1) begin
        if (inst_ctrl_sel[k*`SMB_CTRL_W+:`SMB_CTRL_W] == n[`SMB_CTRL_W-1:0]) begin
          ctrl_mgn_busy[n] = ctrl_mgn_busy[n] | inst_mgn_busy[k];
        end
      end
    end
  end

  smb_margin_fail #(
      .NUM_CTRL(NUM_CTRL),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_margin_fail (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .clear        (cmd_invoke),
      .inst_dyn_fail(inst_dyn_fail),
      .inst_ctrl_sel(inst_ctrl_sel),
      .tag_a_step   (tag_a_step),
      .tag_b_step   (tag_b_step),
      .tag_c_step   (tag_c_step),
      .sig_step     (rom_sig_step),
      .step_fail    (inst_step_fail)
  );

  // ==========================================================================
  // Fuse link
  // ==========================================================================
  wire                   link_rx_valid;
  wire [`SMB_LINK_W-1:0] link_rx_word;
  wire                   link_rx_take;
  wire                   link_rx_forward;
  wire                   link_tx_valid;
  wire [`SMB_LINK_W-1:0] link_tx_word;
  wire                   link_tx_ready;

  wire role_primary   = (fuse_role == `SMB_ROLE_PRIMARY);
  wire role_secondary = (fuse_role == `SMB_ROLE_SECONDARY);

  smb_fuse_link u_fuse_link (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .rst_n_pin  (rst_n),
      .bypass_en  (role_secondary),
      .link_en    (role_primary | role_secondary),
      .s_link_req (s_link_req),
      .s_link_data(s_link_data),
      .s_link_ack (s_link_ack),
      .m_link_req (m_link_req),
      .m_link_data(m_link_data),
      .m_link_ack (m_link_ack),
      .rx_valid   (link_rx_valid),
      .rx_word    (link_rx_word),
      .rx_take    (link_rx_take),
      .rx_forward (link_rx_forward),
      .tx_valid   (link_tx_valid),
      .tx_word    (link_tx_word),
      .tx_ready   (link_tx_ready)
  );

  // ==========================================================================
  // Fuse controller and repair register block
  // ==========================================================================
  smb_fuse_ctrl #(
      .NUM_A       (NUM_A),
      .NUM_B       (NUM_B),
      .LINK_LIMIT_W(LINK_LIMIT_W)
  ) u_fuse_ctrl (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .fuse_role    (fuse_role),
      .tile_id      (tile_id),
      .cmd_clear    (fuse_cmd_clear),
      .cmd_apply    (fuse_cmd_apply),
      .cmd_program  (fuse_cmd_program),
      .cfg_pulse    (fuse_cfg_pulse),
      .cfg_retry    (fuse_cfg_retry),
      .cfg_tiles    (fuse_cfg_tiles),
      .run_active   (run_busy),
      .ra_allocating(|ra_busy),
      .chain_shift  (chain_shift),
      .chain_capture(chain_capture),
      .chain_update (chain_update),
      .chain_in     (repair_chain[NAB]),
      .chain_out    (repair_chain[0]),
      .ra_clear     (ra_clear),
      .busy         (fuse_busy),
      .image        (fuse_image),
      .prog_done    (fuse_prog_done),
      .verify_err   (fuse_verify_err),
      .link_err     (fuse_link_err),
      .prog_err     (fuse_prog_err),
      .words        (fuse_words),
      .records      (fuse_records),
      .frames       (fuse_frames),
      .attempts     (fuse_attempts),
      .waiting      (fuse_waiting),
      .locked       (fuse_locked),
      .pending      (fuse_pending),
      .repair_ready (repair_ready),
      .repair_error (repair_error),
      .m_fuse_addr  (m_fuse_addr),
      .m_fuse_rd    (m_fuse_rd),
      .m_fuse_rdata (m_fuse_rdata),
      .m_fuse_rvalid(m_fuse_rvalid),
      .m_fuse_prog  (m_fuse_prog),
      .m_fuse_wdata (m_fuse_wdata),
      .rx_valid     (link_rx_valid),
      .rx_word      (link_rx_word),
      .rx_take      (link_rx_take),
      .rx_forward   (link_rx_forward),
      .tx_valid     (link_tx_valid),
      .tx_word      (link_tx_word),
      .tx_ready     (link_tx_ready)
  );

  smb_repair_regs #(
      .NUM_A(NUM_A),
      .NUM_B(NUM_B)
  ) u_repair_regs (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .blk_req        (blk_req[`SMB_BLK_REPAIR]),
      .blk_write      (blk_write),
      .blk_addr       (blk_word),
      .blk_wdata      (blk_wdata),
      .blk_wstrb      (blk_wstrb),
      .blk_lock       (blk_lock),
      .blk_err        (blk_err[`SMB_BLK_REPAIR]),
      .blk_rdata      (blk_rdata[`SMB_BLK_REPAIR*32+:32]),
      .ra_state       (ra_state),
      .ra_busy        (ra_busy),
      .ra_row_en      (ra_row_en),
      .ra_row         (ra_row),
      .ra_col_en      (ra_col_en),
      .ra_col         (ra_col),
      .ra_row_bad     (ra_row_bad),
      .ra_col_bad     (ra_col_bad),
      .rep_row_en     (ra_row_used),
      .rep_col_en     (ra_col_used),
      .fuse_role      (fuse_role),
      .fuse_busy      (fuse_busy),
      .fuse_image     (fuse_image),
      .fuse_boot_err  (repair_error),
      .fuse_link_err  (fuse_link_err),
      .fuse_prog_done (fuse_prog_done),
      .fuse_verify_err(fuse_verify_err),
      .fuse_prog_err  (fuse_prog_err),
      .fuse_words     (fuse_words),
      .fuse_records   (fuse_records),
      .fuse_frames    (fuse_frames),
      .fuse_attempts  (fuse_attempts),
      .fuse_waiting   (fuse_waiting),
      .fuse_locked    (fuse_locked),
      .fuse_pending   (fuse_pending),
      .cmd_clear      (fuse_cmd_clear),
      .cmd_apply      (fuse_cmd_apply),
      .cmd_program    (fuse_cmd_program),
      .cfg_pulse      (fuse_cfg_pulse),
      .cfg_retry      (fuse_cfg_retry),
      .cfg_tiles      (fuse_cfg_tiles)
  );

  // ==========================================================================
  // ECC block
  // ==========================================================================
  smb_ecc_regs #(
      .NUM_A(NUM_A),
      .NUM_B(NUM_B)
  ) u_ecc_regs (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .blk_req        (blk_req[`SMB_BLK_ECC]),
      .blk_write      (blk_write),
      .blk_addr       (blk_addr),
      .blk_err        (blk_err[`SMB_BLK_ECC]),
      .blk_rdata      (blk_rdata[`SMB_BLK_ECC*32+:32]),
      .ecc_count_a    (ecc_count_a),
      .ecc_capture_a  (ecc_capture_a),
      .ecc_syndrome_a (ecc_syndrome_a),
      .ecc_tolerated_a(ecc_tolerated_a),
      .ecc_count_b    (ecc_count_b),
      .ecc_capture_b  (ecc_capture_b),
      .ecc_syndrome_b (ecc_syndrome_b),
      .ecc_tolerated_b(ecc_tolerated_b)
  );

endmodule
