// ============================================================================
// smb_data_gen.v : lane data code, LFSR and issue register
// ============================================================================
`include "smb_defs.vh"

module smb_data_gen #(
    parameter ADDR_W = 13
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort,
    input  wire                      init,
    input  wire                      stall,
    // lane configuration
    input  wire [   `SMB_LFSR_W-1:0] seed,
    input  wire [              31:0] bg_list,
    input  wire                      mirror,
    input  wire                      scr_row,
    input  wire                      scr_col,
    // address stage
    input  wire                      s2_valid,
    input  wire                      s2_we,
    input  wire                      s2_invert,
    input  wire [ `SMB_OP_IDX_W-1:0] s2_index,
    input  wire [        ADDR_W-1:0] s2_addr,
    input  wire                      s2_prow_odd,
    input  wire                      s2_col_odd,
    input  wire                      s2_pass,
    input  wire [ `SMB_BG_IDX_W-1:0] s2_bg,
    input  wire [`SMB_UC_ADDR_W-1:0] s2_instr,
    input  wire                      s2_loop_step,
    input  wire                      s2_pass_end,
    input  wire                      s2_main_end,
    // issue register
    output reg                       issue_valid,
    output reg                       issue_we,
    output reg                       issue_spare,
    output reg  [        ADDR_W-1:0] issue_addr,
    output reg                       issue_lfsr_sel,
    output reg                       issue_x_even,
    output reg                       issue_x_odd,
    output reg  [   `SMB_LFSR_W-1:0] issue_lfsr,
    output reg                       issue_pass,
    output reg  [ `SMB_BG_IDX_W-1:0] issue_bg,
    output reg  [`SMB_UC_ADDR_W-1:0] issue_instr,
    output reg  [ `SMB_OP_IDX_W-1:0] issue_index,
    output reg                       issue_main_end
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
    end else if (~stall & s2_pass_end) begin
      lfsr_reg <= lfsr_start;
    end else if (~stall & s2_loop_step) begin
      lfsr_reg <= lfsr_step;
    end
  end

  // --------------------------------------------------------------------------
  // Data code
  // --------------------------------------------------------------------------
  wire [`SMB_BG_KIND_W-1:0] kind = bg_list[{s2_bg, 2'b00}+:`SMB_BG_KIND_W];

  wire                      pr = s2_prow_odd;
  wire                      pc_even = s2_col_odd;
  wire                      pc_odd = s2_col_odd ^ mirror;

  reg                       phys_even;
  reg                       phys_odd;

  always @* begin
    case (kind)
      `SMB_BG_CHECKER: begin
        phys_even = pr ^ pc_even;
        phys_odd  = pr ^ pc_odd;
      end
      `SMB_BG_ROW_STRIPE: begin
        phys_even = pr;
        phys_odd  = pr;
      end
      `SMB_BG_COL_STRIPE: begin
        phys_even = pc_even;
        phys_odd  = pc_odd;
      end
      default: begin
        phys_even = 1'b0;
        phys_odd  = 1'b0;
      end
    endcase
  end

  wire scramble_even = (scr_row & pr) ^ (scr_col & pc_even);
  wire scramble_odd = (scr_row & pr) ^ (scr_col & pc_odd);

  // --------------------------------------------------------------------------
  // Issue register
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid    <= 1'b0;
      issue_main_end <= 1'b0;
    end else if (abort | init) begin
      issue_valid    <= 1'b0;
      issue_main_end <= 1'b0;
    end else if (~stall) begin
      issue_valid    <= s2_valid;
      issue_main_end <= s2_main_end;
    end
  end

  always @(posedge clk) begin
    if (~stall) begin
      issue_we       <= s2_we;
      issue_spare    <= (s2_pass == `SMB_PASS_SPARE);
      issue_addr     <= s2_addr;
      issue_lfsr_sel <= (kind == `SMB_BG_LFSR);
      issue_x_even   <= phys_even ^ scramble_even ^ s2_invert;
      issue_x_odd    <= phys_odd ^ scramble_odd ^ s2_invert;
      issue_lfsr     <= lfsr_reg;
      issue_pass     <= s2_pass;
      issue_bg       <= s2_bg;
      issue_instr    <= s2_instr;
      issue_index    <= s2_index;
    end
  end

endmodule
