// ============================================================================
// smb_ecc_regs.v : ECC count and capture register block
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_ecc_regs #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // block port
    input  wire                           blk_req,
    input  wire                           blk_write,
    input  wire [`SMB_ECC_BLK_ADDR_W-1:0] blk_addr,
    output wire                           blk_err,
    output wire [                   31:0] blk_rdata,
    // collar results, instance 0 of each shape in the low bits
    input  wire [           NUM_A*32-1:0] ecc_count_a,
    input  wire [           NUM_A*32-1:0] ecc_capture_a,
    input  wire [           NUM_A*16-1:0] ecc_syndrome_a,
    input  wire [            NUM_A*3-1:0] ecc_tolerated_a,
    input  wire [           NUM_B*32-1:0] ecc_count_b,
    input  wire [           NUM_B*32-1:0] ecc_capture_b,
    input  wire [           NUM_B*16-1:0] ecc_syndrome_b,
    input  wire [            NUM_B*3-1:0] ecc_tolerated_b
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam WORD_W = 32;
  localparam SYN_W = 2 * `SMB_ECC_CHECK_W;
  localparam TOL_W = `SMB_ECC_TOL_COUNT_W;
  localparam BLK_W = `SMB_ECC_BLK_ADDR_W;
  localparam REG_W = `SMB_ECC_REG_W;
  localparam INST_W = BLK_W - REG_W;
  localparam NUM_AB = NUM_A + NUM_B;

  // shapes without code words keep their collars' ECC outputs out of the map
  localparam HAS_A = (`SMB_ECC_WORDS(`SMB_A_DATA_W) > 0);
  localparam HAS_B = (`SMB_ECC_WORDS(`SMB_B_DATA_W) > 0);

  // ==========================================================================
  // Decode and refusals
  // ==========================================================================
  // Every offset of the block reads, zero where no instance of shape A or B
  // sits, and every write is refused.
  wire [INST_W-1:0] inst_idx = blk_addr[BLK_W-1:REG_W];
  wire [ REG_W-1:0] reg_idx = blk_addr[REG_W-1:0];

  assign blk_err = blk_write;

  // ==========================================================================
  // Per-instance words
  // ==========================================================================
  reg [NUM_AB*WORD_W-1:0] count_word;
  reg [NUM_AB*WORD_W-1:0] capture_word;
  reg [NUM_AB*WORD_W-1:0] syndrome_word;
  reg [NUM_AB*WORD_W-1:0] tolerated_word;

  always @(*) begin : instance_words
    integer i;
    count_word     = {(NUM_AB * WORD_W) {1'b0}};
    capture_word   = {(NUM_AB * WORD_W) {1'b0}};
    syndrome_word  = {(NUM_AB * WORD_W) {1'b0}};
    tolerated_word = {(NUM_AB * WORD_W) {1'b0}};
    for (i = 0; i < NUM_A; i = i + 1) begin
      if (HAS_A) begin
        count_word[i*WORD_W+:WORD_W]    = ecc_count_a[i*WORD_W+:WORD_W];
        capture_word[i*WORD_W+:WORD_W]  = ecc_capture_a[i*WORD_W+:WORD_W];
        syndrome_word[i*WORD_W+:SYN_W]  = ecc_syndrome_a[i*SYN_W+:SYN_W];
        tolerated_word[i*WORD_W+:TOL_W] = ecc_tolerated_a[i*TOL_W+:TOL_W];
      end
    end
    for (i = 0; i < NUM_B; i = i + 1) begin
      if (HAS_B) begin
        count_word[(NUM_A+i)*WORD_W+:WORD_W]    = ecc_count_b[i*WORD_W+:WORD_W];
        capture_word[(NUM_A+i)*WORD_W+:WORD_W]  = ecc_capture_b[i*WORD_W+:WORD_W];
        syndrome_word[(NUM_A+i)*WORD_W+:SYN_W]  = ecc_syndrome_b[i*SYN_W+:SYN_W];
        tolerated_word[(NUM_A+i)*WORD_W+:TOL_W] = ecc_tolerated_b[i*TOL_W+:TOL_W];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg [WORD_W-1:0] read_word;
  reg [WORD_W-1:0] rdata_reg;

  always @(*) begin : read_mux
    integer i;
    read_word = {WORD_W{1'b0}};
    for (i = 0; i < NUM_AB; i = i + 1) begin
      if (inst_idx == i[INST_W-1:0]) begin
        case (reg_idx)
          `SMB_ECC_REG_COUNT:    read_word = count_word[i*WORD_W+:WORD_W];
          `SMB_ECC_REG_CAPTURE:  read_word = capture_word[i*WORD_W+:WORD_W];
          `SMB_ECC_REG_SYNDROME: read_word = syndrome_word[i*WORD_W+:WORD_W];
          default:               read_word = tolerated_word[i*WORD_W+:WORD_W];
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {WORD_W{1'b0}};
    end else if (blk_req & ~blk_write) begin
      rdata_reg <= read_word;
    end
  end

  assign blk_rdata = rdata_reg;

endmodule
