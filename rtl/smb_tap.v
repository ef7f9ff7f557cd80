// ============================================================================
// smb_tap.v : IEEE 1149.1 TAP controller and data registers
// ============================================================================
`include "smb_defs.vh"

module smb_tap #(
    parameter IDCODE = `SMB_IDCODE_DEFAULT
) (
    input  wire                      tck,
    input  wire                      trst_n,
    input  wire                      tms,
    input  wire                      tdi,
    output wire                      tdo,
    output wire                      tdo_en,
    // access register of the command crossing
    output wire                      tap_reset,
    output wire                      access_captured,
    output wire                      access_update,
    output wire                      access_status,
    output wire [`SMB_TAP_REQ_W-1:0] access_request,
    input  wire [`SMB_TAP_RSP_W-1:0] access_response
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam IR_W     = `SMB_IR_W;
  localparam DR_W     = `SMB_TAP_REQ_W;
  localparam IDCODE_W = 32;

  localparam [IDCODE_W-1:0] IDCODE_WORD = IDCODE;
  localparam [IR_W-1:0] IR_CAPTURE      = 5'b00001;

  // standard state encoding
  localparam [3:0] ST_EXIT2_DR   = 4'h0;
  localparam [3:0] ST_EXIT1_DR   = 4'h1;
  localparam [3:0] ST_SHIFT_DR   = 4'h2;
  localparam [3:0] ST_PAUSE_DR   = 4'h3;
  localparam [3:0] ST_SELECT_IR  = 4'h4;
  localparam [3:0] ST_UPDATE_DR  = 4'h5;
  localparam [3:0] ST_CAPTURE_DR = 4'h6;
  localparam [3:0] ST_SELECT_DR  = 4'h7;
  localparam [3:0] ST_EXIT2_IR   = 4'h8;
  localparam [3:0] ST_EXIT1_IR   = 4'h9;
  localparam [3:0] ST_SHIFT_IR   = 4'ha;
  localparam [3:0] ST_PAUSE_IR   = 4'hb;
  localparam [3:0] ST_IDLE       = 4'hc;
  localparam [3:0] ST_UPDATE_IR  = 4'hd;
  localparam [3:0] ST_CAPTURE_IR = 4'he;
  localparam [3:0] ST_RESET      = 4'hf;

  // data register in use
  localparam [1:0] SEL_BYPASS = 2'd0;
  localparam [1:0] SEL_IDCODE = 2'd1;
  localparam [1:0] SEL_ACCESS = 2'd2;

  // ==========================================================================
  // State machine
  // ==========================================================================
  reg [3:0] state_reg;
  reg [3:0] state_next;

  always @(*) begin
    case (state_reg)
      ST_RESET:      state_next = tms ? ST_RESET : ST_IDLE;
      ST_IDLE:       state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR:  state_next = tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR:   state_next = tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR:   state_next = tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR:   state_next = tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR:   state_next = tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR:  state_next = tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR:  state_next = tms ? ST_RESET : ST_CAPTURE_IR;
      ST_CAPTURE_IR: state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR:   state_next = tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR:   state_next = tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR:   state_next = tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR:   state_next = tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      default:       state_next = tms ? ST_SELECT_DR : ST_IDLE;
    endcase
  end

  // TRST* must act without TCK, so this and the other TCK control flops take
  // trst_n as an asynchronous reset, the only one in the block.
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_reg <= ST_RESET;
    end else begin
      state_reg <= state_next;
    end
  end

  wire            in_reset   = (state_reg == ST_RESET);
  wire            capture_ir = (state_reg == ST_CAPTURE_IR);
  wire            shift_ir   = (state_reg == ST_SHIFT_IR);
  wire            update_ir  = (state_reg == ST_UPDATE_IR);
  wire            capture_dr = (state_reg == ST_CAPTURE_DR);
  wire            shift_dr   = (state_reg == ST_SHIFT_DR);
  wire            update_dr  = (state_reg == ST_UPDATE_DR);

  // ==========================================================================
  // Instruction register
  // ==========================================================================
  reg  [IR_W-1:0] ir_shift_reg;
  reg  [IR_W-1:0] ir_reg;

  always @(posedge tck) begin
    if (capture_ir) begin
      ir_shift_reg <= IR_CAPTURE;
    end else if (shift_ir) begin
      ir_shift_reg <= {tdi, ir_shift_reg[IR_W-1:1]};
    end
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_reg <= `SMB_IR_IDCODE;
    end else if (in_reset) begin
      ir_reg <= `SMB_IR_IDCODE;
    end else if (update_ir) begin
      ir_reg <= ir_shift_reg;
    end
  end

  // any code without a register of its own selects BYPASS
  reg [1:0] dr_sel;

  always @(*) begin
    case (ir_reg)
      `SMB_IR_IDCODE:       dr_sel = SEL_IDCODE;
      `SMB_IR_MBIST_ACCESS: dr_sel = SEL_ACCESS;
      `SMB_IR_MBIST_STATUS: dr_sel = SEL_ACCESS;
      default:              dr_sel = SEL_BYPASS;
    endcase
  end

  // ==========================================================================
  // Data registers
  // ==========================================================================
  // BYPASS, IDCODE and the access register share one shift register. Each is
  // shifted out of bit 0 and takes TDI at its own length.
  reg [DR_W-1:0] dr_shift_reg;
  reg [DR_W-1:0] dr_capture;
  reg [DR_W-1:0] dr_shifted;

  always @(*) begin
    case (dr_sel)
      SEL_IDCODE: begin
        dr_capture = {{(DR_W - IDCODE_W) {1'b0}}, IDCODE_WORD};
        dr_shifted = {dr_shift_reg[DR_W-1:IDCODE_W], tdi, dr_shift_reg[IDCODE_W-1:1]};
      end
      SEL_ACCESS: begin
        dr_capture = access_response;
        dr_shifted = {tdi, dr_shift_reg[DR_W-1:1]};
      end
      default: begin
        dr_capture = {DR_W{1'b0}};
        dr_shifted = {dr_shift_reg[DR_W-1:1], tdi};
      end
    endcase
  end

  always @(posedge tck) begin
    if (capture_dr) begin
      dr_shift_reg <= dr_capture;
    end else if (shift_dr) begin
      dr_shift_reg <= dr_shifted;
    end
  end

  wire access_selected = (dr_sel == SEL_ACCESS);

  // The crossing acts on the falling edge, as the update latches of the
  // standard do, so it learns of a capture from this flag one half cycle
  // after the capturing edge.
  reg  access_captured_reg;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_captured_reg <= 1'b0;
    end else begin
      access_captured_reg <= access_selected & capture_dr;
    end
  end

  // A scan of any other length leaves captured response bits in the request
  // fields, and the done state would read as VALID, so only a scan of exactly
  // the register's length launches a request.
  localparam SHIFT_COUNT_W = 6;
  localparam [SHIFT_COUNT_W-1:0] SHIFT_FULL = `SMB_TAP_REQ_W;
  localparam [SHIFT_COUNT_W-1:0] SHIFT_MAX = {SHIFT_COUNT_W{1'b1}};

  reg [SHIFT_COUNT_W-1:0] shift_count_reg;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      shift_count_reg <= {SHIFT_COUNT_W{1'b0}};
    end else if (capture_dr) begin
      shift_count_reg <= {SHIFT_COUNT_W{1'b0}};
    end else if (shift_dr && shift_count_reg != SHIFT_MAX) begin
      shift_count_reg <= shift_count_reg + 1'b1;
    end
  end

  assign tap_reset       = in_reset;
  assign access_captured = access_captured_reg;
  assign access_update   = access_selected & update_dr & (shift_count_reg == SHIFT_FULL);
  assign access_status   = (ir_reg == `SMB_IR_MBIST_STATUS);
  assign access_request  = dr_shift_reg;

  // ==========================================================================
  // TDO
  // ==========================================================================
  reg tdo_reg;
  reg tdo_en_reg;

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_reg    <= 1'b0;
      tdo_en_reg <= 1'b0;
    end else begin
      tdo_reg    <= shift_ir ? ir_shift_reg[0] : dr_shift_reg[0];
      tdo_en_reg <= shift_ir | shift_dr;
    end
  end

  assign tdo    = tdo_reg;
  assign tdo_en = tdo_en_reg;

endmodule
