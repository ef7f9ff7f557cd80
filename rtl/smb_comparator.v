// ============================================================================
// smb_comparator.v : two-stage read compare and fail capture
// ============================================================================
`include "smb_defs.vh"

module smb_comparator #(
    parameter WIDTH     = 74,
    parameter DATA_W    = 72,
    parameter ADDR_W    = 13,
    parameter ECC_WORDS = 0
) (
    input  wire                                              clk,
    input  wire                                              rst_n,
    input  wire                                              clear,
    input  wire                                              ra_clear,
    input  wire                                              rd_valid,
    input  wire                                              rd_tp_check,
    input  wire                                              rd_ecc,
    input  wire                                              rd_ecc_corr,
    input  wire                                              rd_spare,
    input  wire [                                ADDR_W-1:0] rd_addr,
    input  wire [                                 WIDTH-1:0] rd_expected,
    input  wire [                                 WIDTH-1:0] rd_mask,
    input  wire [                                 WIDTH-1:0] rd_data,
    output wire                                              dyn_fail,
    output wire                                              fail_sticky,
    output wire                                              spare_fail_sticky,
    output wire                                              fail_valid,
    output wire [                                 WIDTH-1:0] fail_vec,
    output wire                                              fail_pass,
    output wire [                                ADDR_W-1:0] fail_addr,
    // classified reads of ECC groups
    output wire                                              ecc_valid,
    output wire [`SMB_ECC_CLASS_W*`SMB_SLOTS(ECC_WORDS)-1:0] ecc_class,
    output wire [`SMB_ECC_CHECK_W*`SMB_SLOTS(ECC_WORDS)-1:0] ecc_syndrome,
    output wire [                                DATA_W-1:0] ecc_fix,
    output wire [                  `SMB_ECC_TOL_COUNT_W-1:0] ecc_tolerated
);

  localparam SPARE_W = WIDTH - DATA_W;
  localparam ECC_SLOTS = `SMB_SLOTS(ECC_WORDS);
  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam CHECK_W = `SMB_ECC_CHECK_W;
  localparam CLASS_W = `SMB_ECC_CLASS_W;
  localparam IDX_W = `SMB_ECC_BIT_IDX_W;

  // ==========================================================================
  // Stage 1 : masked difference
  // ==========================================================================
  reg               diff_valid_reg;
  reg               diff_check_reg;
  reg               diff_ecc_reg;
  reg               diff_corr_reg;
  reg               diff_spare_reg;
  reg  [ADDR_W-1:0] diff_addr_reg;
  reg  [ WIDTH-1:0] diff_reg;

  wire [ WIDTH-1:0] diff_next;

  // The word is registered without a rd_valid gate. Every reader of fail_vec
  // qualifies it with fail_valid or dyn_fail, and the gate cost about three
  // cells per bit.
  assign diff_next = (rd_data ^ rd_expected) & rd_mask;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
      diff_check_reg <= 1'b0;
    end else begin
      diff_valid_reg <= rd_valid;
      diff_check_reg <= rd_tp_check;
    end
  end

  always @(posedge clk) begin
    diff_ecc_reg   <= rd_ecc;
    diff_corr_reg  <= rd_ecc_corr;
    diff_spare_reg <= rd_spare;
    diff_addr_reg  <= rd_addr;
    diff_reg       <= diff_next;
  end

  // ==========================================================================
  // Stage 2 : ECC classes and tolerated cells
  // ==========================================================================
  // miss_vec is the difference with the tolerated cells removed. A
  // transparent ECC read fails by its syndromes alone and logs them.
  wire [WIDTH-1:0] miss_vec;
  wire             tp_miss;
  wire [WIDTH-1:0] tp_vec;

  generate
    if (ECC_WORDS > 0) begin : g_ecc
      localparam CODE_W = ECC_WORDS * WORD_W;

      wire [           CODE_W-1:0] code_diff = diff_reg[CODE_W-1:0];
      wire [           CODE_W-1:0] rest;
      wire [  ECC_WORDS*IDX_W-1:0] index;
      wire [ECC_WORDS*CHECK_W-1:0] syndrome;
      wire [ECC_WORDS*CLASS_W-1:0] code_class;
      wire [        ECC_WORDS-1:0] word_cor;
      wire [        ECC_WORDS-1:0] word_unc;

      genvar w;
      for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_word
        wire [ WORD_W-1:0] failing = code_diff[w*WORD_W+:WORD_W];
        wire [CLASS_W-1:0] tp_class;
        wire [CLASS_W-1:0] std_class;

        // the correction is decoded after the syndrome register
        /* verilator lint_off UNUSEDSIGNAL */
        wire [ WORD_W-1:0] flip;
        /* verilator lint_on UNUSEDSIGNAL */

        smb_ecc_syndrome u_syndrome (
            .word    (failing),
            .syndrome(syndrome[w*CHECK_W+:CHECK_W])
        );

        smb_ecc_decode u_decode (
            .syndrome  (syndrome[w*CHECK_W+:CHECK_W]),
            .code_class(tp_class),
            .flip      (flip)
        );

        smb_ecc_lowest u_lowest (
            .bits (failing),
            .rest (rest[w*WORD_W+:WORD_W]),
            .index(index[w*IDX_W+:IDX_W])
        );

        // a standard group counts the failing bits
        assign std_class = ~(|failing) ? `SMB_ECC_CLEAN :
            ((|rest[w*WORD_W+:WORD_W]) ? `SMB_ECC_UNCORRECTABLE : `SMB_ECC_CORRECTABLE);

        assign code_class[w*CLASS_W+:CLASS_W] = diff_check_reg ? tp_class : std_class;
        assign word_cor[w] = (tp_class == `SMB_ECC_CORRECTABLE);
        assign word_unc[w] = (tp_class == `SMB_ECC_UNCORRECTABLE);
      end

      // tolerated cells, standard main-pass reads with ECC_CORRECT only
      wire tolerate = diff_valid_reg & diff_ecc_reg & diff_corr_reg & ~diff_spare_reg;
      wire [CODE_W-1:0] residual;
      wire [`SMB_ECC_TOL_COUNT_W-1:0] tolerated;

      smb_ecc_tolerate #(
          .ADDR_W(ADDR_W),
          .WORDS (ECC_WORDS)
      ) u_tolerate (
          .clk        (clk),
          .rst_n      (rst_n),
          .ra_clear   (ra_clear),
          .lookup_addr(rd_addr),
          .enable     (tolerate),
          .addr       (diff_addr_reg),
          .failing    (code_diff),
          .rest       (rest),
          .index      (index),
          .residual   (residual),
          .count      (tolerated)
      );

      assign miss_vec = {diff_reg[WIDTH-1:CODE_W], residual};
      assign tp_miss  = diff_check_reg & ((|word_unc) | ((|word_cor) & ~diff_corr_reg));
      assign tp_vec   = {{(WIDTH - ECC_WORDS * CHECK_W) {1'b0}}, syndrome};

      // classes, syndromes and the signature correction of the read
      reg                         ecc_valid_reg;
      reg                         fix_valid_reg;
      reg [ECC_WORDS*CLASS_W-1:0] class_reg;
      reg [ECC_WORDS*CHECK_W-1:0] syndrome_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          ecc_valid_reg <= 1'b0;
          fix_valid_reg <= 1'b0;
        end else begin
          ecc_valid_reg <= (diff_valid_reg & diff_ecc_reg) | diff_check_reg;
          fix_valid_reg <= diff_check_reg & diff_corr_reg;
        end
      end

      always @(posedge clk) begin
        class_reg    <= code_class;
        syndrome_reg <= syndrome;
      end

      wire [CODE_W-1:0] fix;

      for (w = 0; w < ECC_WORDS; w = w + 1) begin : g_fix
        // the class is taken before the register
        /* verilator lint_off UNUSEDSIGNAL */
        wire [CLASS_W-1:0] fix_class;
        /* verilator lint_on UNUSEDSIGNAL */

        smb_ecc_decode u_fix_decode (
            .syndrome  (syndrome_reg[w*CHECK_W+:CHECK_W]),
            .code_class(fix_class),
            .flip      (fix[w*WORD_W+:WORD_W])
        );
      end

      assign ecc_valid     = ecc_valid_reg;
      assign ecc_class     = class_reg;
      assign ecc_syndrome  = syndrome_reg;
      assign ecc_fix       = fix_valid_reg ? fix : {DATA_W{1'b0}};
      assign ecc_tolerated = tolerated;
    end else begin : g_no_ecc
      // no code words, so the ECC inputs stay unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ecc = ^{ra_clear, rd_tp_check, rd_ecc, rd_ecc_corr, diff_check_reg,
                          diff_ecc_reg, diff_corr_reg};
      /* verilator lint_on UNUSEDSIGNAL */

      assign miss_vec      = diff_reg;
      assign tp_miss       = 1'b0;
      assign tp_vec        = {WIDTH{1'b0}};
      assign ecc_valid     = 1'b0;
      assign ecc_class     = {(CLASS_W * ECC_SLOTS) {1'b0}};
      assign ecc_syndrome  = {(CHECK_W * ECC_SLOTS) {1'b0}};
      assign ecc_fix       = {DATA_W{1'b0}};
      assign ecc_tolerated = {`SMB_ECC_TOL_COUNT_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Stage 2 : reduction and fail flags
  // ==========================================================================
  wire data_miss;
  wire spare_miss;

  assign data_miss = diff_valid_reg & (|miss_vec[DATA_W-1:0]);

  generate
    if (SPARE_W > 0) begin : g_spare_bits
      assign spare_miss = diff_valid_reg & (|miss_vec[WIDTH-1:DATA_W]);
    end else begin : g_no_spare_bits
      assign spare_miss = 1'b0;
    end
  endgenerate

  // A main-pass fail needs a data bit. Spare-bit-only and spare-pass
  // mismatches go to the spare flag so an unused bad spare never fails a
  // good instance.
  wire main_fail;
  wire spare_fail;

  assign main_fail  = (data_miss & ~diff_spare_reg) | tp_miss;
  assign spare_fail = (spare_miss & ~data_miss) | ((data_miss | spare_miss) & diff_spare_reg);

  reg               dyn_fail_reg;
  reg               fail_sticky_reg;
  reg               spare_fail_sticky_reg;
  reg               fail_valid_reg;
  reg  [ WIDTH-1:0] fail_vec_reg;
  reg               fail_pass_reg;
  reg  [ADDR_W-1:0] fail_addr_reg;

  wire              dyn_fail_next;
  wire              fail_sticky_next;
  wire              spare_fail_sticky_next;

  // A fail that lands with clear is kept, clear only drops older state.
  assign dyn_fail_next          = data_miss | spare_miss | tp_miss;
  assign fail_sticky_next       = main_fail | (fail_sticky_reg & ~clear);
  assign spare_fail_sticky_next = spare_fail | (spare_fail_sticky_reg & ~clear);

  always @(posedge clk) begin
    if (!rst_n) begin
      dyn_fail_reg          <= 1'b0;
      fail_sticky_reg       <= 1'b0;
      spare_fail_sticky_reg <= 1'b0;
      fail_valid_reg        <= 1'b0;
    end else begin
      dyn_fail_reg          <= dyn_fail_next;
      fail_sticky_reg       <= fail_sticky_next;
      spare_fail_sticky_reg <= spare_fail_sticky_next;
      fail_valid_reg        <= diff_valid_reg;
    end
  end

  // A transparent read reaches the vector only with an ECC check, which a
  // build without code words never has.
  always @(posedge clk) begin
    fail_vec_reg  <= diff_check_reg ? tp_vec : miss_vec;
    fail_pass_reg <= diff_spare_reg ? `SMB_PASS_SPARE : `SMB_PASS_MAIN;
    fail_addr_reg <= diff_addr_reg;
  end

  assign dyn_fail          = dyn_fail_reg;
  assign fail_sticky       = fail_sticky_reg;
  assign spare_fail_sticky = spare_fail_sticky_reg;
  assign fail_valid        = fail_valid_reg;
  assign fail_vec          = fail_vec_reg;
  assign fail_pass         = fail_pass_reg;
  assign fail_addr         = fail_addr_reg;

endmodule
