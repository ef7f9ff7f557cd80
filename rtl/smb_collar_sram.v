// ============================================================================
// smb_collar_sram.v : test and functional collar of a single-port SRAM
// ============================================================================
`include "smb_defs.vh"

module smb_collar_sram #(
    parameter NUM_CTRL   = `SMB_NUM_CTRL,
    parameter DATA_W     = 72,
    parameter SPARE_IO   = 2,
    parameter SPARE_ROWS = 2,
    parameter ADDR_W     = 13,
    parameter ROW_BITS   = 10,
    // COL_BITS completes the shape parameter set. The spare row and the
    // column are decoded inside the macro, so the collar never reads it.
    /* verilator lint_off UNUSEDPARAM */
    parameter COL_BITS   = 3,
    /* verilator lint_on UNUSEDPARAM */
    parameter IO_IDX_W   = 7,
    parameter MACRO_W    = 74,
    // derived, check bits of the lane
    parameter CHK_W      = `SMB_ECC_CHECK_W * `SMB_SLOTS(`SMB_ECC_WORDS(DATA_W))
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_sel,
    input  wire [           `SMB_CTRL_W-1:0] ctrl_sel,
    input  wire                              repair_ready,
    input  wire                              scan_mode,
    input  wire [                       1:0] scan_iso_mode,
    input  wire                              clear_fail,
    input  wire                              ra_clear,
    // lane buses of the controllers
    input  wire [              NUM_CTRL-1:0] s_lane_valid,
    input  wire [              NUM_CTRL-1:0] s_lane_we,
    input  wire [              NUM_CTRL-1:0] s_lane_spare,
    input  wire [       NUM_CTRL*ADDR_W-1:0] s_lane_addr,
    input  wire [              NUM_CTRL-1:0] s_lane_lfsr_sel,
    input  wire [              NUM_CTRL-1:0] s_lane_x_even,
    input  wire [              NUM_CTRL-1:0] s_lane_x_odd,
    input  wire [  NUM_CTRL*`SMB_LFSR_W-1:0] s_lane_lfsr,
    input  wire [              NUM_CTRL-1:0] s_lane_tp,
    input  wire [              NUM_CTRL-1:0] s_lane_sig_load,
    input  wire [              NUM_CTRL-1:0] s_lane_sig_check,
    input  wire [              NUM_CTRL-1:0] s_lane_ecc,
    input  wire [              NUM_CTRL-1:0] s_lane_ecc_corr,
    input  wire [        NUM_CTRL*CHK_W-1:0] s_lane_chk,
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
    input  wire                              s_func_ce,
    input  wire                              s_func_we,
    input  wire [                DATA_W-1:0] s_func_wmask,
    input  wire [                ADDR_W-1:0] s_func_addr,
    input  wire [                DATA_W-1:0] s_func_wdata,
    output wire [                DATA_W-1:0] s_func_rdata,
    input  wire [         `SMB_MARGIN_W-1:0] s_func_margin,
    // macro port
    output wire                              m_mem_ce,
    output wire                              m_mem_we,
    output wire [               MACRO_W-1:0] m_mem_wmask,
    output wire [                ADDR_W-1:0] m_mem_addr,
    output wire [               MACRO_W-1:0] m_mem_wdata,
    output wire                              m_mem_spare,
    input  wire [               MACRO_W-1:0] m_mem_rdata,
    output wire [            SPARE_ROWS-1:0] m_mem_rep_row_en,
    output wire [   SPARE_ROWS*ROW_BITS-1:0] m_mem_rep_row,
    output wire [              SPARE_IO-1:0] m_mem_rep_col_en,
    output wire [     SPARE_IO*IO_IDX_W-1:0] m_mem_rep_col,
    output wire [         `SMB_MARGIN_W-1:0] m_mem_margin,
    output wire                              mgn_busy,
    // repair chain update
    input  wire                              repair_load,
    input  wire [            SPARE_ROWS-1:0] repair_row_en_in,
    input  wire [   SPARE_ROWS*ROW_BITS-1:0] repair_row_in,
    input  wire [              SPARE_IO-1:0] repair_col_en_in,
    input  wire [     SPARE_IO*IO_IDX_W-1:0] repair_col_in,
    // fails
    output wire                              fail_sticky,
    output wire                              spare_fail_sticky,
    output wire                              dyn_fail,
    output wire                              fail_valid,
    output wire [               MACRO_W-1:0] fail_vec,
    output wire                              fail_pass,
    output wire [                ADDR_W-1:0] fail_addr,
    // ECC block words
    output wire [                      31:0] ecc_count,
    output wire [                      31:0] ecc_capture,
    output wire [                      15:0] ecc_syndrome,
    output wire [  `SMB_ECC_TOL_COUNT_W-1:0] ecc_tolerated
);

  localparam ECC_WORDS = `SMB_ECC_WORDS(DATA_W);

  // ==========================================================================
  // Lane select
  // ==========================================================================
  wire               lane_valid;
  wire               lane_we;
  wire               lane_spare;
  wire [ ADDR_W-1:0] lane_addr;
  wire [MACRO_W-1:0] lane_data;
  wire               lane_tp;
  wire               lane_sig_load;
  wire               lane_sig_check;
  wire               lane_ecc;
  wire               lane_ecc_corr;

  smb_lane_select #(
      .NUM_CTRL (NUM_CTRL),
      .ADDR_W   (ADDR_W),
      .WIDTH    (MACRO_W),
      .ECC_WORDS(ECC_WORDS)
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
      .s_lane_ecc      (s_lane_ecc),
      .s_lane_ecc_corr (s_lane_ecc_corr),
      .s_lane_chk      (s_lane_chk),
      .lane_valid      (lane_valid),
      .lane_we         (lane_we),
      .lane_spare      (lane_spare),
      .lane_addr       (lane_addr),
      .lane_data       (lane_data),
      .lane_tp         (lane_tp),
      .lane_sig_load   (lane_sig_load),
      .lane_sig_check  (lane_sig_check),
      .lane_ecc        (lane_ecc),
      .lane_ecc_corr   (lane_ecc_corr)
  );

  // ==========================================================================
  // Repair register
  // ==========================================================================
  reg [         SPARE_ROWS-1:0] rep_row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] rep_row_reg;
  reg [           SPARE_IO-1:0] rep_col_en_reg;
  reg [  SPARE_IO*IO_IDX_W-1:0] rep_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rep_row_en_reg <= {SPARE_ROWS{1'b0}};
      rep_row_reg    <= {(SPARE_ROWS * ROW_BITS) {1'b0}};
      rep_col_en_reg <= {SPARE_IO{1'b0}};
      rep_col_reg    <= {(SPARE_IO * IO_IDX_W) {1'b0}};
    end else if (repair_load) begin
      rep_row_en_reg <= repair_row_en_in;
      rep_row_reg    <= repair_row_in;
      rep_col_en_reg <= repair_col_en_in;
      rep_col_reg    <= repair_col_in;
    end
  end

  assign m_mem_rep_row_en = rep_row_en_reg;
  assign m_mem_rep_row    = rep_row_reg;
  assign m_mem_rep_col_en = rep_col_en_reg;
  assign m_mem_rep_col    = rep_col_reg;

  // ==========================================================================
  // Transparent write data
  // ==========================================================================
  reg  [MACRO_W-1:0] rd_expected_reg;

  wire               tp_write = test_sel & lane_valid & lane_we & lane_tp;
  wire               tp_bypass;
  wire [ DATA_W-1:0] tp_bypass_wdata;
  wire [ DATA_W-1:0] tp_held_wdata;

  // ==========================================================================
  // Macro input register
  // ==========================================================================
  // A spare I/O bit whose column repairs a data bit carries that data bit
  // inside the macro, so test writes leave it alone.
  wire [MACRO_W-1:0] test_wmask;

  assign test_wmask = {~rep_col_en_reg, {DATA_W{1'b1}}};

  // A transparent write keeps the spare I/O bits of the word as they are.
  wire [MACRO_W-1:0] tp_wmask = {{SPARE_IO{1'b0}}, {DATA_W{1'b1}}};

  reg                mem_ce_reg;
  reg                mem_we_reg;
  reg                mem_spare_reg;
  reg                mem_test_rd_reg;
  reg                mem_tp_reg;
  reg                mem_ecc_reg;
  reg                mem_ecc_corr_reg;
  reg                mem_sig_load_reg;
  reg                mem_sig_check_reg;
  reg  [MACRO_W-1:0] mem_wmask_reg;
  reg  [ ADDR_W-1:0] mem_addr_reg;
  reg  [MACRO_W-1:0] mem_wdata_reg;

  reg                mem_ce_next;
  reg                mem_we_next;
  reg                mem_spare_next;
  reg                mem_test_rd_next;
  reg                mem_tp_next;
  reg                mem_ecc_next;
  reg                mem_ecc_corr_next;
  reg                mem_sig_load_next;
  reg                mem_sig_check_next;
  reg  [MACRO_W-1:0] mem_wmask_next;
  reg  [ ADDR_W-1:0] mem_addr_next;
  reg  [MACRO_W-1:0] mem_wdata_next;

  // Functional requests are dropped while testing, while the margin pins are
  // owned and before repair_ready. For a test read the expected word rides
  // on wdata. In scan mode the register loads every functional request for
  // the scan chain to observe.
  wire               margin_own;
  wire               func_enable = (repair_ready | scan_mode) & ~margin_own;

  always @(*) begin
    if (test_sel) begin
      mem_ce_next        = lane_valid;
      mem_we_next        = lane_valid & lane_we;
      mem_spare_next     = lane_valid & lane_spare;
      mem_test_rd_next   = lane_valid & ~lane_we;
      mem_tp_next        = lane_valid & lane_tp;
      mem_ecc_next       = lane_valid & lane_ecc;
      mem_ecc_corr_next  = lane_valid & lane_ecc_corr;
      mem_sig_load_next  = lane_sig_load;
      mem_sig_check_next = lane_sig_check;
      mem_wmask_next     = tp_write ? tp_wmask : test_wmask;
      mem_addr_next      = lane_addr;
      mem_wdata_next     = lane_data;
      if (tp_write) begin
        mem_wdata_next[DATA_W-1:0] = tp_held_wdata;
      end
    end else begin
      mem_ce_next        = func_enable & s_func_ce;
      mem_we_next        = func_enable & s_func_we;
      mem_spare_next     = 1'b0;
      mem_test_rd_next   = 1'b0;
      mem_tp_next        = 1'b0;
      mem_ecc_next       = 1'b0;
      mem_ecc_corr_next  = 1'b0;
      mem_sig_load_next  = 1'b0;
      mem_sig_check_next = 1'b0;
      mem_wmask_next     = {{SPARE_IO{1'b0}}, s_func_wmask};
      mem_addr_next      = s_func_addr;
      mem_wdata_next     = {{SPARE_IO{1'b0}}, s_func_wdata};
    end

    // The bypass mux comes last, so the macro read data passes one XOR and
    // one mux on its way back into the macro input register.
    if (tp_bypass) begin
      mem_wdata_next[DATA_W-1:0] = tp_bypass_wdata;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_ce_reg        <= 1'b0;
      mem_we_reg        <= 1'b0;
      mem_spare_reg     <= 1'b0;
      mem_test_rd_reg   <= 1'b0;
      mem_tp_reg        <= 1'b0;
      mem_ecc_reg       <= 1'b0;
      mem_ecc_corr_reg  <= 1'b0;
      mem_sig_load_reg  <= 1'b0;
      mem_sig_check_reg <= 1'b0;
    end else begin
      mem_ce_reg        <= mem_ce_next;
      mem_we_reg        <= mem_we_next;
      mem_spare_reg     <= mem_spare_next;
      mem_test_rd_reg   <= mem_test_rd_next;
      mem_tp_reg        <= mem_tp_next;
      mem_ecc_reg       <= mem_ecc_next;
      mem_ecc_corr_reg  <= mem_ecc_corr_next;
      mem_sig_load_reg  <= mem_sig_load_next;
      mem_sig_check_reg <= mem_sig_check_next;
    end
  end

  always @(posedge clk) begin
    mem_wmask_reg <= mem_wmask_next;
    mem_addr_reg  <= mem_addr_next;
    mem_wdata_reg <= mem_wdata_next;
  end

  // The enables are gated after the register because scan shifting loads
  // it with arbitrary values.
  assign m_mem_ce    = mem_ce_reg & ~scan_mode;
  assign m_mem_we    = mem_we_reg & ~scan_mode;
  assign m_mem_wmask = mem_wmask_reg;
  assign m_mem_addr  = mem_addr_reg;
  assign m_mem_wdata = mem_wdata_reg;
  assign m_mem_spare = mem_spare_reg;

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
      .op_next         (mem_ce_next),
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
      .func_wr      (s_func_ce & s_func_we),
      .func_wmask   (s_func_wmask),
      .func_wdata   (s_func_wdata),
      .reg_func_rd  (mem_ce_reg & ~mem_we_reg & ~mem_test_rd_reg),
      .reg_wdata    (mem_wdata_reg[DATA_W-1:0]),
      .mem_rdata    (m_mem_rdata[DATA_W-1:0]),
      .func_rdata   (s_func_rdata)
  );

  // ==========================================================================
  // Read tracking
  // ==========================================================================
  reg                rd_valid_reg;
  reg                rd_tp_check_reg;
  reg                rd_ecc_reg;
  reg                rd_ecc_corr_reg;
  reg                rd_spare_reg;
  reg [  ADDR_W-1:0] rd_addr_reg;
  reg [SPARE_IO-1:0] rd_spare_mask_reg;

  // A transparent read is never compared, and in an ECC group it is checked
  // by its syndromes.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg    <= 1'b0;
      rd_tp_check_reg <= 1'b0;
    end else begin
      rd_valid_reg    <= mem_test_rd_reg & ~mem_tp_reg;
      rd_tp_check_reg <= mem_test_rd_reg & mem_tp_reg & mem_ecc_reg;
    end
  end

  always @(posedge clk) begin
    if (mem_test_rd_reg) begin
      rd_ecc_reg        <= mem_ecc_reg;
      rd_ecc_corr_reg   <= mem_ecc_corr_reg;
      rd_spare_reg      <= mem_spare_reg;
      rd_addr_reg       <= mem_addr_reg;
      rd_expected_reg   <= mem_wdata_reg;
      rd_spare_mask_reg <= ~rep_col_en_reg;
    end
  end

  // ==========================================================================
  // Held word and signature
  // ==========================================================================
  wire                   sig_dyn_fail;
  wire                   sig_fail_sticky;
  wire [`SMB_MISR_W-1:0] sig_fail_vec;
  wire [     DATA_W-1:0] sig_fix;

  smb_tp_hold #(
      .DATA_W(DATA_W)
  ) u_tp_hold (
      .clk         (clk),
      .rst_n       (rst_n),
      .test_sel    (test_sel),
      .clear_fail  (clear_fail),
      .tp_write    (tp_write),
      .pattern     (lane_data[DATA_W-1:0]),
      .rd_at_pins  (mem_test_rd_reg & mem_tp_reg),
      .rd_pattern  (rd_expected_reg[DATA_W-1:0]),
      .rd_data     (m_mem_rdata[DATA_W-1:0]),
      .sig_fix     (sig_fix),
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
  localparam ECC_SLOTS = `SMB_SLOTS(ECC_WORDS);

  wire                                  cmp_dyn_fail;
  wire                                  cmp_fail_sticky;
  wire [                   MACRO_W-1:0] cmp_fail_vec;
  wire                                  ecc_valid;
  wire [`SMB_ECC_CLASS_W*ECC_SLOTS-1:0] ecc_class;
  wire [`SMB_ECC_CHECK_W*ECC_SLOTS-1:0] ecc_read_syndrome;

  smb_comparator #(
      .WIDTH    (MACRO_W),
      .DATA_W   (DATA_W),
      .ADDR_W   (ADDR_W),
      .ECC_WORDS(ECC_WORDS)
  ) u_compare (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear_fail),
      .ra_clear         (ra_clear),
      .rd_valid         (rd_valid_reg),
      .rd_tp_check      (rd_tp_check_reg),
      .rd_ecc           (rd_ecc_reg),
      .rd_ecc_corr      (rd_ecc_corr_reg),
      .rd_spare         (rd_spare_reg),
      .rd_addr          (rd_addr_reg),
      .rd_expected      (rd_expected_reg),
      .rd_mask          ({rd_spare_mask_reg, {DATA_W{1'b1}}}),
      .rd_data          (m_mem_rdata),
      .dyn_fail         (cmp_dyn_fail),
      .fail_sticky      (cmp_fail_sticky),
      .spare_fail_sticky(spare_fail_sticky),
      .fail_valid       (fail_valid),
      .fail_vec         (cmp_fail_vec),
      .fail_pass        (fail_pass),
      .fail_addr        (fail_addr),
      .ecc_valid        (ecc_valid),
      .ecc_class        (ecc_class),
      .ecc_syndrome     (ecc_read_syndrome),
      .ecc_fix          (sig_fix),
      .ecc_tolerated    (ecc_tolerated)
  );

  // ==========================================================================
  // ECC counts and capture
  // ==========================================================================
  generate
    if (ECC_WORDS > 0) begin : g_ecc_count
      smb_ecc_count #(
          .ADDR_W(ADDR_W),
          .WORDS (ECC_WORDS)
      ) u_ecc_count (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear       (clear_fail),
          .valid       (ecc_valid),
          .code_class  (ecc_class),
          .syndrome    (ecc_read_syndrome),
          .pass        (fail_pass),
          .addr        (fail_addr),
          .ecc_count   (ecc_count),
          .ecc_capture (ecc_capture),
          .ecc_syndrome(ecc_syndrome)
      );
    end else begin : g_no_ecc_count
      // the comparator drives constants without code words
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ecc = ^{ecc_valid, ecc_class, ecc_read_syndrome};
      /* verilator lint_on UNUSEDSIGNAL */

      assign ecc_count    = 32'd0;
      assign ecc_capture  = 32'd0;
      assign ecc_syndrome = 16'd0;
    end
  endgenerate

  // ==========================================================================
  // Fail outputs
  // ==========================================================================
  // The signature compare takes a marker slot, which carries no read, so it
  // never meets a comparator result.
  wire [MACRO_W-1:0] sig_fail_wide;

  generate
    if (MACRO_W > `SMB_MISR_W) begin : g_sig_wide
      assign sig_fail_wide = {{(MACRO_W - `SMB_MISR_W) {1'b0}}, sig_fail_vec};
    end else begin : g_sig_narrow
      // A macro narrower than the signature shows its low bits only.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`SMB_MISR_W-1:0] sig_fail_full = sig_fail_vec;
      /* verilator lint_on UNUSEDSIGNAL */
      assign sig_fail_wide = sig_fail_full[MACRO_W-1:0];
    end
  endgenerate

  assign dyn_fail    = cmp_dyn_fail | sig_dyn_fail;
  assign fail_sticky = cmp_fail_sticky | sig_fail_sticky;
  assign fail_vec    = sig_dyn_fail ? sig_fail_wide : cmp_fail_vec;

endmodule
