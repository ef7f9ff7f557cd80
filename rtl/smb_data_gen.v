// ============================================================================
// smb_data_gen.v : lane data code, LFSR and issue register
// ============================================================================
`include "smb_defs.vh"
`include "smb_ecc_h.vh"

module smb_data_gen #(
    parameter ADDR_W    = 13,
    parameter BG_LIST_W = 32,
    parameter TWO_PORT  = 0,
    parameter ECC_WORDS = 0,
    // derived, check bits of the lane
    parameter CHK_W     = `SMB_ECC_CHECK_W * `SMB_SLOTS(ECC_WORDS)
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort,
    input  wire                      init,
    input  wire                      stall,
    // lane configuration
    input  wire [   `SMB_LFSR_W-1:0] seed,
    input  wire [     BG_LIST_W-1:0] bg_list,
    input  wire                      mirror,
    input  wire                      scr_row,
    input  wire                      scr_col,
    input  wire                      solid_only,
    input  wire                      transparent,
    input  wire                      ecc,
    // address stage
    input  wire                      stage2_valid,
    input  wire                      stage2_we,
    input  wire                      stage2_invert,
    input  wire [ `SMB_OP_IDX_W-1:0] stage2_index,
    input  wire [        ADDR_W-1:0] stage2_addr,
    input  wire                      stage2_prow_odd,
    input  wire                      stage2_col_odd,
    input  wire                      stage2_pass,
    input  wire [ `SMB_BG_IDX_W-1:0] stage2_bg,
    input  wire [`SMB_UC_ADDR_W-1:0] stage2_instr,
    input  wire                      stage2_loop_step,
    input  wire                      stage2_pass_end,
    input  wire                      stage2_main_end,
    input  wire                      stage2_rd_en,
    input  wire [        ADDR_W-1:0] stage2_rd_addr,
    input  wire                      stage2_rd_prow_odd,
    input  wire                      stage2_rd_col_odd,
    input  wire                      stage2_rd_invert,
    // issue register
    output wire                      issue_valid,
    output wire                      issue_we,
    output wire                      issue_spare,
    output wire [        ADDR_W-1:0] issue_addr,
    output wire                      issue_lfsr_sel,
    output wire                      issue_x_even,
    output wire                      issue_x_odd,
    output wire [   `SMB_LFSR_W-1:0] issue_lfsr,
    output wire [         CHK_W-1:0] issue_chk,
    output wire                      issue_pass,
    output wire [ `SMB_BG_IDX_W-1:0] issue_bg,
    output wire [`SMB_UC_ADDR_W-1:0] issue_instr,
    output wire [ `SMB_OP_IDX_W-1:0] issue_index,
    output wire                      issue_pass_end,
    output wire                      issue_main_end,
    output wire                      issue_rd_en,
    output wire [        ADDR_W-1:0] issue_rd_addr,
    output wire                      issue_rd_x_even,
    output wire                      issue_rd_x_odd
);

  // --------------------------------------------------------------------------
  // LFSR
  // --------------------------------------------------------------------------
  localparam LW = `SMB_LFSR_W;

  reg [LW-1:0] lfsr_reg;

  wire [LW-1:0] lfsr_start = (seed == {LW{1'b0}}) ? `SMB_LFSR_ZERO_SEED : seed;
  wire [LW-1:0] lfsr_step  = {lfsr_reg[LW-2:0], 1'b0} ^ (lfsr_reg[LW-1] ? `SMB_LFSR_TAPS : {LW{1'b0}});

  // The step and reload markers travel in the op pipeline, so the word
  // changes between the last op of one background and the first of the next.
  always @(posedge clk) begin
    if (init) begin
      lfsr_reg <= lfsr_start;
    end else if (~stall & stage2_pass_end) begin
      lfsr_reg <= lfsr_start;
    end else if (~stall & stage2_loop_step) begin
      lfsr_reg <= lfsr_step;
    end
  end

  // --------------------------------------------------------------------------
  // Data code
  // --------------------------------------------------------------------------
  localparam BG_ENTRY_W = BG_LIST_W / `SMB_MAX_BG;

  // The two-port program always runs the solid background, because any other
  // pattern gives the neighbour the value just written.
  wire [`SMB_BG_KIND_W-1:0] list_kind = bg_list[stage2_bg*BG_ENTRY_W+:`SMB_BG_KIND_W];
  wire [`SMB_BG_KIND_W-1:0] kind = solid_only ? `SMB_BG_SOLID : list_kind;

  // pin value of one bit: physical background, then the cell scramble
  function data_code;
    input [`SMB_BG_KIND_W-1:0] bg_kind;
    input pr;
    input pc;
    input row_scr;
    input col_scr;
    reg phys;
    begin
      case (bg_kind)
        `SMB_BG_CHECKER:    phys = pr ^ pc;
        `SMB_BG_ROW_STRIPE: phys = pr;
        `SMB_BG_COL_STRIPE: phys = pc;
        default:            phys = 1'b0;
      endcase
      data_code = phys ^ (row_scr & pr) ^ (col_scr & pc);
    end
  endfunction

  wire code_even = data_code(kind, stage2_prow_odd, stage2_col_odd, scr_row, scr_col);
  wire code_odd = data_code(kind, stage2_prow_odd, stage2_col_odd ^ mirror, scr_row, scr_col);

  // --------------------------------------------------------------------------
  // Transparent pattern
  // --------------------------------------------------------------------------
  // A transparent lane sends the pattern that an inverted operation applies
  // to the held word, on pin values with no scramble, and zero for a true
  // operation. The sequencer clears the invert bit of every prediction read.
  function pattern_code;
    input [`SMB_BG_KIND_W-1:0] bg_kind;
    input pr;
    input pc;
    begin
      case (bg_kind)
        `SMB_BG_CHECKER:    pattern_code = pr ^ pc;
        `SMB_BG_ROW_STRIPE: pattern_code = pr;
        `SMB_BG_COL_STRIPE: pattern_code = pc;
        `SMB_BG_LFSR:       pattern_code = 1'b0;
        default:            pattern_code = 1'b1;
      endcase
    end
  endfunction

  wire pattern_even = stage2_invert & pattern_code(kind, stage2_prow_odd, stage2_col_odd);
  wire pattern_odd = stage2_invert & pattern_code(kind, stage2_prow_odd, stage2_col_odd ^ mirror);
  wire lfsr_kind = (kind == `SMB_BG_LFSR);

  // --------------------------------------------------------------------------
  // Check bits
  // --------------------------------------------------------------------------
  localparam CW = `SMB_ECC_CHECK_W;
  localparam NW = `SMB_SLOTS(ECC_WORDS);
  localparam DATA_BITS = `SMB_ECC_DATA_BITS;
  localparam WORD_BITS = `SMB_ECC_WORD_W;
  localparam [WORD_BITS*CW-1:0] ECC_H = `SMB_ECC_H;

  // encoding of the data word with only the even (parity 0) or only the odd
  // (parity 1) data bits set
  function [CW-1:0] parity_check;
    input [WORD_BITS*CW-1:0] h;
    input parity;
    integer j;
    begin
      parity_check = {CW{1'b0}};
      for (j = 0; j < DATA_BITS; j = j + 1) begin
        if (j[0] == parity) begin
          parity_check = parity_check ^ h[j*CW+:CW];
        end
      end
    end
  endfunction

  // Bit k of mask w*CW+i selects L[k] into check bit i of code word w, whose
  // data bit j carries L[(WORD_BITS*w + j) mod LW].
  function [CHK_W*LW-1:0] lfsr_masks;
    input [WORD_BITS*CW-1:0] h;
    integer w;
    integer j;
    integer i;
    integer k;
    begin
      lfsr_masks = {(CHK_W * LW) {1'b0}};
      for (w = 0; w < NW; w = w + 1) begin
        for (j = 0; j < DATA_BITS; j = j + 1) begin
          k = (WORD_BITS * w + j) % LW;
          for (i = 0; i < CW; i = i + 1) begin
            lfsr_masks[(w*CW+i)*LW+k] = lfsr_masks[(w*CW+i)*LW+k] ^ h[j*CW+i];
          end
        end
      end
    end
  endfunction

  localparam [CW-1:0] CHK_EVEN = parity_check(ECC_H, 1'b0);
  localparam [CW-1:0] CHK_ODD = parity_check(ECC_H, 1'b1);
  localparam [CHK_W*LW-1:0] LFSR_MASKS = lfsr_masks(ECC_H);

  function [CHK_W-1:0] lfsr_check;
    input [LW-1:0] word;
    integer b;
    begin
      lfsr_check = {CHK_W{1'b0}};
      for (b = 0; b < CHK_W; b = b + 1) begin
        lfsr_check[b] = ^(word & LFSR_MASKS[b*LW+:LW]);
      end
    end
  endfunction

  // G(L) follows every load of the LFSR word, so the issue register sees
  // only an AND-XOR of the data code with it.
  reg [CHK_W-1:0] lfsr_chk_reg;

  wire [LW-1:0] lfsr_load = (init | stage2_pass_end) ? lfsr_start : lfsr_step;

  always @(posedge clk) begin
    if (init | (~stall & (stage2_pass_end | stage2_loop_step))) begin
      lfsr_chk_reg <= lfsr_check(lfsr_load);
    end
  end

  // --------------------------------------------------------------------------
  // Issue register
  // --------------------------------------------------------------------------
  reg issue_valid_reg;
  reg issue_we_reg;
  reg issue_spare_reg;
  reg [ADDR_W-1:0] issue_addr_reg;
  reg issue_lfsr_sel_reg;
  reg issue_x_even_reg;
  reg issue_x_odd_reg;
  reg [LW-1:0] issue_lfsr_reg;
  reg issue_pass_reg;
  reg [`SMB_BG_IDX_W-1:0] issue_bg_reg;
  reg [`SMB_UC_ADDR_W-1:0] issue_instr_reg;
  reg [`SMB_OP_IDX_W-1:0] issue_index_reg;
  reg issue_pass_end_reg;
  reg issue_main_end_reg;
  reg [CHK_W-1:0] issue_chk_reg;

  wire issue_lfsr_sel_next = lfsr_kind & (~transparent | stage2_invert);
  wire issue_x_even_next = transparent ? pattern_even : (code_even ^ stage2_invert);
  wire issue_x_odd_next = transparent ? pattern_odd : (code_odd ^ stage2_invert);

  wire [CHK_W-1:0] issue_chk_next = {NW{{CW{issue_x_even_next}} & CHK_EVEN}} ^
                                    {NW{{CW{issue_x_odd_next}} & CHK_ODD}} ^
                                    ({CHK_W{issue_lfsr_sel_next}} & lfsr_chk_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg    <= 1'b0;
      issue_pass_end_reg <= 1'b0;
      issue_main_end_reg <= 1'b0;
    end else if (abort | init) begin
      issue_valid_reg    <= 1'b0;
      issue_pass_end_reg <= 1'b0;
      issue_main_end_reg <= 1'b0;
    end else if (~stall) begin
      issue_valid_reg    <= stage2_valid;
      issue_pass_end_reg <= stage2_pass_end;
      issue_main_end_reg <= stage2_main_end;
    end
  end

  always @(posedge clk) begin
    if (~stall) begin
      issue_we_reg       <= stage2_we;
      issue_spare_reg    <= (stage2_pass == `SMB_PASS_SPARE);
      issue_addr_reg     <= stage2_addr;
      issue_lfsr_sel_reg <= issue_lfsr_sel_next;
      issue_x_even_reg   <= issue_x_even_next;
      issue_x_odd_reg    <= issue_x_odd_next;
      issue_lfsr_reg     <= lfsr_reg;
      issue_pass_reg     <= stage2_pass;
      issue_bg_reg       <= stage2_bg;
      issue_instr_reg    <= stage2_instr;
      issue_index_reg    <= stage2_index;
    end
  end

  // Reset so that a lane outside an ECC group never shows stale check bits.
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_chk_reg <= {CHK_W{1'b0}};
    end else if (~stall) begin
      issue_chk_reg <= {CHK_W{ecc}} & issue_chk_next;
    end
  end

  assign issue_valid    = issue_valid_reg;
  assign issue_we       = issue_we_reg;
  assign issue_spare    = issue_spare_reg;
  assign issue_addr     = issue_addr_reg;
  assign issue_lfsr_sel = issue_lfsr_sel_reg;
  assign issue_x_even   = issue_x_even_reg;
  assign issue_x_odd    = issue_x_odd_reg;
  assign issue_lfsr     = issue_lfsr_reg;
  assign issue_chk      = issue_chk_reg;
  assign issue_pass     = issue_pass_reg;
  assign issue_bg       = issue_bg_reg;
  assign issue_instr    = issue_instr_reg;
  assign issue_index    = issue_index_reg;
  assign issue_pass_end = issue_pass_end_reg;
  assign issue_main_end = issue_main_end_reg;

  // --------------------------------------------------------------------------
  // Concurrent read
  // --------------------------------------------------------------------------
  // The read's expected code comes from the next word's own parity, with the
  // LFSR word of the write.
  generate
    if (TWO_PORT) begin : g_two_port
      reg issue_rd_en_reg;
      reg [ADDR_W-1:0] issue_rd_addr_reg;
      reg issue_rd_x_even_reg;
      reg issue_rd_x_odd_reg;

      wire rd_code_even = data_code(kind, stage2_rd_prow_odd, stage2_rd_col_odd, scr_row, scr_col);
      wire rd_code_odd = data_code(
          kind, stage2_rd_prow_odd, stage2_rd_col_odd ^ mirror, scr_row, scr_col
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          issue_rd_en_reg <= 1'b0;
        end else if (abort | init) begin
          issue_rd_en_reg <= 1'b0;
        end else if (~stall) begin
          issue_rd_en_reg <= stage2_rd_en;
        end
      end

      always @(posedge clk) begin
        if (~stall) begin
          issue_rd_addr_reg   <= stage2_rd_addr;
          issue_rd_x_even_reg <= rd_code_even ^ stage2_rd_invert;
          issue_rd_x_odd_reg  <= rd_code_odd ^ stage2_rd_invert;
        end
      end

      assign issue_rd_en     = issue_rd_en_reg;
      assign issue_rd_addr   = issue_rd_addr_reg;
      assign issue_rd_x_even = issue_rd_x_even_reg;
      assign issue_rd_x_odd  = issue_rd_x_odd_reg;
    end else begin : g_one_port
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rd = stage2_rd_en | (|stage2_rd_addr) | stage2_rd_prow_odd | stage2_rd_col_odd |
                       stage2_rd_invert;
      /* verilator lint_on UNUSEDSIGNAL */

      assign issue_rd_en     = 1'b0;
      assign issue_rd_addr   = {ADDR_W{1'b0}};
      assign issue_rd_x_even = 1'b0;
      assign issue_rd_x_odd  = 1'b0;
    end
  endgenerate

endmodule
