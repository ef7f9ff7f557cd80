// ============================================================================
// tap_cdc_formal.sv : formal properties of the TAP command crossing
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module tap_cdc_formal (
    // TCK side
    input wire                    tck,
    input wire                    trst_n,
    input wire                    tap_reset,
    input wire                    req,
    input wire                    req_write,
    input wire [`SMB_PADDR_W-1:0] req_addr,
    input wire [            31:0] req_wdata,
    // clk side
    input wire                    clk,
    input wire                    rst_n,
    input wire                    req_sync,
    input wire                    ack,
    input wire                    cmd_valid,
    input wire                    cmd_ready,
    input wire                    cmd_write,
    input wire [`SMB_PADDR_W-1:0] cmd_addr,
    input wire [            31:0] cmd_wdata,
    input wire                    cmd_rvalid
);

  localparam FIELD_W = 1 + `SMB_PADDR_W + 32;

  wire [FIELD_W-1:0] req_fields = {req_write, req_addr, req_wdata};
  wire [FIELD_W-1:0] cmd_fields = {cmd_write, cmd_addr, cmd_wdata};

  wire accepted = cmd_valid & cmd_ready;
  wire ack_rise;
  wire take;

  // ==========================================================================
  // TCK side history
  // ==========================================================================
  reg               req_prev_reg;
  reg [FIELD_W-1:0] fields_prev_reg;

  always @(negedge tck) begin
    req_prev_reg    <= req;
    fields_prev_reg <= req_fields;
  end

  // ==========================================================================
  // clk side history
  // ==========================================================================
  reg               init_reg = 1'b1;
  reg [        1:0] accepted_hist_reg;
  reg               stall_reg;
  reg [FIELD_W-1:0] cmd_fields_reg;
  reg               req_low_seen_reg;
  reg               armed_reg;
  reg               answered_reg;
  reg               ack_reg;
  reg               req_sync_reg;
  reg               valid_reg;
  reg               accepted_reg;

  // A new access is presented one edge after the clk side takes a request.
  assign take = cmd_valid & ~valid_reg;

  assign ack_rise = ack & ~ack_reg;

  always @(posedge clk) begin
    init_reg       <= 1'b0;
    stall_reg      <= rst_n & cmd_valid & ~cmd_ready;
    cmd_fields_reg <= cmd_fields;
    ack_reg        <= rst_n & ack;
    req_sync_reg   <= req_sync;
    valid_reg      <= rst_n & cmd_valid;
    accepted_reg   <= rst_n & accepted;
    if (!rst_n) begin
      accepted_hist_reg <= 2'b00;
      req_low_seen_reg  <= 1'b0;
      armed_reg         <= 1'b0;
      answered_reg      <= 1'b0;
    end else begin
      accepted_hist_reg <= {accepted_hist_reg[0], accepted};
      if (!req_sync) begin
        req_low_seen_reg <= 1'b1;
        armed_reg        <= 1'b0;
      end else if (req_low_seen_reg) begin
        req_low_seen_reg <= 1'b0;
        armed_reg        <= 1'b1;
      end
      if (take) begin
        armed_reg <= 1'b0;
      end
      if (!req_sync) begin
        answered_reg <= 1'b0;
      end else if (ack_rise) begin
        answered_reg <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // Both domains start in reset. The register file answers every access
  // two cycles after acceptance.
  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
      assume (!trst_n);
    end else begin
      assume (cmd_rvalid == accepted_hist_reg[1]);
    end
  end

  // ==========================================================================
  // Request fields
  // ==========================================================================
  always @(*) begin
    if (!init_reg) begin
      a_fields_stable : assert (!(trst_n && !tap_reset && req && req_prev_reg &&
                                  req_fields != fields_prev_reg));
      a_request_held : assert (!(rst_n && stall_reg && (!cmd_valid || cmd_fields != cmd_fields_reg)));
    end
  end

  // ==========================================================================
  // One access and one acknowledge per request
  // ==========================================================================
  always @(*) begin
    if (!init_reg && rst_n) begin
      a_take_needs_request : assert (!(take && !armed_reg));
      a_one_access_per_take : assert (!(accepted_reg && cmd_valid));
      a_one_ack_per_request : assert (!(ack_rise && (!req_sync_reg || answered_reg)));
    end
  end

endmodule

bind smb_tap_cdc tap_cdc_formal u_tap_cdc_formal (
    .tck       (tck),
    .trst_n    (trst_n),
    .tap_reset (tap_reset),
    .req       (req_reg),
    .req_write (req_write_reg),
    .req_addr  (req_addr_reg),
    .req_wdata (req_wdata_reg),
    .clk       (clk),
    .rst_n     (rst_n),
    .req_sync  (req_sync),
    .ack       (ack_reg),
    .cmd_valid (m_cmd_valid),
    .cmd_ready (m_cmd_ready),
    .cmd_write (m_cmd_write),
    .cmd_addr  (m_cmd_addr),
    .cmd_wdata (m_cmd_wdata),
    .cmd_rvalid(m_cmd_rvalid)
);
