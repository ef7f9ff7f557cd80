// ============================================================================
// smb_arbiter_checker.sv : bound assertions for the command arbiter
// ============================================================================
`include "smb_defs.vh"

module smb_arbiter_checker (
    input wire clk,
    input wire rst_n,
    input wire apb_valid,
    input wire apb_ready,
    input wire apb_rvalid,
    input wire tap_valid,
    input wire tap_ready,
    input wire tap_rvalid,
    input wire m_valid,
    input wire m_ready
);

  wire apb_acc  = apb_valid & apb_ready;
  wire tap_acc  = tap_valid & tap_ready;
  wire accepted = m_valid & m_ready;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Grant
  // ==========================================================================
  a_one_grant :
  assert property (!(apb_acc && tap_acc));

  a_access_has_source :
  assert property (accepted == (apb_acc || tap_acc));

  a_apb_granted_in_two :
  assert property ((apb_valid && !apb_ready) ##1 (apb_valid && !apb_ready) |=> apb_ready);

  a_tap_granted_in_two :
  assert property ((tap_valid && !tap_ready) ##1 (tap_valid && !tap_ready) |=> tap_ready);

  // ==========================================================================
  // Response routing
  // ==========================================================================
  a_apb_response_routed :
  assert property (apb_acc |-> ##2 (apb_rvalid && !tap_rvalid));

  a_tap_response_routed :
  assert property (tap_acc |-> ##2 (tap_rvalid && !apb_rvalid));

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_cmd_arbiter smb_arbiter_checker u_arbiter_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .apb_valid (s_apb_cmd_valid),
    .apb_ready (s_apb_cmd_ready),
    .apb_rvalid(s_apb_cmd_rvalid),
    .tap_valid (s_tap_cmd_valid),
    .tap_ready (s_tap_cmd_ready),
    .tap_rvalid(s_tap_cmd_rvalid),
    .m_valid   (m_cmd_valid),
    .m_ready   (m_cmd_ready)
);
