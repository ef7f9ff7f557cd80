// ============================================================================
// smb_ecc_count.v : ECC read counts and first-error capture
// ============================================================================
`include "smb_defs.vh"

module smb_ecc_count #(
    parameter ADDR_W = 13,
    parameter WORDS  = 1
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              clear,
    // classified read
    input  wire                              valid,
    input  wire [WORDS*`SMB_ECC_CLASS_W-1:0] code_class,
    input  wire [WORDS*`SMB_ECC_CHECK_W-1:0] syndrome,
    input  wire                              pass,
    input  wire [                ADDR_W-1:0] addr,
    // register words
    output wire [                      31:0] ecc_count,
    output wire [                      31:0] ecc_capture,
    output wire [                      15:0] ecc_syndrome
);

  localparam CLASS_W = `SMB_ECC_CLASS_W;
  localparam CHECK_W = `SMB_ECC_CHECK_W;
  localparam COUNT_W = `SMB_ECC_COUNT_W;
  localparam MAX_WORDS = `SMB_ECC_MAX_WORDS;

  // ==========================================================================
  // Read class
  // ==========================================================================
  reg read_correctable;
  reg read_uncorrectable;

  always @(*) begin : read_class
    integer w;
    read_correctable   = 1'b0;
    read_uncorrectable = 1'b0;
    for (w = 0; w < WORDS; w = w + 1) begin
      read_correctable   = read_correctable |
          (code_class[w*CLASS_W+:CLASS_W] == `SMB_ECC_CORRECTABLE);
      read_uncorrectable = read_uncorrectable |
          (code_class[w*CLASS_W+:CLASS_W] == `SMB_ECC_UNCORRECTABLE);
    end
  end

  wire               count_unc = valid & read_uncorrectable;
  wire               count_cor = valid & read_correctable & ~read_uncorrectable;

  // ==========================================================================
  // Counts
  // ==========================================================================
  // A read that lands with clear is counted, clear only drops older counts.
  reg  [COUNT_W-1:0] cor_count_reg;
  reg  [COUNT_W-1:0] unc_count_reg;

  wire [COUNT_W-1:0] cor_base = clear ? {COUNT_W{1'b0}} : cor_count_reg;
  wire [COUNT_W-1:0] unc_base = clear ? {COUNT_W{1'b0}} : unc_count_reg;
  wire               cor_step = count_cor & ~(&cor_base);
  wire               unc_step = count_unc & ~(&unc_base);

  always @(posedge clk) begin
    if (!rst_n) begin
      cor_count_reg <= {COUNT_W{1'b0}};
      unc_count_reg <= {COUNT_W{1'b0}};
    end else begin
      cor_count_reg <= cor_base + {{(COUNT_W - 1) {1'b0}}, cor_step};
      unc_count_reg <= unc_base + {{(COUNT_W - 1) {1'b0}}, unc_step};
    end
  end

  // ==========================================================================
  // Capture
  // ==========================================================================
  // The first read that is not clean is taken. An uncorrectable read replaces
  // a captured correctable one, after which the capture stays.
  reg                      cap_valid_reg;
  reg                      cap_unc_reg;
  reg                      cap_pass_reg;
  reg  [       ADDR_W-1:0] cap_addr_reg;
  reg  [WORDS*CLASS_W-1:0] cap_class_reg;
  reg  [WORDS*CHECK_W-1:0] cap_syndrome_reg;

  wire                     cap_valid_base = cap_valid_reg & ~clear;
  wire                     cap_unc_base = cap_unc_reg & ~clear;
  wire                     take = (count_cor & ~cap_valid_base) | (count_unc & ~cap_unc_base);

  always @(posedge clk) begin
    if (!rst_n) begin
      cap_valid_reg    <= 1'b0;
      cap_unc_reg      <= 1'b0;
      cap_pass_reg     <= 1'b0;
      cap_addr_reg     <= {ADDR_W{1'b0}};
      cap_class_reg    <= {(WORDS * CLASS_W) {1'b0}};
      cap_syndrome_reg <= {(WORDS * CHECK_W) {1'b0}};
    end else if (take) begin
      cap_valid_reg    <= 1'b1;
      cap_unc_reg      <= count_unc;
      cap_pass_reg     <= pass;
      cap_addr_reg     <= addr;
      cap_class_reg    <= code_class;
      cap_syndrome_reg <= syndrome;
    end else if (clear) begin
      cap_valid_reg    <= 1'b0;
      cap_unc_reg      <= 1'b0;
      cap_pass_reg     <= 1'b0;
      cap_addr_reg     <= {ADDR_W{1'b0}};
      cap_class_reg    <= {(WORDS * CLASS_W) {1'b0}};
      cap_syndrome_reg <= {(WORDS * CHECK_W) {1'b0}};
    end
  end

  // ==========================================================================
  // Register words
  // ==========================================================================
  localparam CAP_ADDR_W = 13;

  wire [       CAP_ADDR_W-1:0] cap_addr_word = {{(CAP_ADDR_W - ADDR_W) {1'b0}}, cap_addr_reg};
  wire [MAX_WORDS*CLASS_W-1:0] cap_class_word;
  wire [MAX_WORDS*CHECK_W-1:0] cap_syndrome_word;

  generate
    if (WORDS < MAX_WORDS) begin : g_pad
      assign cap_class_word    = {{((MAX_WORDS - WORDS) * CLASS_W) {1'b0}}, cap_class_reg};
      assign cap_syndrome_word = {{((MAX_WORDS - WORDS) * CHECK_W) {1'b0}}, cap_syndrome_reg};
    end else begin : g_full
      assign cap_class_word    = cap_class_reg;
      assign cap_syndrome_word = cap_syndrome_reg;
    end
  endgenerate

  assign ecc_count    = {unc_count_reg, cor_count_reg};
  assign ecc_capture  = {cap_valid_reg, 11'd0, cap_class_word, 2'd0, cap_pass_reg, cap_addr_word};
  assign ecc_syndrome = cap_syndrome_word;

endmodule
