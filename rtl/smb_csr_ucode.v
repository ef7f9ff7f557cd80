// ============================================================================
// smb_csr_ucode.v : microcode access, byte merge and reset clear
// ============================================================================
`include "smb_defs.vh"

module smb_csr_ucode #(
    parameter NUM_CTRL = `SMB_NUM_CTRL
) (
    input wire clk,
    input wire rst_n,

    // accepted request, cycle of acceptance
    input wire                      req_read,
    input wire                      req_write,
    input wire [   `SMB_CTRL_W-1:0] req_ctrl,
    input wire [`SMB_UC_ADDR_W-1:0] req_word,
    input wire [     `SMB_UC_W-1:0] req_wdata,
    input wire [   `SMB_UC_W/8-1:0] req_wstrb,

    // merge in progress, command port must stall
    output wire                 busy,
    // word read for the request, cycle after acceptance
    output wire [`SMB_UC_W-1:0] rd_word,

    // controller microcode stores
    output reg  [          NUM_CTRL-1:0] ucode_wr_en,
    output reg  [    `SMB_UC_ADDR_W-1:0] ucode_wr_addr,
    output reg  [         `SMB_UC_W-1:0] ucode_wr_data,
    output wire [          NUM_CTRL-1:0] ucode_rd_en,
    output wire [    `SMB_UC_ADDR_W-1:0] ucode_rd_addr,
    input  wire [NUM_CTRL*`SMB_UC_W-1:0] ucode_rd_data
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam CTRL_W    = `SMB_CTRL_W;
  localparam DEPTH     = `SMB_UC_DEPTH;
  localparam UC_ADDR_W = `SMB_UC_ADDR_W;
  localparam WORD_W    = `SMB_UC_W;
  localparam STRB_W    = WORD_W / 8;
  localparam PTR_W     = UC_ADDR_W + 1;
  localparam FLAG_W    = $clog2(NUM_CTRL * DEPTH);

  localparam [NUM_CTRL-1:0] CTRL_ONE = 1;

  // ==========================================================================
  // Reset clear
  // ==========================================================================
  // The stores are plain arrays, so zeros are written to every word in the
  // 64 cycles after reset to give the microcode its reset value. A word that
  // the command port writes before the clear reaches it is marked and then
  // skipped, and a read of a word not yet cleared returns zero.
  reg [         PTR_W-1:0] clear_ptr_reg;
  reg [         PTR_W-1:0] clear_ptr_next;
  reg [NUM_CTRL*DEPTH-1:0] written_reg;
  reg [NUM_CTRL*DEPTH-1:0] written_next;

  wire                 clearing   = ~clear_ptr_reg[PTR_W-1];
  wire [UC_ADDR_W-1:0] clear_word = clear_ptr_reg[PTR_W-2:0];

  // ==========================================================================
  // Request stage
  // ==========================================================================
  reg                 pend_write_reg;
  reg                 pend_zero_reg;
  reg [   CTRL_W-1:0] pend_ctrl_reg;
  reg [UC_ADDR_W-1:0] pend_word_reg;
  reg [   WORD_W-1:0] pend_wdata_reg;
  reg [   STRB_W-1:0] pend_wstrb_reg;

  wire req_any = req_read | req_write;

  // written flag of a controller and word
  wire [FLAG_W-1:0] req_flag;
  wire [FLAG_W-1:0] pend_flag;

  generate
    if (NUM_CTRL > 1) begin : g_flag_ctrl
      assign req_flag  = {req_ctrl[FLAG_W-UC_ADDR_W-1:0], req_word};
      assign pend_flag = {pend_ctrl_reg[FLAG_W-UC_ADDR_W-1:0], pend_word_reg};
    end else begin : g_flag_word
      assign req_flag  = req_word;
      assign pend_flag = pend_word_reg;
    end
  endgenerate

  wire req_written   = written_reg[req_flag];
  wire req_uncleared = clearing & ({1'b0, req_word} >= clear_ptr_reg) & ~req_written;

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_write_reg <= 1'b0;
      pend_zero_reg  <= 1'b0;
    end else begin
      pend_write_reg <= req_write;
      pend_zero_reg  <= req_uncleared;
    end
  end

  always @(posedge clk) begin
    if (req_any) begin
      pend_ctrl_reg  <= req_ctrl;
      pend_word_reg  <= req_word;
      pend_wdata_reg <= req_wdata;
      pend_wstrb_reg <= req_wstrb;
    end
  end

  assign busy = pend_write_reg;

  // ==========================================================================
  // Read port
  // ==========================================================================
  // Writes read the old word too, because the store has no byte enables.
  assign ucode_rd_en   = req_any ? (CTRL_ONE << req_ctrl) : {NUM_CTRL{1'b0}};
  assign ucode_rd_addr = req_word;

  wire [WORD_W-1:0] store_word = ucode_rd_data[pend_ctrl_reg*WORD_W+:WORD_W];

  assign rd_word = pend_zero_reg ? {WORD_W{1'b0}} : store_word;

  // ==========================================================================
  // Byte merge
  // ==========================================================================
  reg [WORD_W-1:0] byte_mask;

  always @(*) begin : strobe_expand
    integer b;
    for (b = 0; b < STRB_W; b = b + 1) begin
      byte_mask[8*b+:8] = {8{pend_wstrb_reg[b]}};
    end
  end

  wire [WORD_W-1:0] merged_word = (rd_word & ~byte_mask) | (pend_wdata_reg & byte_mask);

  // ==========================================================================
  // Write port
  // ==========================================================================
  wire [NUM_CTRL-1:0] clear_skip;

  genvar g;
  generate
    for (g = 0; g < NUM_CTRL; g = g + 1) begin : g_skip
      wire [DEPTH-1:0] written = written_reg[g*DEPTH+:DEPTH];

      assign clear_skip[g] = written[clear_word];
    end
  endgenerate

  // The merge write owns the port in its cycle and the clear waits for it.

  always @(*) begin
    ucode_wr_en   = {NUM_CTRL{1'b0}};
    ucode_wr_addr = clear_word;
    ucode_wr_data = {WORD_W{1'b0}};
    if (pend_write_reg) begin
      ucode_wr_en   = CTRL_ONE << pend_ctrl_reg;
      ucode_wr_addr = pend_word_reg;
      ucode_wr_data = merged_word;
    end else if (clearing) begin
      ucode_wr_en = ~clear_skip;
    end
  end

  always @(*) begin
    clear_ptr_next = clear_ptr_reg;
    written_next   = written_reg;
    if (clearing & ~pend_write_reg) begin
      clear_ptr_next = clear_ptr_reg + 1'b1;
    end
    if (pend_write_reg & clearing) begin
      written_next[pend_flag] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_ptr_reg <= {PTR_W{1'b0}};
      written_reg   <= {(NUM_CTRL * DEPTH) {1'b0}};
    end else begin
      clear_ptr_reg <= clear_ptr_next;
      written_reg   <= written_next;
    end
  end

endmodule
