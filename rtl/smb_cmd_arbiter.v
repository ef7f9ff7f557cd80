// ============================================================================
// smb_cmd_arbiter.v : APB and TAP command port arbiter
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_cmd_arbiter (
    input wire clk,
    input wire rst_n,

    // APB source
    input  wire                    s_apb_cmd_valid,
    output wire                    s_apb_cmd_ready,
    input  wire                    s_apb_cmd_write,
    input  wire [`SMB_PADDR_W-1:0] s_apb_cmd_addr,
    input  wire [            31:0] s_apb_cmd_wdata,
    input  wire [             3:0] s_apb_cmd_wstrb,
    output wire                    s_apb_cmd_rvalid,
    output wire [            31:0] s_apb_cmd_rdata,
    output wire                    s_apb_cmd_rerr,

    // TAP source
    input  wire                    s_tap_cmd_valid,
    output wire                    s_tap_cmd_ready,
    input  wire                    s_tap_cmd_write,
    input  wire [`SMB_PADDR_W-1:0] s_tap_cmd_addr,
    input  wire [            31:0] s_tap_cmd_wdata,
    input  wire [             3:0] s_tap_cmd_wstrb,
    output wire                    s_tap_cmd_rvalid,
    output wire [            31:0] s_tap_cmd_rdata,
    output wire                    s_tap_cmd_rerr,

    // register file
    output wire                    m_cmd_valid,
    input  wire                    m_cmd_ready,
    output wire                    m_cmd_write,
    output wire [`SMB_PADDR_W-1:0] m_cmd_addr,
    output wire [            31:0] m_cmd_wdata,
    output wire [             3:0] m_cmd_wstrb,
    input  wire                    m_cmd_rvalid,
    input  wire [            31:0] m_cmd_rdata,
    input  wire                    m_cmd_rerr
);

  // ==========================================================================
  // Grant
  // ==========================================================================
  reg tap_first_reg;
  reg tap_first_next;

  wire grant_tap = s_tap_cmd_valid & (tap_first_reg | ~s_apb_cmd_valid);
  wire accepted  = m_cmd_valid & m_cmd_ready;

  // Priority moves to the other source after every accepted access, which
  // alternates the grant whenever both sources wait.
  always @(*) begin
    tap_first_next = tap_first_reg;
    if (accepted) begin
      tap_first_next = ~grant_tap;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_first_reg <= 1'b0;
    end else begin
      tap_first_reg <= tap_first_next;
    end
  end

  assign m_cmd_valid = s_apb_cmd_valid | s_tap_cmd_valid;
  assign m_cmd_write = grant_tap ? s_tap_cmd_write : s_apb_cmd_write;
  assign m_cmd_addr  = grant_tap ? s_tap_cmd_addr : s_apb_cmd_addr;
  assign m_cmd_wdata = grant_tap ? s_tap_cmd_wdata : s_apb_cmd_wdata;
  assign m_cmd_wstrb = grant_tap ? s_tap_cmd_wstrb : s_apb_cmd_wstrb;

  assign s_apb_cmd_ready = m_cmd_ready & ~grant_tap;
  assign s_tap_cmd_ready = m_cmd_ready & grant_tap;

  // ==========================================================================
  // Response routing
  // ==========================================================================
  // The register file answers exactly two cycles after acceptance, so a
  // two-stage shift of the source is enough to steer every response.
  reg tap_stage1_reg;
  reg tap_stage2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tap_stage1_reg <= 1'b0;
      tap_stage2_reg <= 1'b0;
    end else begin
      tap_stage1_reg <= accepted & grant_tap;
      tap_stage2_reg <= tap_stage1_reg;
    end
  end

  assign s_apb_cmd_rvalid = m_cmd_rvalid & ~tap_stage2_reg;
  assign s_apb_cmd_rdata  = tap_stage2_reg ? 32'd0 : m_cmd_rdata;
  assign s_apb_cmd_rerr   = m_cmd_rerr & ~tap_stage2_reg;

  assign s_tap_cmd_rvalid = m_cmd_rvalid & tap_stage2_reg;
  assign s_tap_cmd_rdata  = tap_stage2_reg ? m_cmd_rdata : 32'd0;
  assign s_tap_cmd_rerr   = m_cmd_rerr & tap_stage2_reg;

endmodule
