// ============================================================================
// smb_addr_lane.v : address order and physical row and column parity
// ============================================================================
`include "smb_defs.vh"

module smb_addr_lane #(
    parameter ADDR_W         = 13,
    parameter COL_BITS       = 3,
    parameter SPARE_ROW_BITS = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      abort,
    input  wire                      init,
    input  wire                      stall,
    // lane topology
    input  wire [               3:0] row_bits,
    input  wire                      twist,
    input  wire [        ADDR_W-1:0] word_last_main,
    // operation from the sequencer
    input  wire                      op_valid,
    input  wire                      op_we,
    input  wire                      op_invert,
    input  wire [ `SMB_OP_IDX_W-1:0] op_index,
    input  wire [        ADDR_W-1:0] op_word,
    input  wire [  `SMB_ORDER_W-1:0] op_order,
    input  wire                      op_dir,
    input  wire                      op_pass,
    input  wire [ `SMB_BG_IDX_W-1:0] op_bg,
    input  wire [`SMB_UC_ADDR_W-1:0] op_instr,
    input  wire                      loop_step,
    input  wire                      pass_end,
    input  wire                      main_end,
    // address stage
    output reg                       s2_valid,
    output reg                       s2_we,
    output reg                       s2_invert,
    output reg  [ `SMB_OP_IDX_W-1:0] s2_index,
    output reg  [        ADDR_W-1:0] s2_addr,
    output reg                       s2_prow_odd,
    output reg                       s2_col_odd,
    output reg                       s2_pass,
    output reg  [ `SMB_BG_IDX_W-1:0] s2_bg,
    output reg  [`SMB_UC_ADDR_W-1:0] s2_instr,
    output reg                       s2_loop_step,
    output reg                       s2_pass_end,
    output reg                       s2_main_end
);

  // --------------------------------------------------------------------------
  // Pass geometry
  // --------------------------------------------------------------------------
  localparam [ADDR_W-1:0] ONES = {ADDR_W{1'b1}};
  localparam [ADDR_W-1:0] SPARE_LAST = ~(ONES << (SPARE_ROW_BITS + COL_BITS));
  localparam [3:0] SPARE_R = SPARE_ROW_BITS;

  wire              pass_main = (op_pass == `SMB_PASS_MAIN);
  wire [ADDR_W-1:0] word_last = pass_main ? word_last_main : SPARE_LAST;
  wire [       3:0] pass_rows = pass_main ? row_bits : SPARE_R;

  // --------------------------------------------------------------------------
  // Address orders
  // --------------------------------------------------------------------------
  wire [ADDR_W-1:0] step = op_dir ? (~op_word & word_last) : op_word;
  wire [ADDR_W-1:0] row_mask = ~(ONES << pass_rows);
  wire [ADDR_W-1:0] row_fast = ((step & row_mask) << COL_BITS) | (step >> pass_rows);
  wire [ADDR_W-1:0] half = step >> 1;
  wire [ADDR_W-1:0] compl = step[0] ? (~half & word_last) : half;

  reg  [ADDR_W-1:0] addr;

  always @* begin
    case (op_order)
      `SMB_ORDER_ROW_FAST:  addr = row_fast;
      `SMB_ORDER_ADDR_COMP: addr = compl;
      default:              addr = step;
    endcase
  end

  // Spare rows sit above the main array and are never twisted. With one row
  // bit the address stays below 2^(COL_BITS+1), so row bit 1 reads as zero.
  wire prow_odd = pass_main ? (addr[COL_BITS] ^ (twist & addr[COL_BITS+1])) : addr[COL_BITS];

  // --------------------------------------------------------------------------
  // Stage register
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid     <= 1'b0;
      s2_loop_step <= 1'b0;
      s2_pass_end  <= 1'b0;
      s2_main_end  <= 1'b0;
    end else if (abort | init) begin
      s2_valid     <= 1'b0;
      s2_loop_step <= 1'b0;
      s2_pass_end  <= 1'b0;
      s2_main_end  <= 1'b0;
    end else if (~stall) begin
      s2_valid     <= op_valid;
      s2_loop_step <= loop_step;
      s2_pass_end  <= pass_end;
      s2_main_end  <= main_end;
    end
  end

  always @(posedge clk) begin
    if (~stall) begin
      s2_we       <= op_we;
      s2_invert   <= op_invert;
      s2_index    <= op_index;
      s2_addr     <= addr;
      s2_prow_odd <= prow_odd;
      s2_col_odd  <= addr[0];
      s2_pass     <= op_pass;
      s2_bg       <= op_bg;
      s2_instr    <= op_instr;
    end
  end

endmodule
