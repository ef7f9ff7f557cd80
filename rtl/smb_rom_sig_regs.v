// ============================================================================
// smb_rom_sig_regs.v : ROM signature register block
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_rom_sig_regs #(
    parameter NUM_D = `SMB_FULL_NUM_D
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // block port
    input  wire                         blk_req,
    input  wire                         blk_write,
    input  wire [  `SMB_BLK_ADDR_W-1:0] blk_addr,
    input  wire [                 31:0] blk_wdata,
    input  wire [                  3:0] blk_wstrb,
    input  wire                         blk_lock,
    output wire                         blk_err,
    output wire [                 31:0] blk_rdata,
    // signatures, ROM r in slot r
    output wire [NUM_D*`SMB_MISR_W-1:0] exp_sig,
    input  wire [NUM_D*`SMB_MISR_W-1:0] sig
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam WORD_W = 32;
  localparam STRB_W = 4;
  localparam MISR_W = `SMB_MISR_W;
  localparam BLK_W = `SMB_BLK_ADDR_W;

  // four words per ROM
  localparam REG_W = 2;
  localparam ROM_W = BLK_W - REG_W;

  localparam [`SMB_PADDR_W-1:0] OFF_EXP_LO = `SMB_MREG_EXP_SIG_LO;
  localparam [`SMB_PADDR_W-1:0] OFF_EXP_HI = `SMB_MREG_EXP_SIG_HI;
  localparam [`SMB_PADDR_W-1:0] OFF_SIG_LO = `SMB_MREG_SIG_LO;

  localparam [REG_W-1:0] R_EXP_LO = OFF_EXP_LO[REG_W+1:2];
  localparam [REG_W-1:0] R_EXP_HI = OFF_EXP_HI[REG_W+1:2];
  localparam [REG_W-1:0] R_SIG_LO = OFF_SIG_LO[REG_W+1:2];

  // ==========================================================================
  // Decode and refusals
  // ==========================================================================
  wire [ROM_W-1:0] rom_idx = blk_addr[BLK_W-1:REG_W];
  wire [REG_W-1:0] reg_idx = blk_addr[REG_W-1:0];

  wire             mapped = ({{(32 - ROM_W) {1'b0}}, rom_idx} < NUM_D);
  wire             is_exp = (reg_idx == R_EXP_LO) | (reg_idx == R_EXP_HI);

  // EXP_SIG is locked during a run, SIG is read-only
  assign blk_err = ~mapped | (blk_write & (~is_exp | blk_lock));

  wire [WORD_W-1:0] wmask;

  genvar b;
  generate
    for (b = 0; b < STRB_W; b = b + 1) begin : g_wmask
      assign wmask[8*b+:8] = {8{blk_wstrb[b]}};
    end
  endgenerate

  wire wr_ok = blk_req & blk_write & ~blk_err;

  // ==========================================================================
  // Expected signatures
  // ==========================================================================
  reg [NUM_D*MISR_W-1:0] exp_sig_reg;

  always @(posedge clk) begin : exp_write
    integer r;
    if (!rst_n) begin
      exp_sig_reg <= {(NUM_D * MISR_W) {1'b0}};
    end else if (wr_ok) begin
      for (r = 0; r < NUM_D; r = r + 1) begin
        if (rom_idx == r[ROM_W-1:0]) begin
          if (reg_idx == R_EXP_LO) begin
            exp_sig_reg[r*MISR_W+:WORD_W] <= (exp_sig_reg[r*MISR_W+:WORD_W] & ~wmask) |
                                             (blk_wdata & wmask);
          end
          if (reg_idx == R_EXP_HI) begin
            exp_sig_reg[r*MISR_W+WORD_W+:WORD_W] <=
                (exp_sig_reg[r*MISR_W+WORD_W+:WORD_W] & ~wmask) | (blk_wdata & wmask);
          end
        end
      end
    end
  end

  assign exp_sig = exp_sig_reg;

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg [WORD_W-1:0] read_word;
  reg [WORD_W-1:0] rdata_reg;

  always @(*) begin : read_mux
    integer r;
    read_word = {WORD_W{1'b0}};
    for (r = 0; r < NUM_D; r = r + 1) begin
      if (rom_idx == r[ROM_W-1:0]) begin
        case (reg_idx)
          R_EXP_LO: read_word = exp_sig_reg[r*MISR_W+:WORD_W];
          R_EXP_HI: read_word = exp_sig_reg[r*MISR_W+WORD_W+:WORD_W];
          R_SIG_LO: read_word = sig[r*MISR_W+:WORD_W];
          // SIG_HI
          default:  read_word = sig[r*MISR_W+WORD_W+:WORD_W];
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
