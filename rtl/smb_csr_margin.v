// ============================================================================
// smb_csr_margin.v : margin tables, gap and step-fail registers
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_csr_margin #(
    parameter NUM_INST = 48
) (
    input wire clk,
    input wire rst_n,

    // presented request
    input  wire [`SMB_PADDR_W-1:2] req_addr,
    input  wire [            31:0] req_wdata,
    input  wire [             3:0] req_wstrb,
    output wire                    hit,
    output wire                    read_only,
    output wire                    lockable,
    output wire                    bad_value,

    // accepted request without refusal, cycle of acceptance
    input  wire        req_read,
    input  wire        req_write,
    // word read for the request, cycle after acceptance
    output wire [31:0] rd_word,

    // configuration
    output wire [`SMB_NUM_SHAPES*`SMB_MARGIN_TABLE_W-1:0] cfg_margin,
    output wire [                     `SMB_MGN_GAP_W-1:0] cfg_margin_gap,

    // step-fail bits, instance i at 4i+3:4i
    input wire [NUM_INST*`SMB_MARGIN_STEPS-1:0] st_margin_fail
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam ADDR_W     = `SMB_PADDR_W;
  localparam WORD_LO    = 2;
  localparam WORD_W     = 32;
  localparam NUM_SHAPES = `SMB_NUM_SHAPES;
  localparam SHAPE_W    = $clog2(NUM_SHAPES);
  localparam TABLE_W    = `SMB_MARGIN_TABLE_W;
  localparam GAP_W      = `SMB_MGN_GAP_W;
  localparam FAIL_N     = `SMB_REG_MARGIN_FAIL_N;
  localparam FAIL_IDX_W = $clog2(FAIL_N);
  localparam FAIL_ALL_W = FAIL_N * WORD_W;
  localparam FAIL_USE_W = NUM_INST * `SMB_MARGIN_STEPS;

  localparam FAIL_SPAN  = WORD_LO + FAIL_IDX_W;
  localparam TABLE_SPAN = WORD_LO + SHAPE_W;

  localparam [ADDR_W-1:0] FAIL_BASE  = `SMB_REG_MARGIN_FAIL;
  localparam [ADDR_W-1:0] TABLE_BASE = `SMB_REG_MARGIN_BASE;
  localparam [ADDR_W-1:0] GAP_ADDR   = `SMB_REG_MARGIN_GAP;

  localparam [GAP_W-1:0] GAP_MIN   = `SMB_MGN_GAP_MIN;
  localparam [GAP_W-1:0] GAP_MAX   = `SMB_MGN_GAP_MAX;
  localparam [GAP_W-1:0] GAP_RESET = `SMB_MGN_GAP_RESET;

  // ==========================================================================
  // Decode and refusals
  // ==========================================================================
  wire hit_fail  = (req_addr[ADDR_W-1:FAIL_SPAN] == FAIL_BASE[ADDR_W-1:FAIL_SPAN]);
  wire hit_table = (req_addr[ADDR_W-1:TABLE_SPAN] == TABLE_BASE[ADDR_W-1:TABLE_SPAN]);
  wire hit_gap   = (req_addr == GAP_ADDR[ADDR_W-1:WORD_LO]);

  wire [   SHAPE_W-1:0] shape_idx = req_addr[WORD_LO+:SHAPE_W];
  wire [NUM_SHAPES-1:0] shape_onehot = {{(NUM_SHAPES - 1) {1'b0}}, 1'b1} << shape_idx;

  // MARGIN[s] takes any value. The gap sits in byte 0, so an unstrobed
  // byte keeps the stored, legal value.
  wire [GAP_W-1:0] gap_new = req_wdata[GAP_W-1:0];

  assign hit       = hit_fail | hit_table | hit_gap;
  assign read_only = hit_fail;
  assign lockable  = hit_table | hit_gap;
  assign bad_value = hit_gap & req_wstrb[0] & ((gap_new < GAP_MIN) | (gap_new > GAP_MAX));

  // ==========================================================================
  // MARGIN and MARGIN_GAP
  // ==========================================================================
  reg [NUM_SHAPES*TABLE_W-1:0] table_reg;
  reg [             GAP_W-1:0] gap_reg;

  always @(posedge clk) begin : table_write
    integer s;
    integer b;
    if (!rst_n) begin
      table_reg <= {(NUM_SHAPES * TABLE_W) {1'b0}};
    end else begin
      for (s = 0; s < NUM_SHAPES; s = s + 1) begin
        for (b = 0; b < TABLE_W / 8; b = b + 1) begin
          if (req_write & hit_table & shape_onehot[s] & req_wstrb[b]) begin
            table_reg[s*TABLE_W+8*b+:8] <= req_wdata[8*b+:8];
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      gap_reg <= GAP_RESET;
    end else if (req_write & hit_gap & req_wstrb[0]) begin
      gap_reg <= gap_new;
    end
  end

  assign cfg_margin     = table_reg;
  assign cfg_margin_gap = gap_reg;

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg                  rsp_fail_reg;
  reg                  rsp_table_reg;
  reg                  rsp_gap_reg;
  reg [FAIL_IDX_W-1:0] rsp_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_fail_reg  <= 1'b0;
      rsp_table_reg <= 1'b0;
      rsp_gap_reg   <= 1'b0;
    end else begin
      rsp_fail_reg  <= req_read & hit_fail;
      rsp_table_reg <= req_read & hit_table;
      rsp_gap_reg   <= req_read & hit_gap;
    end
  end

  always @(posedge clk) begin
    if (req_read) begin
      rsp_idx_reg <= req_addr[WORD_LO+:FAIL_IDX_W];
    end
  end

  // Bits of instances that the configuration does not build read zero.
  wire [FAIL_ALL_W-1:0] fail_all;

  generate
    if (FAIL_USE_W < FAIL_ALL_W) begin : g_fail_pad
      assign fail_all = {{(FAIL_ALL_W - FAIL_USE_W) {1'b0}}, st_margin_fail};
    end else begin : g_fail_full
      assign fail_all = st_margin_fail;
    end
  endgenerate

  wire [   SHAPE_W-1:0] rsp_shape = rsp_idx_reg[SHAPE_W-1:0];
  wire [    WORD_W-1:0] fail_word = fail_all[rsp_idx_reg*WORD_W+:WORD_W];
  wire [   TABLE_W-1:0] table_word = table_reg[rsp_shape*TABLE_W+:TABLE_W];

  assign rd_word = ({WORD_W{rsp_fail_reg}} & fail_word) |
                   ({WORD_W{rsp_table_reg}} & {{(WORD_W - TABLE_W) {1'b0}}, table_word}) |
                   ({WORD_W{rsp_gap_reg}} & {{(WORD_W - GAP_W) {1'b0}}, gap_reg});

endmodule
