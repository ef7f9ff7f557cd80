// ============================================================================
// smb_collar_checker.sv : bound assertions for the memory collars
// ============================================================================
`include "smb_defs.vh"
`include "smb_ecc_h.vh"

module smb_collar_checker #(
    parameter REQ_W        = 1,
    parameter DATA_W       = 1,
    parameter WRITABLE     = 1,
    parameter DUAL_PORT    = 0,
    parameter HAS_COMPARE  = 1,
    parameter HAS_TP       = 1,
    parameter RESULT_DELAY = `SMB_FAIL_DELAY,
    parameter ECC_WORDS    = 0,
    parameter ADDR_W       = 1,
    parameter WIDTH        = 1
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      test_sel,
    input wire                      repair_ready,
    input wire                      scan_mode,
    // Some inputs only feed the checks of one collar kind and are tied off
    // on the others.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [               1:0] scan_iso_mode,
    input wire                      clear_fail,
    input wire                      lane_rd,
    input wire                      lane_wr,
    input wire                      lane_dual,
    input wire                      lane_cmp,
    input wire                      lane_tp_rd,
    input wire                      lane_tp_wr,
    input wire                      lane_sig_load,
    input wire                      lane_sig_check,
    input wire [        DATA_W-1:0] lane_data,
    input wire [         REQ_W-1:0] func_req,
    input wire                      func_rd,
    input wire                      func_wr,
    input wire [        DATA_W-1:0] func_wmask,
    input wire [        DATA_W-1:0] func_wdata,
    input wire [         REQ_W-1:0] mem_req,
    input wire [         REQ_W-1:0] reg_req,
    input wire [        DATA_W-1:0] reg_wdata,
    input wire [        DATA_W-1:0] func_rdata,
    input wire [        DATA_W-1:0] mem_rdata,
    input wire                      mem_active,
    input wire                      reg_active,
    input wire                      reg_rd,
    input wire                      reg_wr,
    input wire                      reg_dual,
    input wire                      reg_spare_wr,
    input wire                      reg_data_wr_all,
    input wire                      cmp_rd_valid,
    input wire                      result_valid,
    input wire                      sig_dyn_fail,
    input wire                      dyn_fail,
    input wire                      fail_sticky,
    // ECC-aware test
    input wire                      lane_ecc_rd,
    input wire                      ra_clear,
    input wire                      reg_ecc_wr,
    input wire                      cmp_ecc,
    input wire                      cmp_ecc_corr,
    input wire                      cmp_spare,
    input wire [        ADDR_W-1:0] cmp_addr,
    input wire [         WIDTH-1:0] cmp_diff,
    input wire [         WIDTH-1:0] fail_vec,
    input wire [               2:0] ecc_tolerated,
    input wire [              31:0] ecc_count,
    /* verilator lint_on UNUSEDSIGNAL */
    // margin pins
    input wire [ `SMB_MARGIN_W-1:0] func_margin,
    input wire [ `SMB_MARGIN_W-1:0] margin_pins,
    input wire [`SMB_MGN_GAP_W-1:0] margin_gap,
    input wire [`SMB_MGN_GAP_W-1:0] margin_count,
    input wire                      margin_own
);

  localparam FAIL_DELAY = `SMB_FAIL_DELAY;

  // ==========================================================================
  // Read history
  // ==========================================================================
  reg                     test_rd_req_reg;
  reg                     ecc_rd_req_reg;
  reg                     sig_check_at_pins;
  reg  [RESULT_DELAY-1:0] rst_hist_reg;
  reg  [RESULT_DELAY-1:0] rd_hist_reg;

  wire                    test_rd_at_pins;
  // the ROM collar has no fail of its own to trace back
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    fail_cause;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                    read_due;
  wire                    func_cycle;
  wire                    drop_cycle;
  wire                    test_cycle;

  // a transparent read is not compared, so only lane_cmp expects a result
  always @(posedge clk) begin
    test_rd_req_reg   <= rst_n & test_sel & lane_cmp;
    ecc_rd_req_reg    <= rst_n & test_sel & lane_ecc_rd;
    sig_check_at_pins <= rst_n & test_sel & lane_sig_check;
  end

  generate
    if (RESULT_DELAY > 1) begin : g_hist_long
      always @(posedge clk) begin
        rst_hist_reg <= {rst_hist_reg[RESULT_DELAY-2:0], rst_n};
        rd_hist_reg  <= {rd_hist_reg[RESULT_DELAY-2:0], test_rd_at_pins};
      end
    end else begin : g_hist_short
      always @(posedge clk) begin
        rst_hist_reg <= rst_n;
        rd_hist_reg  <= test_rd_at_pins;
      end
    end
  endgenerate

  // A reset inside the compare pipeline flushes the read, so a result is due
  // only when rst_n stayed high since the read. In scan mode a test read
  // still compares, against the macro's held read data. A transparent read
  // of an ECC group can fail by its syndromes but gives no result.
  assign test_rd_at_pins = test_rd_req_reg & reg_rd;
  assign fail_cause      = test_rd_at_pins | sig_check_at_pins | (ecc_rd_req_reg & reg_rd);
  assign read_due        = rd_hist_reg[RESULT_DELAY-1] & (&rst_hist_reg);
  assign func_cycle      = rst_n & ~test_sel & (repair_ready | scan_mode) & ~margin_own;
  assign drop_cycle      = rst_n & ~test_sel & ((~repair_ready & ~scan_mode) | margin_own);
  assign test_cycle      = rst_n & test_sel;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Functional path
  // ==========================================================================
  // reg_* is the macro input register and mem_* the macro pins
  a_func_pipeline :
  assert property (func_cycle |=> reg_req == $past(func_req));

  a_pins_follow_register :
  assert property (!scan_mode |-> mem_req == reg_req);

  a_func_rdata :
  assert property (!scan_mode |-> func_rdata == mem_rdata);

  a_idle_in_reset :
  assert property (!rst_n |=> !reg_active);

  a_idle_before_ready :
  assert property (drop_cycle |=> !reg_active);

  // ==========================================================================
  // Scan isolation
  // ==========================================================================
  a_scan_pins_idle :
  assert property (scan_mode |-> !mem_active);

  generate
    if (WRITABLE != 0) begin : g_scan_data
      // Fake word register and the read data it returns. Both hold their
      // power-up value until the first reset, which the check waits for.
      reg              reset_seen;
      reg              func_rd_reg;
      reg [DATA_W-1:0] fake_word_reg;
      reg [DATA_W-1:0] fake_rdata_reg;

      initial reset_seen = 1'b0;

      always @(posedge clk) begin
        if (!rst_n) begin
          reset_seen <= 1'b1;
        end
      end

      always @(posedge clk) begin
        func_rd_reg <= func_cycle & func_rd;
        if (!rst_n) begin
          fake_word_reg  <= {DATA_W{1'b0}};
          fake_rdata_reg <= {DATA_W{1'b0}};
        end else if (scan_mode) begin
          if (!test_sel && func_wr) begin
            fake_word_reg <= (fake_word_reg & ~func_wmask) | (func_wdata & func_wmask);
          end
          if (func_rd_reg) begin
            fake_rdata_reg <= fake_word_reg;
          end
        end
      end

      a_scan_black_box :
      assert property ((scan_mode && scan_iso_mode[0] == scan_iso_mode[1]) |->
          func_rdata == {DATA_W{1'b0}});

      a_scan_transparent :
      assert property ((scan_mode && scan_iso_mode == `SMB_ISO_TRANSPARENT) |->
          func_rdata == reg_wdata);

      a_scan_fake_word :
      assert property (disable iff (!reset_seen)
          (scan_mode && scan_iso_mode == `SMB_ISO_FAKE_WORD) |-> func_rdata == fake_rdata_reg);
    end else begin : g_scan_zero
      a_scan_zero :
      assert property (scan_mode |-> func_rdata == {DATA_W{1'b0}});
    end
  endgenerate

  // ==========================================================================
  // Margin pins
  // ==========================================================================
  a_margin_reset_path :
  assert property (!rst_n |=> margin_pins == $past(func_margin));

  a_margin_func_path :
  assert property ((rst_n && !margin_own) ##1 !margin_own |-> margin_pins == $past(func_margin));

  a_margin_change_idle :
  assert property (disable iff (!rst_n) (margin_own && margin_pins != $past(
      margin_pins
  )) |-> !reg_active);

  // The gap is read while the collar owns its pins, because MARGIN_GAP may
  // change between runs.
  a_margin_gap_test :
  assert property (disable iff (!rst_n) (margin_own && reg_active) |-> margin_count >= margin_gap);

  a_margin_gap_hand_back :
  assert property (disable iff (!rst_n) (margin_own ##1 !margin_own) |-> margin_count >= $past(
      margin_gap
  ));

  a_margin_own_drops :
  assert property (disable iff (!rst_n) (margin_own && !test_sel) |=> !reg_active);

  c_margin_hand_back :
  cover property (@(posedge clk) rst_n && $fell(margin_own));

  c_margin_abort :
  cover property (@(posedge clk) rst_n && margin_own && $fell(test_sel));

  // ==========================================================================
  // Test path
  // ==========================================================================
  a_test_read :
  assert property (test_cycle |=> reg_rd == $past(lane_rd));

  generate
    if (WRITABLE != 0) begin : g_writable
      a_test_write :
      assert property (test_cycle |=> reg_wr == $past(lane_wr));
    end else begin : g_read_only
      a_test_write_idle :
      assert property ((test_cycle && lane_wr) |=> !reg_active);
    end

    if (DUAL_PORT != 0) begin : g_dual_port
      a_dual_only_paired :
      assert property (test_cycle |=> reg_dual == $past(lane_dual));
    end
  endgenerate

  // ==========================================================================
  // Read results
  // ==========================================================================
  a_result_needs_read :
  assert property (disable iff (!rst_n) result_valid |-> rd_hist_reg[RESULT_DELAY-1]);

  a_read_gives_result :
  assert property (disable iff (!rst_n) read_due |-> result_valid);

  generate
    if (HAS_COMPARE != 0) begin : g_compare
      a_dyn_fail_needs_read :
      assert property (disable iff (!rst_n) dyn_fail |-> $past(fail_cause, FAIL_DELAY));

      a_sticky_set_by_fail :
      assert property (disable iff (!rst_n) (!fail_sticky ##1 fail_sticky) |-> dyn_fail);

      a_sticky_holds :
      assert property ((rst_n && fail_sticky && !clear_fail) |=> fail_sticky);
    end
  endgenerate

  // ==========================================================================
  // Transparent test
  // ==========================================================================
  generate
    if (HAS_TP != 0) begin : g_transparent
      // The data bits of the last transparent read XOR its pattern, rebuilt
      // here from the pins. A write on the lane while the read data is on
      // the pins takes that data, any later write the stored word.
      reg  [DATA_W-1:0] pattern_pins_reg;
      reg  [DATA_W-1:0] pattern_data_reg;
      reg               tp_rd_pins_reg;
      reg               tp_rd_data_reg;
      reg  [DATA_W-1:0] held_reg;
      reg               held_known_reg;
      reg               tp_wr_pins_reg;
      reg  [DATA_W-1:0] tp_wdata_reg;

      wire [DATA_W-1:0] held_live = mem_rdata ^ pattern_data_reg;
      wire [DATA_W-1:0] held_now = tp_rd_data_reg ? held_live : held_reg;

      initial held_known_reg = 1'b0;

      always @(posedge clk) begin
        tp_rd_pins_reg <= rst_n & test_sel & lane_tp_rd;
        tp_rd_data_reg <= rst_n & tp_rd_pins_reg;
        tp_wr_pins_reg <= rst_n & test_sel & lane_tp_wr;
        pattern_pins_reg <= lane_data;
        pattern_data_reg <= pattern_pins_reg;
        tp_wdata_reg <= held_now ^ lane_data;
        if (!rst_n) begin
          held_reg       <= {DATA_W{1'b0}};
          held_known_reg <= 1'b1;
        end else if (tp_rd_data_reg) begin
          held_reg       <= held_live;
        end
      end

      a_tp_read_not_compared :
      assert property (disable iff (!rst_n) (test_cycle && lane_tp_rd) |-> ##2 !cmp_rd_valid);

      a_tp_write_after_gap :
      assert property (disable iff (!rst_n) (test_cycle && lane_tp_rd) |=> !lane_tp_wr);

      a_tp_write_keeps_spare :
      assert property ((test_cycle && lane_tp_wr) |=> !reg_spare_wr);

      a_tp_write_all_data :
      assert property ((test_cycle && lane_tp_wr) |=> reg_data_wr_all);

      a_tp_write_data :
      assert property (disable iff (!rst_n || !held_known_reg)
          tp_wr_pins_reg |-> reg_wdata == tp_wdata_reg);

      a_marker_no_op :
      assert property ((test_cycle && (lane_sig_load || lane_sig_check)) |-> !lane_rd && !lane_wr);

      a_sig_fail_after_check :
      assert property (disable iff (!rst_n) sig_dyn_fail |-> $past(sig_check_at_pins, FAIL_DELAY));

      a_sig_fail_alone :
      assert property (disable iff (!rst_n) sig_dyn_fail |-> !result_valid);

      c_tp_write_bypass :
      cover property (@(posedge clk) rst_n && tp_wr_pins_reg && $past(tp_rd_data_reg));

      c_tp_write_held :
      cover property (@(posedge clk) rst_n && tp_wr_pins_reg && !$past(tp_rd_data_reg));

      c_sig_fail :
      cover property (@(posedge clk) rst_n && sig_dyn_fail);
    end
  endgenerate

  // ==========================================================================
  // ECC-aware test
  // ==========================================================================
  generate
    if (ECC_WORDS > 0) begin : g_ecc
      localparam WORD_W = `SMB_ECC_WORD_W;
      localparam CHECK_W = `SMB_ECC_CHECK_W;
      localparam ENTRIES = `SMB_ECC_TOL_ENTRIES;
      localparam [WORD_W*CHECK_W-1:0] H = `SMB_ECC_H;

      function automatic [CHECK_W-1:0] syndrome_of(input [WORD_W-1:0] word);
        integer j;
        syndrome_of = {CHECK_W{1'b0}};
        for (j = 0; j < WORD_W; j = j + 1) begin
          if (word[j]) syndrome_of = syndrome_of ^ H[j*CHECK_W+:CHECK_W];
        end
      endfunction

      // every code word of a standard ECC write is a code word
      reg [ECC_WORDS-1:0] write_code;

      always @(*) begin : write_syndromes
        integer w;
        for (w = 0; w < ECC_WORDS; w = w + 1) begin
          write_code[w] = (syndrome_of(reg_wdata[w*WORD_W+:WORD_W]) == {CHECK_W{1'b0}});
        end
      end

      a_ecc_write_code_word :
      assert property (disable iff (!rst_n) reg_ecc_wr |-> &write_code);

      // Shadow of the tolerated-cell table, rebuilt from the failing bits of
      // each read with the rule of the table. Stage 2 of a read is the cycle
      // after its data is at the pins, and its result follows one cycle
      // later.
      reg              s2_tolerate;
      reg              s2_spare_read;
      reg [ADDR_W-1:0] s2_addr;
      reg [ WIDTH-1:0] s2_diff;
      reg              s3_tolerate;
      reg              s3_spare_read;
      reg [ WIDTH-1:0] s3_diff;
      reg [ WIDTH-1:0] s3_expect;
      reg [ WIDTH-1:0] s3_removed;

      reg [       2:0] shadow_count;
      reg [ADDR_W-1:0] shadow_addr   [ENTRIES];
      reg [       1:0] shadow_word   [ENTRIES];
      reg [       6:0] shadow_bit    [ENTRIES];

      reg [       2:0] model_count;
      reg [ADDR_W-1:0] model_addr    [ENTRIES];
      reg [       1:0] model_word    [ENTRIES];
      reg [       6:0] model_bit     [ENTRIES];
      reg [ WIDTH-1:0] model_expect;
      reg [ WIDTH-1:0] model_removed;

      always @(*) begin : table_model
        integer w;
        integer k;
        integer j;
        reg [7:0] b;
        reg hit;
        reg found;
        reg [2:0] free_count;
        hit           = 1'b0;
        found         = 1'b0;
        b             = 8'd0;
        // a clear in this cycle empties the table under the read, whose
        // free entries were counted before it
        free_count    = shadow_count;
        model_count   = ra_clear ? 3'd0 : shadow_count;
        model_expect  = s2_diff;
        model_removed = {WIDTH{1'b0}};
        for (k = 0; k < ENTRIES; k = k + 1) begin
          model_addr[k] = shadow_addr[k];
          model_word[k] = shadow_word[k];
          model_bit[k]  = shadow_bit[k];
        end
        if (s2_tolerate) begin
          for (w = 0; w < ECC_WORDS; w = w + 1) begin
            hit = 1'b0;
            for (k = 0; k < ENTRIES; k = k + 1) begin
              if (k < shadow_count && shadow_addr[k] == s2_addr && shadow_word[k] == w[1:0]) begin
                hit = 1'b1;
                b = (w == 0) ? {1'b0, shadow_bit[k]} : 8'd72 + {1'b0, shadow_bit[k]};
                model_expect = model_expect & ~({{(WIDTH - 1) {1'b0}}, 1'b1} << b);
                model_removed = model_removed | ({{(WIDTH - 1) {1'b0}}, 1'b1} << b);
              end
            end
            found = 1'b0;
            if (!hit && free_count < ENTRIES && (|s2_diff[w*WORD_W+:WORD_W])) begin
              for (j = 0; j < WORD_W; j = j + 1) begin
                if (!found && s2_diff[w*WORD_W+j]) begin
                  found = 1'b1;
                  model_expect[w*WORD_W+j] = 1'b0;
                  model_removed[w*WORD_W+j] = 1'b1;
                  model_addr[model_count[1:0]] = s2_addr;
                  model_word[model_count[1:0]] = w[1:0];
                  model_bit[model_count[1:0]] = j[6:0];
                end
              end
              model_count = model_count + 3'd1;
              free_count  = free_count + 3'd1;
            end
          end
        end
      end

      always @(posedge clk) begin : shadow_update
        integer k;
        s2_tolerate   <= rst_n & cmp_rd_valid & cmp_ecc & cmp_ecc_corr & ~cmp_spare;
        s2_spare_read <= rst_n & cmp_rd_valid & cmp_ecc & cmp_ecc_corr & cmp_spare;
        s2_addr       <= cmp_addr;
        s2_diff       <= cmp_diff;
        s3_tolerate   <= rst_n & s2_tolerate;
        s3_spare_read <= rst_n & s2_spare_read;
        s3_diff       <= s2_diff;
        s3_expect     <= model_expect;
        s3_removed    <= model_removed;
        if (!rst_n) begin
          shadow_count <= 3'd0;
        end else begin
          shadow_count <= model_count;
          for (k = 0; k < ENTRIES; k = k + 1) begin
            shadow_addr[k] <= model_addr[k];
            shadow_word[k] <= model_word[k];
            shadow_bit[k]  <= model_bit[k];
          end
        end
      end

      a_ecc_table_count :
      assert property (disable iff (!rst_n) ecc_tolerated == shadow_count);

      a_ecc_tolerated_not_reported :
      assert property (disable iff (!rst_n)
          (s3_tolerate && (result_valid || dyn_fail)) |-> (fail_vec & s3_removed) == {WIDTH{1'b0}});

      a_ecc_tolerated_vector :
      assert property (disable iff (!rst_n) (s3_tolerate && result_valid) |-> fail_vec == s3_expect);

      a_ecc_spare_not_tolerated :
      assert property (disable iff (!rst_n) (s3_spare_read && result_valid) |-> fail_vec == s3_diff);

      a_ecc_spare_table_kept :
      assert property (disable iff (!rst_n) (s2_spare_read && !ra_clear) |=> ecc_tolerated == $past(
          ecc_tolerated
      ));

      a_ecc_correctable_count_rises :
      assert property (disable iff (!rst_n) !clear_fail |=> ecc_count[15:0] >= $past(
          ecc_count[15:0]
      ));

      a_ecc_uncorrectable_count_rises :
      assert property (disable iff (!rst_n) !clear_fail |=> ecc_count[31:16] >= $past(
          ecc_count[31:16]
      ));

      c_ecc_cell_tolerated :
      cover property (@(posedge clk) rst_n && s3_tolerate && (|s3_removed));
    end
  endgenerate

endmodule

// ============================================================================
// Bindings
// ============================================================================
bind smb_collar_sram smb_collar_checker #(
    .REQ_W       (2 * MACRO_W + ADDR_W + 3),
    .DATA_W      (DATA_W),
    .WRITABLE    (1),
    .DUAL_PORT   (0),
    .HAS_COMPARE (1),
    .HAS_TP      (1),
    .RESULT_DELAY(`SMB_FAIL_DELAY),
    .ECC_WORDS   (`SMB_ECC_WORDS(DATA_W)),
    .ADDR_W      (ADDR_W),
    .WIDTH       (MACRO_W)
) u_collar_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_sel(test_sel),
    .repair_ready(repair_ready),
    .scan_mode(scan_mode),
    .scan_iso_mode(scan_iso_mode),
    .clear_fail(clear_fail),
    .lane_rd(lane_valid & ~lane_we),
    .lane_wr(lane_valid & lane_we),
    .lane_dual(1'b0),
    .lane_cmp(lane_valid & ~lane_we & ~lane_tp),
    .lane_tp_rd(lane_valid & ~lane_we & lane_tp),
    .lane_tp_wr(lane_valid & lane_we & lane_tp),
    .lane_sig_load(lane_sig_load),
    .lane_sig_check(lane_sig_check),
    .lane_data(lane_data[DATA_W-1:0]),
    .func_req({
      s_func_ce,
      s_func_we,
      {SPARE_IO{1'b0}},
      s_func_wmask,
      s_func_addr,
      {SPARE_IO{1'b0}},
      s_func_wdata,
      1'b0
    }),
    .func_rd(s_func_ce & ~s_func_we),
    .func_wr(s_func_ce & s_func_we),
    .func_wmask(s_func_wmask),
    .func_wdata(s_func_wdata),
    .mem_req({m_mem_ce, m_mem_we, m_mem_wmask, m_mem_addr, m_mem_wdata, m_mem_spare}),
    .reg_req({mem_ce_reg, mem_we_reg, mem_wmask_reg, mem_addr_reg, mem_wdata_reg, mem_spare_reg}),
    .reg_wdata(mem_wdata_reg[DATA_W-1:0]),
    .func_rdata(s_func_rdata),
    .mem_rdata(m_mem_rdata[DATA_W-1:0]),
    .mem_active(m_mem_ce),
    .reg_active(mem_ce_reg),
    .reg_rd(mem_ce_reg & ~mem_we_reg),
    .reg_wr(mem_ce_reg & mem_we_reg),
    .reg_dual(1'b0),
    .reg_spare_wr(mem_we_reg & (|mem_wmask_reg[MACRO_W-1:DATA_W])),
    .reg_data_wr_all(&mem_wmask_reg[DATA_W-1:0]),
    .cmp_rd_valid(rd_valid_reg),
    .result_valid(fail_valid),
    .sig_dyn_fail(sig_dyn_fail),
    .dyn_fail(dyn_fail),
    .fail_sticky(fail_sticky),
    .lane_ecc_rd(lane_valid & ~lane_we & lane_tp & lane_ecc),
    .ra_clear(ra_clear),
    .reg_ecc_wr(mem_ce_reg & mem_we_reg & mem_ecc_reg & ~mem_tp_reg),
    .cmp_ecc(rd_ecc_reg),
    .cmp_ecc_corr(rd_ecc_corr_reg),
    .cmp_spare(rd_spare_reg),
    .cmp_addr(rd_addr_reg),
    .cmp_diff((m_mem_rdata ^ rd_expected_reg) & {rd_spare_mask_reg, {DATA_W{1'b1}}}),
    .fail_vec(fail_vec),
    .ecc_tolerated(ecc_tolerated),
    .ecc_count(ecc_count),
    .func_margin(s_func_margin),
    .margin_pins(m_mem_margin),
    .margin_gap(cfg_margin_gap),
    .margin_count(u_margin_pin.count_reg),
    .margin_own(mgn_busy)
);

bind smb_collar_rf smb_collar_checker #(
    .REQ_W       (2 * DATA_W + 2 * ADDR_W + 2),
    .DATA_W      (DATA_W),
    .WRITABLE    (1),
    .DUAL_PORT   (1),
    .HAS_COMPARE (1),
    .HAS_TP      (1),
    .RESULT_DELAY(`SMB_FAIL_DELAY),
    .ECC_WORDS   (0),
    .ADDR_W      (ADDR_W),
    .WIDTH       (DATA_W)
) u_collar_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_sel(test_sel),
    .repair_ready(repair_ready),
    .scan_mode(scan_mode),
    .scan_iso_mode(scan_iso_mode),
    .clear_fail(clear_fail),
    .lane_rd(lane_valid & (~lane_we | (lane_rd_en & ~lane_tp))),
    .lane_wr(lane_valid & lane_we),
    .lane_dual(lane_valid & lane_we & lane_rd_en & ~lane_tp),
    .lane_cmp(lane_valid & ~lane_tp & (~lane_we | lane_rd_en)),
    .lane_tp_rd(lane_valid & ~lane_we & lane_tp),
    .lane_tp_wr(lane_valid & lane_we & lane_tp),
    .lane_sig_load(lane_sig_load),
    .lane_sig_check(lane_sig_check),
    .lane_data(lane_data),
    .func_req({s_func_wen, s_func_waddr, s_func_wmask, s_func_wdata, s_func_ren, s_func_raddr}),
    .func_rd(s_func_ren),
    .func_wr(s_func_wen),
    .func_wmask(s_func_wmask),
    .func_wdata(s_func_wdata),
    .mem_req({m_mem_wen, m_mem_waddr, m_mem_wmask, m_mem_wdata, m_mem_ren, m_mem_raddr}),
    .reg_req({
      mem_wen_reg, mem_waddr_reg, mem_wmask_reg, mem_wdata_reg, mem_ren_reg, mem_raddr_reg
    }),
    .reg_wdata(mem_wdata_reg),
    .func_rdata(s_func_rdata),
    .mem_rdata(m_mem_rdata),
    .mem_active(m_mem_wen | m_mem_ren),
    .reg_active(mem_wen_reg | mem_ren_reg),
    .reg_rd(mem_ren_reg),
    .reg_wr(mem_wen_reg),
    .reg_dual(mem_wen_reg & mem_ren_reg),
    .reg_spare_wr(1'b0),
    .reg_data_wr_all(&mem_wmask_reg),
    .cmp_rd_valid(rd_valid_reg),
    .result_valid(fail_valid),
    .sig_dyn_fail(sig_dyn_fail),
    .dyn_fail(dyn_fail),
    .fail_sticky(fail_sticky),
    .lane_ecc_rd(1'b0),
    .ra_clear(1'b0),
    .reg_ecc_wr(1'b0),
    .cmp_ecc(1'b0),
    .cmp_ecc_corr(1'b0),
    .cmp_spare(1'b0),
    .cmp_addr(rd_addr_reg),
    .cmp_diff({DATA_W{1'b0}}),
    .fail_vec(fail_vec),
    .ecc_tolerated(3'd0),
    .ecc_count(32'd0),
    .func_margin(s_func_margin),
    .margin_pins(m_mem_margin),
    .margin_gap(cfg_margin_gap),
    .margin_count(u_margin_pin.count_reg),
    .margin_own(mgn_busy)
);

bind smb_collar_rom smb_collar_checker #(
    .REQ_W       (ADDR_W + 1),
    .DATA_W      (DATA_W),
    .WRITABLE    (0),
    .DUAL_PORT   (0),
    .HAS_COMPARE (0),
    .HAS_TP      (0),
    .RESULT_DELAY(1),
    .ECC_WORDS   (0),
    .ADDR_W      (ADDR_W),
    .WIDTH       (DATA_W)
) u_collar_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .test_sel       (test_sel),
    .repair_ready   (repair_ready),
    .scan_mode      (scan_mode),
    .scan_iso_mode  (2'd0),
    .clear_fail     (1'b0),
    .lane_rd        (lane_valid & ~lane_we),
    .lane_wr        (lane_valid & lane_we),
    .lane_dual      (1'b0),
    .lane_cmp       (lane_valid & ~lane_we),
    .lane_tp_rd     (1'b0),
    .lane_tp_wr     (1'b0),
    .lane_sig_load  (1'b0),
    .lane_sig_check (1'b0),
    .lane_data      ({DATA_W{1'b0}}),
    .func_req       ({s_func_ce, s_func_addr}),
    .func_rd        (s_func_ce),
    .func_wr        (1'b0),
    .func_wmask     ({DATA_W{1'b0}}),
    .func_wdata     ({DATA_W{1'b0}}),
    .mem_req        ({m_mem_ce, m_mem_addr}),
    .reg_req        ({mem_ce_reg, mem_addr_reg}),
    .reg_wdata      ({DATA_W{1'b0}}),
    .func_rdata     (s_func_rdata),
    .mem_rdata      (m_mem_rdata),
    .mem_active     (m_mem_ce),
    .reg_active     (mem_ce_reg),
    .reg_rd         (mem_ce_reg),
    .reg_wr         (1'b0),
    .reg_dual       (1'b0),
    .reg_spare_wr   (1'b0),
    .reg_data_wr_all(1'b0),
    .cmp_rd_valid   (1'b0),
    .result_valid   (test_rd_valid),
    .sig_dyn_fail   (1'b0),
    .dyn_fail       (1'b0),
    .fail_sticky    (1'b0),
    .lane_ecc_rd    (1'b0),
    .ra_clear       (1'b0),
    .reg_ecc_wr     (1'b0),
    .cmp_ecc        (1'b0),
    .cmp_ecc_corr   (1'b0),
    .cmp_spare      (1'b0),
    .cmp_addr       ({ADDR_W{1'b0}}),
    .cmp_diff       ({DATA_W{1'b0}}),
    .fail_vec       ({DATA_W{1'b0}}),
    .ecc_tolerated  (3'd0),
    .ecc_count      (32'd0),
    .func_margin    (s_func_margin),
    .margin_pins    (m_mem_margin),
    .margin_gap     (cfg_margin_gap),
    .margin_count   (u_margin_pin.count_reg),
    .margin_own     (mgn_busy)
);
