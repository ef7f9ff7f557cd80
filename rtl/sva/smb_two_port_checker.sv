// ============================================================================
// smb_two_port_checker.sv : concurrent read checks of the register file collar
// ============================================================================
`include "smb_defs.vh"

module smb_two_port_checker #(
    parameter ADDR_W = 9
) (
    input wire              clk,
    input wire              rst_n,
    input wire              test_sel,
    input wire              lane_valid,
    input wire              lane_we,
    input wire              lane_rd_en,
    input wire              lane_tp,
    input wire              reg_wen,
    input wire              reg_ren,
    input wire              reg_test_rd,
    input wire [ADDR_W-1:0] reg_waddr,
    input wire [ADDR_W-1:0] reg_raddr,
    input wire              dyn_fail
);

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Pairs
  // ==========================================================================
  wire pair_at_pins = reg_wen & reg_ren & reg_test_rd;

  // one read per slot, so at most one result per cycle at the comparator
  a_pair_needs_write :
  assert property ((rst_n && test_sel && lane_valid && lane_rd_en) |-> lane_we);

  // a transparent write goes alone, because its prediction pass reads no pair
  a_pair_from_lane :
  assert property ((rst_n && test_sel) |=> pair_at_pins == $past(
      lane_valid & lane_we & lane_rd_en & ~lane_tp
  ));

  a_pair_other_word :
  assert property ((rst_n && pair_at_pins) |-> reg_waddr != reg_raddr);

  // ==========================================================================
  // Cover
  // ==========================================================================
  reg [`SMB_FAIL_DELAY-1:0] pair_hist_reg;

  always @(posedge clk) begin
    pair_hist_reg <= {pair_hist_reg[`SMB_FAIL_DELAY-2:0], rst_n & pair_at_pins};
  end

  c_pair_read_fail :
  cover property (@(posedge clk) rst_n && pair_hist_reg[`SMB_FAIL_DELAY-1] && dyn_fail);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_collar_rf smb_two_port_checker #(
    .ADDR_W(ADDR_W)
) u_two_port_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .test_sel   (test_sel),
    .lane_valid (lane_valid),
    .lane_we    (lane_we),
    .lane_rd_en (lane_rd_en),
    .lane_tp    (lane_tp),
    .reg_wen    (mem_wen_reg),
    .reg_ren    (mem_ren_reg),
    .reg_test_rd(mem_test_rd_reg),
    .reg_waddr  (mem_waddr_reg),
    .reg_raddr  (mem_raddr_reg),
    .dyn_fail   (dyn_fail)
);
