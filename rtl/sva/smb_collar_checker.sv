// ============================================================================
// smb_collar_checker.sv : bound assertions for the memory collars
// ============================================================================
`include "smb_defs.vh"

module smb_collar_checker #(
    parameter REQ_W        = 1,
    parameter DATA_W       = 1,
    parameter WRITABLE     = 1,
    parameter DUAL_PORT    = 0,
    parameter HAS_COMPARE  = 1,
    parameter RESULT_DELAY = `SMB_FAIL_DELAY
) (
    input wire              clk,
    input wire              rst_n,
    input wire              test_sel,
    input wire              repair_ready,
    // Some inputs only feed the checks of one collar kind and are tied off
    // on the others.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire              clear_fail,
    input wire              lane_rd,
    input wire              lane_wr,
    input wire [ REQ_W-1:0] func_req,
    input wire [ REQ_W-1:0] mem_req,
    input wire [DATA_W-1:0] func_rdata,
    input wire [DATA_W-1:0] mem_rdata,
    input wire              mem_active,
    input wire              mem_rd,
    input wire              mem_wr,
    input wire              mem_dual,
    input wire              result_valid,
    input wire              dyn_fail,
    input wire              fail_sticky
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Read history
  // ==========================================================================
  reg                     test_rd_req_reg;
  reg  [RESULT_DELAY-1:0] rst_hist_reg;
  reg  [RESULT_DELAY-1:0] rd_hist_reg;

  wire                    test_rd_at_pins;
  wire                    read_due;
  wire                    func_cycle;
  wire                    drop_cycle;
  wire                    test_cycle;

  always @(posedge clk) begin
    test_rd_req_reg <= rst_n & test_sel & lane_rd;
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
  // only when rst_n stayed high since the read.
  assign test_rd_at_pins = test_rd_req_reg & mem_rd;
  assign read_due        = rd_hist_reg[RESULT_DELAY-1] & (&rst_hist_reg);
  assign func_cycle      = rst_n & ~test_sel & repair_ready;
  assign drop_cycle      = rst_n & ~test_sel & ~repair_ready;
  assign test_cycle      = rst_n & test_sel;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Functional path
  // ==========================================================================
  a_func_pipeline :
  assert property (func_cycle |=> mem_req == $past(func_req));

  a_func_rdata :
  assert property ((!test_sel && repair_ready) |-> func_rdata == mem_rdata);

  a_idle_in_reset :
  assert property (!rst_n |=> !mem_active);

  a_idle_before_ready :
  assert property (drop_cycle |=> !mem_active);

  // ==========================================================================
  // Test path
  // ==========================================================================
  a_test_read :
  assert property (test_cycle |=> mem_rd == $past(lane_rd));

  generate
    if (WRITABLE != 0) begin : g_writable
      a_test_write :
      assert property (test_cycle |=> mem_wr == $past(lane_wr));
    end else begin : g_read_only
      a_test_write_idle :
      assert property ((test_cycle && lane_wr) |=> !mem_active);
    end

    if (DUAL_PORT != 0) begin : g_dual_port
      a_one_port :
      assert property (test_cycle |=> !mem_dual);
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
      assert property (disable iff (!rst_n) dyn_fail |-> $past(test_rd_at_pins, `SMB_FAIL_DELAY));

      a_sticky_set_by_fail :
      assert property (disable iff (!rst_n) (!fail_sticky ##1 fail_sticky) |-> dyn_fail);

      a_sticky_holds :
      assert property ((rst_n && fail_sticky && !clear_fail) |=> fail_sticky);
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
    .RESULT_DELAY(`SMB_FAIL_DELAY)
) u_collar_checker (
    .clk(clk),
    .rst_n(rst_n),
    .test_sel(test_sel),
    .repair_ready(repair_ready),
    .clear_fail(clear_fail),
    .lane_rd(s_lane_valid[ctrl_sel] & ~s_lane_we[ctrl_sel]),
    .lane_wr(s_lane_valid[ctrl_sel] & s_lane_we[ctrl_sel]),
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
    .mem_req({m_mem_ce, m_mem_we, m_mem_wmask, m_mem_addr, m_mem_wdata, m_mem_spare}),
    .func_rdata(s_func_rdata),
    .mem_rdata(m_mem_rdata[DATA_W-1:0]),
    .mem_active(m_mem_ce),
    .mem_rd(m_mem_ce & ~m_mem_we),
    .mem_wr(m_mem_ce & m_mem_we),
    .mem_dual(1'b0),
    .result_valid(fail_valid),
    .dyn_fail(dyn_fail),
    .fail_sticky(fail_sticky)
);

bind smb_collar_rf smb_collar_checker #(
    .REQ_W       (2 * DATA_W + 2 * ADDR_W + 2),
    .DATA_W      (DATA_W),
    .WRITABLE    (1),
    .DUAL_PORT   (1),
    .HAS_COMPARE (1),
    .RESULT_DELAY(`SMB_FAIL_DELAY)
) u_collar_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_sel    (test_sel),
    .repair_ready(repair_ready),
    .clear_fail  (clear_fail),
    .lane_rd     (s_lane_valid[ctrl_sel] & ~s_lane_we[ctrl_sel]),
    .lane_wr     (s_lane_valid[ctrl_sel] & s_lane_we[ctrl_sel]),
    .func_req    ({s_func_wen, s_func_waddr, s_func_wmask, s_func_wdata, s_func_ren, s_func_raddr}),
    .mem_req     ({m_mem_wen, m_mem_waddr, m_mem_wmask, m_mem_wdata, m_mem_ren, m_mem_raddr}),
    .func_rdata  (s_func_rdata),
    .mem_rdata   (m_mem_rdata),
    .mem_active  (m_mem_wen | m_mem_ren),
    .mem_rd      (m_mem_ren),
    .mem_wr      (m_mem_wen),
    .mem_dual    (m_mem_wen & m_mem_ren),
    .result_valid(fail_valid),
    .dyn_fail    (dyn_fail),
    .fail_sticky (fail_sticky)
);

bind smb_collar_rom smb_collar_checker #(
    .REQ_W       (ADDR_W + 1),
    .DATA_W      (DATA_W),
    .WRITABLE    (0),
    .DUAL_PORT   (0),
    .HAS_COMPARE (0),
    .RESULT_DELAY(1)
) u_collar_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .test_sel    (test_sel),
    .repair_ready(repair_ready),
    .clear_fail  (1'b0),
    .lane_rd     (s_lane_valid[ctrl_sel] & ~s_lane_we[ctrl_sel]),
    .lane_wr     (s_lane_valid[ctrl_sel] & s_lane_we[ctrl_sel]),
    .func_req    ({s_func_ce, s_func_addr}),
    .mem_req     ({m_mem_ce, m_mem_addr}),
    .func_rdata  (s_func_rdata),
    .mem_rdata   (m_mem_rdata),
    .mem_active  (m_mem_ce),
    .mem_rd      (m_mem_ce),
    .mem_wr      (1'b0),
    .mem_dual    (1'b0),
    .result_valid(test_rd_valid),
    .dyn_fail    (1'b0),
    .fail_sticky (1'b0)
);
