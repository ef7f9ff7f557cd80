// ============================================================================
// tb_link_top.sv : three fuse link units for the unit bench
// ============================================================================
`include "smb_defs.vh"

// Every unit has its own clock and reset pin, and the bench routes the link
// wires between the units with their delays. The link properties watch the
// ring order 0 to 1, 1 to 2 and 2 to 0.
module tb_link_top (
    input wire [2:0] check_en,

    input  wire                   clk_0,
    input  wire                   rst_n_pin_0,
    input  wire                   bypass_en_0,
    input  wire                   link_en_0,
    output wire                   rst_n_0,
    input  wire                   s_link_req_0,
    input  wire [`SMB_LINK_W-1:0] s_link_data_0,
    output wire                   s_link_ack_0,
    output wire                   m_link_req_0,
    output wire [`SMB_LINK_W-1:0] m_link_data_0,
    input  wire                   m_link_ack_0,
    output wire                   rx_valid_0,
    output wire [`SMB_LINK_W-1:0] rx_word_0,
    input  wire                   rx_take_0,
    input  wire                   rx_forward_0,
    input  wire                   tx_valid_0,
    input  wire [`SMB_LINK_W-1:0] tx_word_0,
    output wire                   tx_ready_0,

    input  wire                   clk_1,
    input  wire                   rst_n_pin_1,
    input  wire                   bypass_en_1,
    input  wire                   link_en_1,
    output wire                   rst_n_1,
    input  wire                   s_link_req_1,
    input  wire [`SMB_LINK_W-1:0] s_link_data_1,
    output wire                   s_link_ack_1,
    output wire                   m_link_req_1,
    output wire [`SMB_LINK_W-1:0] m_link_data_1,
    input  wire                   m_link_ack_1,
    output wire                   rx_valid_1,
    output wire [`SMB_LINK_W-1:0] rx_word_1,
    input  wire                   rx_take_1,
    input  wire                   rx_forward_1,
    input  wire                   tx_valid_1,
    input  wire [`SMB_LINK_W-1:0] tx_word_1,
    output wire                   tx_ready_1,

    input  wire                   clk_2,
    input  wire                   rst_n_pin_2,
    input  wire                   bypass_en_2,
    input  wire                   link_en_2,
    output wire                   rst_n_2,
    input  wire                   s_link_req_2,
    input  wire [`SMB_LINK_W-1:0] s_link_data_2,
    output wire                   s_link_ack_2,
    output wire                   m_link_req_2,
    output wire [`SMB_LINK_W-1:0] m_link_data_2,
    input  wire                   m_link_ack_2,
    output wire                   rx_valid_2,
    output wire [`SMB_LINK_W-1:0] rx_word_2,
    input  wire                   rx_take_2,
    input  wire                   rx_forward_2,
    input  wire                   tx_valid_2,
    input  wire [`SMB_LINK_W-1:0] tx_word_2,
    output wire                   tx_ready_2
);

  localparam W = `SMB_LINK_W;

  // ==========================================================================
  // Resets
  // ==========================================================================
  smb_reset_sync u_reset_sync_0 (
      .clk      (clk_0),
      .rst_n_in (rst_n_pin_0),
      .rst_n_out(rst_n_0)
  );

  smb_reset_sync u_reset_sync_1 (
      .clk      (clk_1),
      .rst_n_in (rst_n_pin_1),
      .rst_n_out(rst_n_1)
  );

  smb_reset_sync u_reset_sync_2 (
      .clk      (clk_2),
      .rst_n_in (rst_n_pin_2),
      .rst_n_out(rst_n_2)
  );

  // ==========================================================================
  // Units
  // ==========================================================================
  smb_fuse_link u_link_0 (
      .clk        (clk_0),
      .rst_n      (rst_n_0),
      .rst_n_pin  (rst_n_pin_0),
      .bypass_en  (bypass_en_0),
      .link_en    (link_en_0),
      .s_link_req (s_link_req_0),
      .s_link_data(s_link_data_0),
      .s_link_ack (s_link_ack_0),
      .m_link_req (m_link_req_0),
      .m_link_data(m_link_data_0),
      .m_link_ack (m_link_ack_0),
      .rx_valid   (rx_valid_0),
      .rx_word    (rx_word_0),
      .rx_take    (rx_take_0),
      .rx_forward (rx_forward_0),
      .tx_valid   (tx_valid_0),
      .tx_word    (tx_word_0),
      .tx_ready   (tx_ready_0)
  );

  smb_fuse_link u_link_1 (
      .clk        (clk_1),
      .rst_n      (rst_n_1),
      .rst_n_pin  (rst_n_pin_1),
      .bypass_en  (bypass_en_1),
      .link_en    (link_en_1),
      .s_link_req (s_link_req_1),
      .s_link_data(s_link_data_1),
      .s_link_ack (s_link_ack_1),
      .m_link_req (m_link_req_1),
      .m_link_data(m_link_data_1),
      .m_link_ack (m_link_ack_1),
      .rx_valid   (rx_valid_1),
      .rx_word    (rx_word_1),
      .rx_take    (rx_take_1),
      .rx_forward (rx_forward_1),
      .tx_valid   (tx_valid_1),
      .tx_word    (tx_word_1),
      .tx_ready   (tx_ready_1)
  );

  smb_fuse_link u_link_2 (
      .clk        (clk_2),
      .rst_n      (rst_n_2),
      .rst_n_pin  (rst_n_pin_2),
      .bypass_en  (bypass_en_2),
      .link_en    (link_en_2),
      .s_link_req (s_link_req_2),
      .s_link_data(s_link_data_2),
      .s_link_ack (s_link_ack_2),
      .m_link_req (m_link_req_2),
      .m_link_data(m_link_data_2),
      .m_link_ack (m_link_ack_2),
      .rx_valid   (rx_valid_2),
      .rx_word    (rx_word_2),
      .rx_take    (rx_take_2),
      .rx_forward (rx_forward_2),
      .tx_valid   (tx_valid_2),
      .tx_word    (tx_word_2),
      .tx_ready   (tx_ready_2)
  );

  // ==========================================================================
  // Link properties
  // ==========================================================================
  // a unit loads its output register with an insert or a forwarded word
  wire         forward_0 = rx_valid_0 & rx_take_0 & rx_forward_0;
  wire         forward_1 = rx_valid_1 & rx_take_1 & rx_forward_1;
  wire         forward_2 = rx_valid_2 & rx_take_2 & rx_forward_2;

  wire         load_0 = tx_ready_0 & (forward_0 | tx_valid_0);
  wire         load_1 = tx_ready_1 & (forward_1 | tx_valid_1);
  wire         load_2 = tx_ready_2 & (forward_2 | tx_valid_2);

  wire [W-1:0] load_word_0 = forward_0 ? rx_word_0 : tx_word_0;
  wire [W-1:0] load_word_1 = forward_1 ? rx_word_1 : tx_word_1;
  wire [W-1:0] load_word_2 = forward_2 ? rx_word_2 : tx_word_2;

  fuse_link_formal u_link_formal_01 (
      .enable      (check_en[0]),
      .tx_clk      (clk_0),
      .tx_rst_n    (rst_n_0),
      .tx_load     (load_0),
      .tx_load_word(load_word_0),
      .tx_ready    (tx_ready_0),
      .m_link_req  (m_link_req_0),
      .m_link_data (m_link_data_0),
      .m_link_ack  (m_link_ack_0),
      .rx_clk      (clk_1),
      .rx_rst_n    (rst_n_1),
      .rx_valid    (rx_valid_1),
      .rx_word     (rx_word_1),
      .rx_take     (rx_take_1),
      .s_link_req  (s_link_req_1),
      .s_link_ack  (s_link_ack_1)
  );

  fuse_link_formal u_link_formal_12 (
      .enable      (check_en[1]),
      .tx_clk      (clk_1),
      .tx_rst_n    (rst_n_1),
      .tx_load     (load_1),
      .tx_load_word(load_word_1),
      .tx_ready    (tx_ready_1),
      .m_link_req  (m_link_req_1),
      .m_link_data (m_link_data_1),
      .m_link_ack  (m_link_ack_1),
      .rx_clk      (clk_2),
      .rx_rst_n    (rst_n_2),
      .rx_valid    (rx_valid_2),
      .rx_word     (rx_word_2),
      .rx_take     (rx_take_2),
      .s_link_req  (s_link_req_2),
      .s_link_ack  (s_link_ack_2)
  );

  fuse_link_formal u_link_formal_20 (
      .enable      (check_en[2]),
      .tx_clk      (clk_2),
      .tx_rst_n    (rst_n_2),
      .tx_load     (load_2),
      .tx_load_word(load_word_2),
      .tx_ready    (tx_ready_2),
      .m_link_req  (m_link_req_2),
      .m_link_data (m_link_data_2),
      .m_link_ack  (m_link_ack_2),
      .rx_clk      (clk_0),
      .rx_rst_n    (rst_n_0),
      .rx_valid    (rx_valid_0),
      .rx_word     (rx_word_0),
      .rx_take     (rx_take_0),
      .s_link_req  (s_link_req_0),
      .s_link_ack  (s_link_ack_0)
  );

endmodule
