// ============================================================================
// smb_apb_slave.v : APB4 slave onto the command port
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_apb_slave (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [`SMB_PADDR_W-1:0] s_apb_paddr,
    input  wire [            31:0] s_apb_pwdata,
    input  wire [             3:0] s_apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // PPROT is ignored by every register of the block
    input  wire [             2:0] s_apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    s_apb_pready,
    output wire [            31:0] s_apb_prdata,
    output wire                    s_apb_pslverr,

    // command port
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
  // Request capture
  // ==========================================================================
  // APB holds address, data and strobes stable from the setup phase to the
  // end of the transfer, so they are registered in the setup cycle and the
  // command port sees flop outputs instead of the bus pins.
  reg                    write_reg;
  reg [`SMB_PADDR_W-1:0] addr_reg;
  reg [            31:0] wdata_reg;
  reg [             3:0] wstrb_reg;

  wire setup_phase  = s_apb_psel & ~s_apb_penable;
  wire access_phase = s_apb_psel & s_apb_penable;

  always @(posedge clk) begin
    if (setup_phase) begin
      write_reg <= s_apb_pwrite;
      addr_reg  <= s_apb_paddr;
      wdata_reg <= s_apb_pwdata;
      wstrb_reg <= s_apb_pstrb;
    end
  end

  // ==========================================================================
  // Issue tracking
  // ==========================================================================
  reg issued_reg;
  reg issued_next;

  wire accepted = m_cmd_valid & m_cmd_ready;

  always @(*) begin
    issued_next = issued_reg;
    if (accepted) begin
      issued_next = 1'b1;
    end else if (m_cmd_rvalid) begin
      issued_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_reg <= 1'b0;
    end else begin
      issued_reg <= issued_next;
    end
  end

  assign m_cmd_valid = access_phase & ~issued_reg;
  assign m_cmd_write = write_reg;
  assign m_cmd_addr  = addr_reg;
  assign m_cmd_wdata = wdata_reg;
  assign m_cmd_wstrb = wstrb_reg;

  // ==========================================================================
  // Response
  // ==========================================================================
  // The response flops reset one edge after rst_n falls, so the first reset
  // cycle is masked here to keep PREADY low for the whole reset.
  wire response = m_cmd_rvalid & rst_n;

  assign s_apb_pready  = response;
  assign s_apb_pslverr = response & m_cmd_rerr;
  assign s_apb_prdata  = response ? m_cmd_rdata : 32'd0;

endmodule
