// ============================================================================
// smb_addr_lane.v : address order and physical row and column parity
// ============================================================================
`include "smb_defs.vh"

module smb_addr_lane #(
    parameter ADDR_W         = 13,
    parameter COL_BITS       = 3,
    parameter SPARE_ROW_BITS = 1,
    parameter ROW_BITS_W     = 4,
    parameter TWO_PORT       = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort,
    input  wire                      init,
    input  wire                      stall,
    // lane topology
    input  wire [    ROW_BITS_W-1:0] row_bits,
    input  wire                      twist,
    input  wire [        ADDR_W-1:0] word_last_main,
    // operation from the sequencer
    input  wire                      op_valid,
    input  wire                      op_we,
    input  wire                      op_invert,
    input  wire [ `SMB_OP_IDX_W-1:0] op_index,
    input  wire [        ADDR_W-1:0] op_word,
    input  wire [        ADDR_W-1:0] op_next,
    input  wire                      op_conc,
    input  wire                      op_cpol,
    input  wire [  `SMB_ORDER_W-1:0] op_order,
    input  wire                      op_dir,
    input  wire                      op_pass,
    input  wire [ `SMB_BG_IDX_W-1:0] op_bg,
    input  wire [`SMB_UC_ADDR_W-1:0] op_instr,
    input  wire                      loop_step,
    input  wire                      pass_end,
    input  wire                      main_end,
    // address stage
    output wire                      stage2_valid,
    output wire                      stage2_we,
    output wire                      stage2_invert,
    output wire [ `SMB_OP_IDX_W-1:0] stage2_index,
    output wire [        ADDR_W-1:0] stage2_addr,
    output wire                      stage2_prow_odd,
    output wire                      stage2_col_odd,
    output wire                      stage2_rd_en,
    output wire [        ADDR_W-1:0] stage2_rd_addr,
    output wire                      stage2_rd_prow_odd,
    output wire                      stage2_rd_col_odd,
    output wire                      stage2_rd_invert,
    output wire                      stage2_pass,
    output wire [ `SMB_BG_IDX_W-1:0] stage2_bg,
    output wire [`SMB_UC_ADDR_W-1:0] stage2_instr,
    output wire                      stage2_loop_step,
    output wire                      stage2_pass_end,
    output wire                      stage2_main_end
);

  // --------------------------------------------------------------------------
  // Pass geometry
  // --------------------------------------------------------------------------
  localparam [ADDR_W-1:0] ONES = {ADDR_W{1'b1}};
  localparam [ADDR_W-1:0] SPARE_LAST = ~(ONES << (SPARE_ROW_BITS + COL_BITS));
  localparam [ROW_BITS_W-1:0] SPARE_R = SPARE_ROW_BITS;

  wire                  pass_main = (op_pass == `SMB_PASS_MAIN);
  wire [    ADDR_W-1:0] word_last = pass_main ? word_last_main : SPARE_LAST;
  wire [ROW_BITS_W-1:0] pass_rows = pass_main ? row_bits : SPARE_R;

  // --------------------------------------------------------------------------
  // Address orders
  // --------------------------------------------------------------------------
  wire [    ADDR_W-1:0] row_mask = ~(ONES << pass_rows);

  function [ADDR_W-1:0] order_addr;
    input [ADDR_W-1:0] word;
    input [`SMB_ORDER_W-1:0] order;
    input dir;
    input [ADDR_W-1:0] last;
    input [ADDR_W-1:0] rmask;
    input [ROW_BITS_W-1:0] rows;
    reg [ADDR_W-1:0] step;
    reg [ADDR_W-1:0] half;
    begin
      step = dir ? (~word & last) : word;
      half = step >> 1;
      case (order)
        `SMB_ORDER_ROW_FAST:  order_addr = ((step & rmask) << COL_BITS) | (step >> rows);
        `SMB_ORDER_ADDR_COMP: order_addr = step[0] ? (~half & last) : half;
        default:              order_addr = step;
      endcase
    end
  endfunction

  // Spare rows sit above the main array and are never twisted. With one row
  // bit the address stays below 2^(COL_BITS+1), so row bit 1 reads as zero.
  function row_odd;
    input [ADDR_W-1:0] address;
    input main;
    input twisted;
    begin
      row_odd = main ? (address[COL_BITS] ^ (twisted & address[COL_BITS+1])) : address[COL_BITS];
    end
  endfunction

  wire [ADDR_W-1:0] addr = order_addr(op_word, op_order, op_dir, word_last, row_mask, pass_rows);
  wire prow_odd = row_odd(addr, pass_main, twist);

  // --------------------------------------------------------------------------
  // Stage register
  // --------------------------------------------------------------------------
  reg stage2_valid_reg;
  reg stage2_we_reg;
  reg stage2_invert_reg;
  reg [`SMB_OP_IDX_W-1:0] stage2_index_reg;
  reg [ADDR_W-1:0] stage2_addr_reg;
  reg stage2_prow_odd_reg;
  reg stage2_col_odd_reg;
  reg stage2_pass_reg;
  reg [`SMB_BG_IDX_W-1:0] stage2_bg_reg;
  reg [`SMB_UC_ADDR_W-1:0] stage2_instr_reg;
  reg stage2_loop_step_reg;
  reg stage2_pass_end_reg;
  reg stage2_main_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage2_valid_reg     <= 1'b0;
      stage2_loop_step_reg <= 1'b0;
      stage2_pass_end_reg  <= 1'b0;
      stage2_main_end_reg  <= 1'b0;
    end else if (abort | init) begin
      stage2_valid_reg     <= 1'b0;
      stage2_loop_step_reg <= 1'b0;
      stage2_pass_end_reg  <= 1'b0;
      stage2_main_end_reg  <= 1'b0;
    end else if (~stall) begin
      stage2_valid_reg     <= op_valid;
      stage2_loop_step_reg <= loop_step;
      stage2_pass_end_reg  <= pass_end;
      stage2_main_end_reg  <= main_end;
    end
  end

  always @(posedge clk) begin
    if (~stall) begin
      stage2_we_reg       <= op_we;
      stage2_invert_reg   <= op_invert;
      stage2_index_reg    <= op_index;
      stage2_addr_reg     <= addr;
      stage2_prow_odd_reg <= prow_odd;
      stage2_col_odd_reg  <= addr[0];
      stage2_pass_reg     <= op_pass;
      stage2_bg_reg       <= op_bg;
      stage2_instr_reg    <= op_instr;
    end
  end

  // --------------------------------------------------------------------------
  // Concurrent read address
  // --------------------------------------------------------------------------
  generate
    if (TWO_PORT) begin : g_two_port
      reg stage2_rd_en_reg;
      reg [ADDR_W-1:0] stage2_rd_addr_reg;
      reg stage2_rd_prow_odd_reg;
      reg stage2_rd_col_odd_reg;
      reg stage2_rd_invert_reg;

      wire [ADDR_W-1:0] rd_addr = order_addr(
          op_next, op_order, op_dir, word_last, row_mask, pass_rows
      );

      always @(posedge clk) begin
        if (!rst_n) begin
          stage2_rd_en_reg <= 1'b0;
        end else if (abort | init) begin
          stage2_rd_en_reg <= 1'b0;
        end else if (~stall) begin
          stage2_rd_en_reg <= op_valid & op_conc;
        end
      end

      always @(posedge clk) begin
        if (~stall) begin
          stage2_rd_addr_reg     <= rd_addr;
          stage2_rd_prow_odd_reg <= row_odd(rd_addr, pass_main, twist);
          stage2_rd_col_odd_reg  <= rd_addr[0];
          stage2_rd_invert_reg   <= op_cpol;
        end
      end

      assign stage2_rd_en       = stage2_rd_en_reg;
      assign stage2_rd_addr     = stage2_rd_addr_reg;
      assign stage2_rd_prow_odd = stage2_rd_prow_odd_reg;
      assign stage2_rd_col_odd  = stage2_rd_col_odd_reg;
      assign stage2_rd_invert   = stage2_rd_invert_reg;
    end else begin : g_one_port
      // single-port and ROM lanes execute the write alone
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ahead = op_conc | op_cpol | (|op_next);
      /* verilator lint_on UNUSEDSIGNAL */

      assign stage2_rd_en       = 1'b0;
      assign stage2_rd_addr     = {ADDR_W{1'b0}};
      assign stage2_rd_prow_odd = 1'b0;
      assign stage2_rd_col_odd  = 1'b0;
      assign stage2_rd_invert   = 1'b0;
    end
  endgenerate

  assign stage2_valid     = stage2_valid_reg;
  assign stage2_we        = stage2_we_reg;
  assign stage2_invert    = stage2_invert_reg;
  assign stage2_index     = stage2_index_reg;
  assign stage2_addr      = stage2_addr_reg;
  assign stage2_prow_odd  = stage2_prow_odd_reg;
  assign stage2_col_odd   = stage2_col_odd_reg;
  assign stage2_pass      = stage2_pass_reg;
  assign stage2_bg        = stage2_bg_reg;
  assign stage2_instr     = stage2_instr_reg;
  assign stage2_loop_step = stage2_loop_step_reg;
  assign stage2_pass_end  = stage2_pass_end_reg;
  assign stage2_main_end  = stage2_main_end_reg;


endmodule
