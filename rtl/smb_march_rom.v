// ============================================================================
// smb_march_rom.v : built-in March, ROM read and two-port programs
// ============================================================================
`include "smb_defs.vh"

module smb_march_rom (
    input  wire [   `SMB_PROG_W-1:0] prog,
    input  wire                      transparent,
    input  wire [`SMB_UC_ADDR_W-1:0] addr,
    output reg  [     `SMB_UC_W-1:0] word
);

  // --------------------------------------------------------------------------
  // Instruction words
  // --------------------------------------------------------------------------
  // kind 31:29, mark 28, order 27:26, dir 25, nops 24:22, conc 21, cpol 20,
  // ops 15:0
  // op code per slot: 2'b00 r0, 2'b01 w0, 2'b10 r1, 2'b11 w1
  localparam [`SMB_UC_W-1:0] UP_W0_MARK = 32'h1000_0001;
  localparam [`SMB_UC_W-1:0] UP_R0W1R1 = 32'h0080_002c;
  localparam [`SMB_UC_W-1:0] UP_R0W1R1_MARK = 32'h1080_002c;
  localparam [`SMB_UC_W-1:0] UP_R1W0R0 = 32'h0080_0006;
  localparam [`SMB_UC_W-1:0] DN_R0W1R1 = 32'h0280_002c;
  localparam [`SMB_UC_W-1:0] DN_R1W0R0 = 32'h0280_0006;
  localparam [`SMB_UC_W-1:0] DN_R0 = 32'h0200_0000;
  localparam [`SMB_UC_W-1:0] UP_R0 = 32'h0000_0000;
  localparam [`SMB_UC_W-1:0] UP_W0 = 32'h0000_0001;
  localparam [`SMB_UC_W-1:0] UP_COL_R0W1_RN0 = 32'h0060_000c;
  localparam [`SMB_UC_W-1:0] UP_COL_R1W0_RN1 = 32'h0070_0006;
  localparam [`SMB_UC_W-1:0] DN_COL_R0W1_RN0 = 32'h0260_000c;
  localparam [`SMB_UC_W-1:0] DN_COL_R1W0_RN1 = 32'h0270_0006;
  localparam [`SMB_UC_W-1:0] UP_ROW_R0W1_RN0 = 32'h0460_000c;
  localparam [`SMB_UC_W-1:0] UP_ROW_R1W0_RN1 = 32'h0470_0006;
  localparam [`SMB_UC_W-1:0] DN_ROW_R0W1_RN0 = 32'h0660_000c;
  localparam [`SMB_UC_W-1:0] DN_ROW_R1W0_RN1 = 32'h0670_0006;
  localparam [`SMB_UC_W-1:0] LOOP = 32'h2000_0000;
  localparam [`SMB_UC_W-1:0] END = 32'h8000_0000;

  // --------------------------------------------------------------------------
  // Table
  // --------------------------------------------------------------------------
  // Transparent March C+ drops the initializing write and marks the first
  // read element, so a LOOP never returns to a write.
  reg [`SMB_UC_W-1:0] transparent_word;

  always @* begin
    word = END;
    case (prog)
      `SMB_PROG_MARCH_CP: begin
        if (transparent) begin
          word = transparent_word;
        end else begin
          case (addr)
            6'd0:    word = UP_W0_MARK;
            6'd1:    word = UP_R0W1R1;
            6'd2:    word = UP_R1W0R0;
            6'd3:    word = DN_R0W1R1;
            6'd4:    word = DN_R1W0R0;
            6'd5:    word = DN_R0;
            6'd6:    word = LOOP;
            default: word = END;
          endcase
        end
      end
      `SMB_PROG_ROM_READ: begin
        case (addr)
          6'd0:    word = UP_R0;
          default: word = END;
        endcase
      end
      `SMB_PROG_TWO_PORT: begin
        case (addr)
          6'd0:    word = UP_W0;
          6'd1:    word = UP_COL_R0W1_RN0;
          6'd2:    word = UP_COL_R1W0_RN1;
          6'd3:    word = DN_COL_R0W1_RN0;
          6'd4:    word = DN_COL_R1W0_RN1;
          6'd5:    word = UP_ROW_R0W1_RN0;
          6'd6:    word = UP_ROW_R1W0_RN1;
          6'd7:    word = DN_ROW_R0W1_RN0;
          6'd8:    word = DN_ROW_R1W0_RN1;
          6'd9:    word = DN_R0;
          default: word = END;
        endcase
      end
      default: word = END;
    endcase
  end

  always @* begin
    case (addr)
      6'd0:    transparent_word = UP_R0W1R1_MARK;
      6'd1:    transparent_word = UP_R1W0R0;
      6'd2:    transparent_word = DN_R0W1R1;
      6'd3:    transparent_word = DN_R1W0R0;
      6'd4:    transparent_word = DN_R0;
      6'd5:    transparent_word = LOOP;
      default: transparent_word = END;
    endcase
  end

endmodule
