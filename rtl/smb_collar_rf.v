// ============================================================================
// smb_collar_rf.v : test and functional collar of a 1R1W register file
// ============================================================================
`include "smb_defs.vh"

module smb_collar_rf #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter DATA_W   = 128,
    parameter ADDR_W   = 9
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_sel,
    input  wire [           `SMB_CTRL_W-1:0] ctrl_sel,
    input  wire                              repair_ready,
    input  wire                              scan_mode,
    input  wire [                       1:0] scan_iso_mode,
    input  wire                              clear_fail,
    // lane buses of the controllers
    input  wire [              NUM_CTRL-1:0] s_lane_valid,
    input  wire [              NUM_CTRL-1:0] s_lane_we,
    input  wire [              NUM_CTRL-1:0] s_lane_spare,
    input  wire [       NUM_CTRL*ADDR_W-1:0] s_lane_addr,
    input  wire [              NUM_CTRL-1:0] s_lane_lfsr_sel,
    input  wire [              NUM_CTRL-1:0] s_lane_x_even,
    input  wire [              NUM_CTRL-1:0] s_lane_x_odd,
    input  wire [  NUM_CTRL*`SMB_LFSR_W-1:0] s_lane_lfsr,
    input  wire [              NUM_CTRL-1:0] s_lane_rd_en,
    input  wire [       NUM_CTRL*ADDR_W-1:0] s_lane_rd_addr,
    input  wire [              NUM_CTRL-1:0] s_lane_rd_x_even,
    input  wire [              NUM_CTRL-1:0] s_lane_rd_x_odd,
    input  wire [              NUM_CTRL-1:0] s_lane_tp,
    input  wire [              NUM_CTRL-1:0] s_lane_sig_load,
    input  wire [              NUM_CTRL-1:0] s_lane_sig_check,
    // margin markers of the lane buses, of which only the ROM collar
    // reads the end and step
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_set,
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_exit,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_CTRL*`SMB_MARGIN_W-1:0] s_lane_mgn_value,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  NUM_CTRL*`SMB_STEP_W-1:0] s_lane_mgn_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    // functional port
    input  wire                              s_func_wen,
    input  wire [                ADDR_W-1:0] s_func_waddr,
    input  wire [                DATA_W-1:0] s_func_wmask,
    input  wire [                DATA_W-1:0] s_func_wdata,
    input  wire                              s_func_ren,
    input  wire [                ADDR_W-1:0] s_func_raddr,
    output wire [                DATA_W-1:0] s_func_rdata,
    input  wire [         `SMB_MARGIN_W-1:0] s_func_margin,
    // macro port
    output wire                              m_mem_wen,
    output wire [                ADDR_W-1:0] m_mem_waddr,
    output wire [                DATA_W-1:0] m_mem_wmask,
    output wire [                DATA_W-1:0] m_mem_wdata,
    output wire                              m_mem_ren,
    output wire [                ADDR_W-1:0] m_mem_raddr,
    input  wire [                DATA_W-1:0] m_mem_rdata,
    output wire [         `SMB_MARGIN_W-1:0] m_mem_margin,
    output wire                              mgn_busy,
    // fails
    output wire                              fail_sticky,
    output wire                              dyn_fail,
    output wire                              fail_valid,
    output wire [                DATA_W-1:0] fail_vec,
    output wire [                ADDR_W-1:0] fail_addr
);

  // ==========================================================================
  // Lane select
  // ==========================================================================
  wire              lane_valid;
  wire              lane_we;
  wire [ADDR_W-1:0] lane_addr;
  wire [DATA_W-1:0] lane_data;
  wire              lane_tp;
  wire              lane_sig_load;
  wire              lane_sig_check;

  // the register file has no spare rows and no code words
  /* verilator lint_off UNUSEDSIGNAL */
  wire              lane_spare;
  wire              lane_ecc_unused;
  wire              lane_ecc_corr_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  smb_lane_select #(
      .NUM_CTRL(NUM_CTRL),
      .ADDR_W  (ADDR_W),
      .WIDTH   (DATA_W)
  ) u_lane_select (
      .ctrl_sel        (ctrl_sel),
      .s_lane_valid    (s_lane_valid),
      .s_lane_we       (s_lane_we),
      .s_lane_spare    (s_lane_spare),
      .s_lane_addr     (s_lane_addr),
      .s_lane_lfsr_sel (s_lane_lfsr_sel),
      .s_lane_x_even   (s_lane_x_even),
      .s_lane_x_odd    (s_lane_x_odd),
      .s_lane_lfsr     (s_lane_lfsr),
      .s_lane_tp       (s_lane_tp),
      .s_lane_sig_load (s_lane_sig_load),
      .s_lane_sig_check(s_lane_sig_check),
      .s_lane_ecc      ({NUM_CTRL{1'b0}}),
      .s_lane_ecc_corr ({NUM_CTRL{1'b0}}),
      .s_lane_chk      ({(NUM_CTRL * `SMB_ECC_CHECK_W) {1'b0}}),
      .lane_valid      (lane_valid),
      .lane_we         (lane_we),
      .lane_spare      (lane_spare),
      .lane_addr       (lane_addr),
      .lane_data       (lane_data),
      .lane_tp         (lane_tp),
      .lane_sig_load   (lane_sig_load),
      .lane_sig_check  (lane_sig_check),
      .lane_ecc        (lane_ecc_unused),
      .lane_ecc_corr   (lane_ecc_corr_unused)
  );

  // concurrent read, sharing the write's LFSR word
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  wire [SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];
  wire              lane_rd_en = s_lane_rd_en[slot];
  wire [ADDR_W-1:0] lane_rd_addr = s_lane_rd_addr[slot*ADDR_W+:ADDR_W];
  wire [DATA_W-1:0] lane_rd_data;

  smb_data_expand #(
      .WIDTH(DATA_W)
  ) u_rd_expand (
      .lfsr_sel(s_lane_lfsr_sel[slot]),
      .x_even  (s_lane_rd_x_even[slot]),
      .x_odd   (s_lane_rd_x_odd[slot]),
      .lfsr    (s_lane_lfsr[slot*`SMB_LFSR_W+:`SMB_LFSR_W]),
      .data    (lane_rd_data)
  );

  // ==========================================================================
  // Transparent write data
  // ==========================================================================
  reg  [DATA_W-1:0] rd_expected_reg;

  wire              tp_write = test_sel & lane_valid & lane_we & lane_tp;
  wire              tp_bypass;
  wire [DATA_W-1:0] tp_bypass_wdata;
  wire [DATA_W-1:0] tp_held_wdata;

  // A transparent lane has no concurrent read, because its prediction pass
  // could not compact one.
  wire              test_rd = lane_valid & (~lane_we | (lane_rd_en & ~lane_tp));

  // ==========================================================================
  // Macro input register
  // ==========================================================================
  reg               mem_wen_reg;
  reg               mem_ren_reg;
  reg               mem_test_rd_reg;
  reg               mem_tp_reg;
  reg               mem_sig_load_reg;
  reg               mem_sig_check_reg;
  reg  [ADDR_W-1:0] mem_waddr_reg;
  reg  [DATA_W-1:0] mem_wmask_reg;
  reg  [DATA_W-1:0] mem_wdata_reg;
  reg  [ADDR_W-1:0] mem_raddr_reg;
  reg  [DATA_W-1:0] mem_rexp_reg;

  reg               mem_wen_next;
  reg               mem_ren_next;
  reg               mem_test_rd_next;
  reg               mem_tp_next;
  reg               mem_sig_load_next;
  reg               mem_sig_check_next;
  reg  [ADDR_W-1:0] mem_waddr_next;
  reg  [DATA_W-1:0] mem_wmask_next;
  reg  [DATA_W-1:0] mem_wdata_next;
  reg  [ADDR_W-1:0] mem_raddr_next;
  reg  [DATA_W-1:0] mem_rexp_next;

  // A plain test read drives its expected word on the idle write port's data,
  // and a write with a concurrent read drives both ports. The expected word
  // of every test read follows the read port in its own register. In scan
  // mode the register loads every functional request for the scan chain to
  // observe. Functional requests are also dropped while the margin pins
  // are owned.
  wire              margin_own;
  wire              func_enable = (repair_ready | scan_mode) & ~margin_own;

  always @(*) begin
    if (test_sel) begin
      mem_wen_next       = lane_valid & lane_we;
      mem_ren_next       = test_rd;
      mem_test_rd_next   = test_rd;
      mem_tp_next        = lane_valid & lane_tp;
      mem_sig_load_next  = lane_sig_load;
      mem_sig_check_next = lane_sig_check;
      mem_waddr_next     = lane_addr;
      mem_wmask_next     = {DATA_W{1'b1}};
      mem_wdata_next     = tp_write ? tp_held_wdata : lane_data;
      mem_raddr_next     = lane_we ? lane_rd_addr : lane_addr;
      mem_rexp_next      = lane_we ? lane_rd_data : lane_data;
    end else begin
      mem_wen_next       = func_enable & s_func_wen;
      mem_ren_next       = func_enable & s_func_ren;
      mem_test_rd_next   = 1'b0;
      mem_tp_next        = 1'b0;
      mem_sig_load_next  = 1'b0;
      mem_sig_check_next = 1'b0;
      mem_waddr_next     = s_func_waddr;
      mem_wmask_next     = s_func_wmask;
      mem_wdata_next     = s_func_wdata;
      mem_raddr_next     = s_func_raddr;
      mem_rexp_next      = lane_we ? lane_rd_data : lane_data;
    end

    // The bypass mux comes last, so the macro read data passes one XOR and
    // one mux on its way back into the macro input register.
    if (tp_bypass) begin
      mem_wdata_next = tp_bypass_wdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_wen_reg       <= 1'b0;
      mem_ren_reg       <= 1'b0;
      mem_test_rd_reg   <= 1'b0;
      mem_tp_reg        <= 1'b0;
      mem_sig_load_reg  <= 1'b0;
      mem_sig_check_reg <= 1'b0;
    end else begin
      mem_wen_reg       <= mem_wen_next;
      mem_ren_reg       <= mem_ren_next;
      mem_test_rd_reg   <= mem_test_rd_next;
      mem_tp_reg        <= mem_tp_next;
      mem_sig_load_reg  <= mem_sig_load_next;
      mem_sig_check_reg <= mem_sig_check_next;
    end
  end

  always @(posedge clk) begin
    mem_waddr_reg <= mem_waddr_next;
    mem_wmask_reg <= mem_wmask_next;
    mem_wdata_reg <= mem_wdata_next;
    mem_raddr_reg <= mem_raddr_next;
    mem_rexp_reg  <= mem_rexp_next;
  end

  // The enables are gated after the register because scan shifting loads
  // it with arbitrary values.
  assign m_mem_wen   = mem_wen_reg & ~scan_mode;
  assign m_mem_waddr = mem_waddr_reg;
  assign m_mem_wmask = mem_wmask_reg;
  assign m_mem_wdata = mem_wdata_reg;
  assign m_mem_ren   = mem_ren_reg & ~scan_mode;
  assign m_mem_raddr = mem_raddr_reg;

  // ==========================================================================
  // Margin pins
  // ==========================================================================
  smb_margin_pin #(
      .NUM_CTRL(NUM_CTRL)
  ) u_margin_pin (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_sel        (test_sel),
      .ctrl_sel        (ctrl_sel),
      .s_lane_mgn_set  (s_lane_mgn_set),
      .s_lane_mgn_exit (s_lane_mgn_exit),
      .s_lane_mgn_value(s_lane_mgn_value),
      .cfg_margin_gap  (cfg_margin_gap),
      .s_func_margin   (s_func_margin),
      .op_next         (mem_wen_next | mem_ren_next),
      .m_mem_margin    (m_mem_margin),
      .mgn_busy        (margin_own)
  );

  assign mgn_busy = margin_own;

  // ==========================================================================
  // Scan isolation
  // ==========================================================================
  smb_scan_iso #(
      .DATA_W(DATA_W)
  ) u_scan_iso (
      .clk          (clk),
      .rst_n        (rst_n),
      .test_sel     (test_sel),
      .scan_mode    (scan_mode),
      .scan_iso_mode(scan_iso_mode),
      .func_wr      (s_func_wen),
      .func_wmask   (s_func_wmask),
      .func_wdata   (s_func_wdata),
      .reg_func_rd  (mem_ren_reg & ~mem_test_rd_reg),
      .reg_wdata    (mem_wdata_reg),
      .mem_rdata    (m_mem_rdata),
      .func_rdata   (s_func_rdata)
  );

  // ==========================================================================
  // Read tracking
  // ==========================================================================
  reg              rd_valid_reg;
  reg [ADDR_W-1:0] rd_addr_reg;

  // a transparent read is never compared
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= mem_test_rd_reg & ~mem_tp_reg;
    end
  end

  always @(posedge clk) begin
    if (mem_test_rd_reg) begin
      rd_addr_reg     <= mem_raddr_reg;
      rd_expected_reg <= mem_rexp_reg;
    end
  end

  // ==========================================================================
  // Held word and signature
  // ==========================================================================
  wire                   sig_dyn_fail;
  wire                   sig_fail_sticky;
  wire [`SMB_MISR_W-1:0] sig_fail_vec;

  smb_tp_hold #(
      .DATA_W(DATA_W)
  ) u_tp_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_sel    (test_sel),
      .clear_fail  (clear_fail),
      .tp_write    (tp_write),
      .pattern     (lane_data),
      .rd_at_pins  (mem_test_rd_reg & mem_tp_reg),
      .rd_pattern  (rd_expected_reg),
      .rd_data     (m_mem_rdata),
      .sig_fix     ({DATA_W{1'b0}}),
      .sig_load    (mem_sig_load_reg),
      .sig_check   (mem_sig_check_reg),
      .bypass      (tp_bypass),
      .bypass_wdata(tp_bypass_wdata),
      .held_wdata  (tp_held_wdata),
      .dyn_fail    (sig_dyn_fail),
      .fail_sticky (sig_fail_sticky),
      .fail_vec    (sig_fail_vec)
  );

  // ==========================================================================
  // Compare
  // ==========================================================================
  // Without spare columns or a spare pass the spare flag and the pass bit
  // stay constant, so they are left unconnected here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                            spare_fail_unused;
  wire                            fail_pass_unused;
  wire                            ecc_valid_unused;
  wire [    `SMB_ECC_CLASS_W-1:0] ecc_class_unused;
  wire [    `SMB_ECC_CHECK_W-1:0] ecc_syndrome_unused;
  wire [              DATA_W-1:0] ecc_fix_unused;
  wire [`SMB_ECC_TOL_COUNT_W-1:0] ecc_tolerated_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                            cmp_dyn_fail;
  wire                            cmp_fail_sticky;
  wire [              DATA_W-1:0] cmp_fail_vec;

  smb_comparator #(
      .WIDTH (DATA_W),
      .DATA_W(DATA_W),
      .ADDR_W(ADDR_W)
  ) u_compare (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear_fail),
      .ra_clear         (1'b0),
      .rd_valid         (rd_valid_reg),
      .rd_tp_check      (1'b0),
      .rd_ecc           (1'b0),
      .rd_ecc_corr      (1'b0),
      .rd_spare         (1'b0),
      .rd_addr          (rd_addr_reg),
      .rd_expected      (rd_expected_reg),
      .rd_mask          ({DATA_W{1'b1}}),
      .rd_data          (m_mem_rdata),
      .dyn_fail         (cmp_dyn_fail),
      .fail_sticky      (cmp_fail_sticky),
      .spare_fail_sticky(spare_fail_unused),
      .fail_valid       (fail_valid),
      .fail_vec         (cmp_fail_vec),
      .fail_pass        (fail_pass_unused),
      .fail_addr        (fail_addr),
      .ecc_valid        (ecc_valid_unused),
      .ecc_class        (ecc_class_unused),
      .ecc_syndrome     (ecc_syndrome_unused),
      .ecc_fix          (ecc_fix_unused),
      .ecc_tolerated    (ecc_tolerated_unused)
  );

  // ==========================================================================
  // Fail outputs
  // ==========================================================================
  // The signature compare takes a marker slot, which carries no read, so it
  // never meets a comparator result.
  wire [DATA_W-1:0] sig_fail_wide;

  generate
    if (DATA_W > `SMB_MISR_W) begin : g_sig_wide
      assign sig_fail_wide = {{(DATA_W - `SMB_MISR_W) {1'b0}}, sig_fail_vec};
    end else begin : g_sig_narrow
      // A word narrower than the signature shows its low bits only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`SMB_MISR_W-1:0] sig_fail_full = sig_fail_vec;
      /* verilator lint_on UNUSEDSIGNAL */
      assign sig_fail_wide = sig_fail_full[DATA_W-1:0];
    end
  endgenerate

  assign dyn_fail    = cmp_dyn_fail | sig_dyn_fail;
  assign fail_sticky = cmp_fail_sticky | sig_fail_sticky;
  assign fail_vec    = sig_dyn_fail ? sig_fail_wide : cmp_fail_vec;

endmodule
