// ============================================================================
// arbiter_formal.sv : formal properties of the command arbiter
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module arbiter_formal (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    apb_valid,
    input wire                    apb_ready,
    input wire                    apb_write,
    input wire [`SMB_PADDR_W-1:0] apb_addr,
    input wire [            31:0] apb_wdata,
    input wire [             3:0] apb_wstrb,
    input wire                    apb_rvalid,
    input wire [            31:0] apb_rdata,
    input wire                    apb_rerr,
    input wire                    tap_valid,
    input wire                    tap_ready,
    input wire                    tap_write,
    input wire [`SMB_PADDR_W-1:0] tap_addr,
    input wire [            31:0] tap_wdata,
    input wire [             3:0] tap_wstrb,
    input wire                    tap_rvalid,
    input wire [            31:0] tap_rdata,
    input wire                    tap_rerr,
    input wire                    m_valid,
    input wire                    m_ready,
    input wire                    m_write,
    input wire [`SMB_PADDR_W-1:0] m_addr,
    input wire [            31:0] m_wdata,
    input wire [             3:0] m_wstrb,
    input wire                    m_rvalid,
    input wire [            31:0] m_rdata,
    input wire                    m_rerr
);

  wire apb_acc  = apb_valid & apb_ready;
  wire tap_acc  = tap_valid & tap_ready;
  wire accepted = m_valid & m_ready;

  // ==========================================================================
  // History
  // ==========================================================================
  reg       init_reg = 1'b1;
  reg [1:0] apb_hist_reg;
  reg [1:0] tap_hist_reg;
  reg       accepted_reg;
  reg       apb_stall_reg;
  reg       tap_stall_reg;
  reg [1:0] apb_done_reg;
  reg [1:0] tap_done_reg;
  reg [1:0] apb_wait_reg;
  reg [1:0] tap_wait_reg;

  always @(posedge clk) begin
    init_reg      <= 1'b0;
    accepted_reg  <= rst_n & accepted;
    apb_stall_reg <= rst_n & apb_valid & ~apb_ready;
    tap_stall_reg <= rst_n & tap_valid & ~tap_ready;
    apb_done_reg  <= {apb_done_reg[0], rst_n & apb_acc};
    tap_done_reg  <= {tap_done_reg[0], rst_n & tap_acc};
    if (!rst_n) begin
      apb_hist_reg <= 2'b00;
      tap_hist_reg <= 2'b00;
      apb_wait_reg <= 2'd0;
      tap_wait_reg <= 2'd0;
    end else begin
      apb_hist_reg <= {apb_hist_reg[0], apb_acc};
      tap_hist_reg <= {tap_hist_reg[0], tap_acc};
      apb_wait_reg <= (apb_valid && !apb_ready && apb_wait_reg != 2'd3) ? apb_wait_reg + 2'd1 : 2'd0;
      tap_wait_reg <= (tap_valid && !tap_ready && tap_wait_reg != 2'd3) ? tap_wait_reg + 2'd1 : 2'd0;
    end
  end

  wire apb_due = apb_hist_reg[1];
  wire tap_due = tap_hist_reg[1];

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The register file answers two cycles after acceptance and drops ready
  // only in the cycle after an access (a microcode write). The source under
  // test holds its request until it is accepted and then waits for the
  // response, as the APB slave and the crossing do. The other source is
  // left free.
  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end else begin
      assume (m_rvalid == (apb_due | tap_due));
      assume (!m_rerr || m_rvalid);
      assume (m_ready || accepted_reg);
`ifdef APB_WAITS
      assume (!apb_stall_reg || apb_valid);
      assume (!(|apb_done_reg) || !apb_valid);
`endif
`ifdef TAP_WAITS
      assume (!tap_stall_reg || tap_valid);
      assume (!(|tap_done_reg) || !tap_valid);
`endif
    end
  end

  // ==========================================================================
  // One grant per cycle
  // ==========================================================================
  always @(*) begin
    if (!init_reg) begin
      a_one_grant : assert (!(apb_acc && tap_acc));
      a_access_has_source : assert (accepted == (apb_acc || tap_acc));
      a_apb_fields : assert (!apb_acc || {m_write, m_addr, m_wdata, m_wstrb} ==
                                         {apb_write, apb_addr, apb_wdata, apb_wstrb});
      a_tap_fields : assert (!tap_acc || {m_write, m_addr, m_wdata, m_wstrb} ==
                                         {tap_write, tap_addr, tap_wdata, tap_wstrb});
    end
  end

  // ==========================================================================
  // Response routing
  // ==========================================================================
  always @(*) begin
    if (!init_reg) begin
      a_apb_rvalid : assert (apb_rvalid == apb_due);
      a_tap_rvalid : assert (tap_rvalid == tap_due);
      a_apb_response : assert (!apb_due || (apb_rdata == m_rdata && apb_rerr == m_rerr &&
                                            tap_rdata == 32'd0 && !tap_rerr));
      a_tap_response : assert (!tap_due || (tap_rdata == m_rdata && tap_rerr == m_rerr &&
                                            apb_rdata == 32'd0 && !apb_rerr));
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A waiting source has waited at most two cycles when it is granted.
  always @(*) begin
    if (!init_reg && rst_n) begin
`ifdef APB_WAITS
      a_apb_granted : assert (!(apb_valid && !apb_ready && apb_wait_reg == 2'd2));
`endif
`ifdef TAP_WAITS
      a_tap_granted : assert (!(tap_valid && !tap_ready && tap_wait_reg == 2'd2));
`endif
    end
  end

endmodule

bind smb_cmd_arbiter arbiter_formal u_arbiter_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .apb_valid (s_apb_cmd_valid),
    .apb_ready (s_apb_cmd_ready),
    .apb_write (s_apb_cmd_write),
    .apb_addr  (s_apb_cmd_addr),
    .apb_wdata (s_apb_cmd_wdata),
    .apb_wstrb (s_apb_cmd_wstrb),
    .apb_rvalid(s_apb_cmd_rvalid),
    .apb_rdata (s_apb_cmd_rdata),
    .apb_rerr  (s_apb_cmd_rerr),
    .tap_valid (s_tap_cmd_valid),
    .tap_ready (s_tap_cmd_ready),
    .tap_write (s_tap_cmd_write),
    .tap_addr  (s_tap_cmd_addr),
    .tap_wdata (s_tap_cmd_wdata),
    .tap_wstrb (s_tap_cmd_wstrb),
    .tap_rvalid(s_tap_cmd_rvalid),
    .tap_rdata (s_tap_cmd_rdata),
    .tap_rerr  (s_tap_cmd_rerr),
    .m_valid   (m_cmd_valid),
    .m_ready   (m_cmd_ready),
    .m_write   (m_cmd_write),
    .m_addr    (m_cmd_addr),
    .m_wdata   (m_cmd_wdata),
    .m_wstrb   (m_cmd_wstrb),
    .m_rvalid  (m_cmd_rvalid),
    .m_rdata   (m_cmd_rdata),
    .m_rerr    (m_cmd_rerr)
);
