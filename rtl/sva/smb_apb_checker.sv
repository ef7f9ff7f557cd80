// ============================================================================
// smb_apb_checker.sv : bound assertions for the APB slave
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_apb_checker (
    input wire        clk,
    input wire        rst_n,
    input wire        s_apb_psel,
    input wire        s_apb_penable,
    input wire        s_apb_pwrite,
    input wire        s_apb_pready,
    input wire [31:0] s_apb_prdata,
    input wire        s_apb_pslverr,
    input wire        m_cmd_valid,
    input wire        m_cmd_ready,
    input wire        m_cmd_rvalid
);

  // The state before the first reset is arbitrary, so the protocol checks
  // start once reset has been seen.
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire accepted = m_cmd_valid & m_cmd_ready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // ==========================================================================
  // APB response
  // ==========================================================================
  a_pslverr_with_pready :
  assert property (s_apb_pslverr |-> s_apb_pready);

  a_prdata_zero_on_error :
  assert property ((s_apb_pready && s_apb_pslverr) |-> s_apb_prdata == 32'd0);

  a_prdata_zero_on_write :
  assert property ((s_apb_pready && s_apb_pwrite) |-> s_apb_prdata == 32'd0);

  a_pready_in_access :
  assert property (s_apb_pready |-> (s_apb_psel && s_apb_penable));

  a_no_pready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_apb_pready);

  // ==========================================================================
  // Command port
  // ==========================================================================
  a_response_after_two :
  assert property (accepted |-> ##2 m_cmd_rvalid);

  a_response_has_request :
  assert property (m_cmd_rvalid |-> $past(accepted, 2));

  a_one_access_per_transfer :
  assert property (accepted |=> !m_cmd_valid ##1 !m_cmd_valid);

  a_valid_held :
  assert property ((m_cmd_valid && !m_cmd_ready) |=> m_cmd_valid);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_apb_slave smb_apb_checker u_apb_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .m_cmd_valid  (m_cmd_valid),
    .m_cmd_ready  (m_cmd_ready),
    .m_cmd_rvalid (m_cmd_rvalid)
);
