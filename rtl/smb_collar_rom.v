// ============================================================================
// smb_collar_rom.v : test and functional collar of a ROM
// ============================================================================
`include "smb_defs.vh"

module smb_collar_rom #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter DATA_W   = 64,
    parameter ADDR_W   = 12
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_sel,
    input  wire [           `SMB_CTRL_W-1:0] ctrl_sel,
    input  wire                              repair_ready,
    input  wire                              scan_mode,
    // lane buses of the controllers
    input  wire [              NUM_CTRL-1:0] s_lane_valid,
    input  wire [              NUM_CTRL-1:0] s_lane_we,
    input  wire [       NUM_CTRL*ADDR_W-1:0] s_lane_addr,
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_set,
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_exit,
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_end,
    input  wire [NUM_CTRL*`SMB_MARGIN_W-1:0] s_lane_mgn_value,
    input  wire [  NUM_CTRL*`SMB_STEP_W-1:0] s_lane_mgn_step,
    input  wire [        `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    // functional port
    input  wire                              s_func_ce,
    input  wire [                ADDR_W-1:0] s_func_addr,
    output wire [                DATA_W-1:0] s_func_rdata,
    input  wire [         `SMB_MARGIN_W-1:0] s_func_margin,
    // macro port
    output wire                              m_mem_ce,
    output wire [                ADDR_W-1:0] m_mem_addr,
    input  wire [                DATA_W-1:0] m_mem_rdata,
    output wire [         `SMB_MARGIN_W-1:0] m_mem_margin,
    output wire                              mgn_busy,
    // test read data
    output wire                              test_rd_valid,
    output wire [                DATA_W-1:0] test_rdata,
    output wire                              misr_step_end,
    output wire [           `SMB_STEP_W-1:0] misr_step
);

  // ==========================================================================
  // Lane select
  // ==========================================================================
  // A group names only a built controller, so the select keeps just the
  // bits that address one.
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  wire [SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];
  wire              lane_valid;
  wire              lane_we;
  wire [ADDR_W-1:0] lane_addr;

  assign lane_valid = s_lane_valid[slot];
  assign lane_we    = s_lane_we[slot];
  assign lane_addr  = s_lane_addr[slot*ADDR_W+:ADDR_W];

  wire                   lane_step_end = s_lane_mgn_end[slot];
  wire [`SMB_STEP_W-1:0] lane_step = s_lane_mgn_step[slot*`SMB_STEP_W+:`SMB_STEP_W];

  // ==========================================================================
  // Macro input register
  // ==========================================================================
  reg                    mem_ce_reg;
  reg                    mem_test_rd_reg;
  reg                    mem_step_end_reg;
  reg  [     ADDR_W-1:0] mem_addr_reg;
  reg  [`SMB_STEP_W-1:0] mem_step_reg;

  reg                    mem_ce_next;
  reg                    mem_test_rd_next;
  reg                    mem_step_end_next;
  reg  [     ADDR_W-1:0] mem_addr_next;

  // Test writes leave the ROM idle. In scan mode the register loads every
  // functional request for the scan chain to observe. Functional requests
  // are dropped while the margin pins are owned.
  wire                   margin_own;
  wire                   func_enable = (repair_ready | scan_mode) & ~margin_own;

  always @(*) begin
    if (test_sel) begin
      mem_ce_next       = lane_valid & ~lane_we;
      mem_test_rd_next  = lane_valid & ~lane_we;
      mem_step_end_next = lane_step_end;
      mem_addr_next     = lane_addr;
    end else begin
      mem_ce_next       = func_enable & s_func_ce;
      mem_test_rd_next  = 1'b0;
      mem_step_end_next = 1'b0;
      mem_addr_next     = s_func_addr;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_ce_reg       <= 1'b0;
      mem_test_rd_reg  <= 1'b0;
      mem_step_end_reg <= 1'b0;
    end else begin
      mem_ce_reg       <= mem_ce_next;
      mem_test_rd_reg  <= mem_test_rd_next;
      mem_step_end_reg <= mem_step_end_next;
    end
  end

  always @(posedge clk) begin
    mem_addr_reg <= mem_addr_next;
    mem_step_reg <= lane_step;
  end

  // The enable is gated after the register because scan shifting loads it
  // with arbitrary values. A ROM has no write data, so every isolation mode
  // returns zero.
  assign m_mem_ce     = mem_ce_reg & ~scan_mode;
  assign m_mem_addr   = mem_addr_reg;

  assign s_func_rdata = scan_mode ? {DATA_W{1'b0}} : m_mem_rdata;

  // ==========================================================================
  // Margin pins
  // ==========================================================================
  smb_margin_pin #(
      .NUM_CTRL(NUM_CTRL)
  ) u_margin_pin (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_sel        (test_sel),
      .ctrl_sel        (ctrl_sel),
      .s_lane_mgn_set  (s_lane_mgn_set),
      .s_lane_mgn_exit (s_lane_mgn_exit),
      .s_lane_mgn_value(s_lane_mgn_value),
      .cfg_margin_gap  (cfg_margin_gap),
      .s_func_margin   (s_func_margin),
      .op_next         (mem_ce_next),
      .m_mem_margin    (m_mem_margin),
      .mgn_busy        (margin_own)
  );

  assign mgn_busy = margin_own;

  // ==========================================================================
  // Test read data
  // ==========================================================================
  // The step end of a main-pass END follows the read stream one stage after
  // the pins, so the MISR sees it after the step's last read and before the
  // next step's first.
  reg                   rd_valid_reg;
  reg                   rd_step_end_reg;
  reg [`SMB_STEP_W-1:0] rd_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg    <= 1'b0;
      rd_step_end_reg <= 1'b0;
    end else begin
      rd_valid_reg    <= mem_test_rd_reg;
      rd_step_end_reg <= mem_step_end_reg;
    end
  end

  always @(posedge clk) begin
    rd_step_reg <= mem_step_reg;
  end

  assign test_rd_valid = rd_valid_reg;
  assign test_rdata    = m_mem_rdata;
  assign misr_step_end = rd_step_end_reg;
  assign misr_step     = rd_step_reg;

endmodule
