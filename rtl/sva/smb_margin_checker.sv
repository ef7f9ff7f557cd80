// ============================================================================
// smb_margin_checker.sv : bound assertions for the collar margin pins
// ============================================================================
`include "smb_defs.vh"

module smb_margin_checker (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      test_sel,
    input wire                      mem_op,
    input wire [ `SMB_MARGIN_W-1:0] m_mem_margin,
    input wire [ `SMB_MARGIN_W-1:0] s_func_margin,
    input wire [`SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    input wire                      mgn_busy
);

  reg  [`SMB_MARGIN_W-1:0] margin_prev_reg;
  reg  [`SMB_MARGIN_W-1:0] func_prev_reg;

  wire                     owned_change;

  always @(posedge clk) begin
    margin_prev_reg <= m_mem_margin;
    func_prev_reg   <= s_func_margin;
  end

  assign owned_change = mgn_busy & (m_mem_margin != margin_prev_reg);

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Owned pins
  // ==========================================================================
  a_change_idle :
  assert property (disable iff (!rst_n) owned_change |-> !mem_op);

  // The change cycle is the first of the gap, so cycle x+k needs a gap above k.
  for (genvar k = 1; k < `SMB_MGN_GAP_MAX; k++) begin : g_gap
    a_gap_idle :
    assert property (disable iff (!rst_n) (owned_change && cfg_margin_gap > k) |-> ##k !mem_op);
  end

  // ==========================================================================
  // Functional pins
  // ==========================================================================
  a_pins_functional :
  assert property (!mgn_busy |-> m_mem_margin == func_prev_reg);

  a_busy_clear_in_reset :
  assert property (!rst_n |=> !mgn_busy);

  a_busy_needs_test :
  assert property (disable iff (!rst_n) (!mgn_busy && !test_sel) |=> !mgn_busy);

endmodule

// ============================================================================
// Bindings
// ============================================================================
bind smb_collar_sram smb_margin_checker u_margin_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .test_sel      (test_sel),
    .mem_op        (m_mem_ce),
    .m_mem_margin  (m_mem_margin),
    .s_func_margin (s_func_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .mgn_busy      (mgn_busy)
);

bind smb_collar_rf smb_margin_checker u_margin_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .test_sel      (test_sel),
    .mem_op        (m_mem_wen | m_mem_ren),
    .m_mem_margin  (m_mem_margin),
    .s_func_margin (s_func_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .mgn_busy      (mgn_busy)
);

bind smb_collar_rom smb_margin_checker u_margin_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .test_sel      (test_sel),
    .mem_op        (m_mem_ce),
    .m_mem_margin  (m_mem_margin),
    .s_func_margin (s_func_margin),
    .cfg_margin_gap(cfg_margin_gap),
    .mgn_busy      (mgn_busy)
);
