// ============================================================================
// smb_repair_regs.v : repair register block on the CSR block port
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_repair_regs #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B
) (
    input wire clk,
    input wire rst_n,

    // CSR block port
    input  wire                       blk_req,
    input  wire                       blk_write,
    input  wire [`SMB_BLK_ADDR_W-1:0] blk_addr,
    // every field of the block sits in the two low bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               31:0] blk_wdata,
    input  wire [                3:0] blk_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       blk_lock,
    output wire                       blk_err,
    output wire [               31:0] blk_rdata,

    // RA slices of shapes A and B, two entries of every kind per instance
    input wire [                (NUM_A+NUM_B)*2-1:0] ra_state,
    input wire [                    NUM_A+NUM_B-1:0] ra_busy,
    input wire [                (NUM_A+NUM_B)*2-1:0] ra_row_en,
    input wire [(NUM_A+NUM_B)*2*`SMB_FREC_ROW_W-1:0] ra_row,
    input wire [                (NUM_A+NUM_B)*2-1:0] ra_col_en,
    input wire [(NUM_A+NUM_B)*2*`SMB_FREC_COL_W-1:0] ra_col,
    input wire [                (NUM_A+NUM_B)*2-1:0] ra_row_bad,
    input wire [                (NUM_A+NUM_B)*2-1:0] ra_col_bad,
    input wire [                (NUM_A+NUM_B)*2-1:0] rep_row_en,
    input wire [                (NUM_A+NUM_B)*2-1:0] rep_col_en,

    // fuse controller
    input  wire [      `SMB_ROLE_W-1:0] fuse_role,
    input  wire                         fuse_busy,
    input  wire                         fuse_image,
    input  wire                         fuse_boot_err,
    input  wire                         fuse_link_err,
    input  wire                         fuse_prog_done,
    input  wire                         fuse_verify_err,
    input  wire [      `SMB_PERR_W-1:0] fuse_prog_err,
    input  wire [`SMB_FUSE_WORDS_W-1:0] fuse_words,
    input  wire [                  7:0] fuse_records,
    input  wire [                  7:0] fuse_frames,
    input  wire [                  2:0] fuse_attempts,
    input  wire                         fuse_waiting,
    input  wire                         fuse_locked,
    input  wire                         fuse_pending,
    output wire                         cmd_clear,
    output wire                         cmd_apply,
    output wire                         cmd_program,
    output wire [`SMB_FUSE_PULSE_W-1:0] cfg_pulse,
    output wire [`SMB_FUSE_RETRY_W-1:0] cfg_retry,
    output wire [                 15:0] cfg_tiles
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NAB     = NUM_A + NUM_B;
  localparam WORD_W  = 32;
  localparam FIELD_W = 16;
  localparam ADDR_W  = `SMB_BLK_ADDR_W;
  localparam INST_W  = `SMB_INST_W;
  localparam ROW_W   = `SMB_FREC_ROW_W;
  localparam COL_W   = `SMB_FREC_COL_W;
  localparam PULSE_W = `SMB_FUSE_PULSE_W;
  localparam RETRY_W = `SMB_FUSE_RETRY_W;
  localparam WORDS_W = `SMB_FUSE_WORDS_W;
  localparam TILES_W = 16;
  localparam VEC_W   = 2 * WORD_W;

  localparam WORD_LO = 2;

  localparam [INST_W-1:0] SEL_LIMIT = NAB[INST_W-1:0];

  // ==========================================================================
  // Request decode
  // ==========================================================================
  // byte offset inside the block, as the register defines give it
  localparam OFFSET_W = `SMB_PADDR_W;

  wire [OFFSET_W-1:0] offset = {{(OFFSET_W - ADDR_W - WORD_LO) {1'b0}}, blk_addr, {WORD_LO{1'b0}}};
  wire [FIELD_W-1:0] wdata   = blk_wdata[FIELD_W-1:0];
  wire [FIELD_W/8-1:0] strb  = blk_wstrb[FIELD_W/8-1:0];

  wire is_ra_cmd     = (offset == `SMB_RREG_RA_CMD);
  wire is_ra_sel     = (offset == `SMB_RREG_RA_SEL);
  wire is_fuse_cmd   = (offset == `SMB_RREG_FUSE_CMD);
  wire is_fuse_pulse = (offset == `SMB_RREG_FUSE_PULSE);
  wire is_fuse_retry = (offset == `SMB_RREG_FUSE_RETRY);
  wire is_fuse_tiles = (offset == `SMB_RREG_FUSE_TILES);
  wire is_fuse_link  = (offset == `SMB_RREG_FUSE_LINK);

  // the link registers exist only on a tile of a ring
  wire secondary = (fuse_role == `SMB_ROLE_SECONDARY);
  wire linked    = (fuse_role == `SMB_ROLE_PRIMARY) | secondary;

  wire mapped   = (offset <= `SMB_RREG_RA_COLS) |
                  ((offset >= `SMB_RREG_FUSE_CMD) & (offset <= `SMB_RREG_FUSE_RETRY)) |
                  (linked & (is_fuse_tiles | is_fuse_link));
  wire writable = is_ra_cmd | is_ra_sel | is_fuse_cmd | is_fuse_pulse | is_fuse_retry |
                  is_fuse_tiles;

  // command fields in unstrobed bytes are taken as zero
  wire clear_bit   = wdata[`SMB_RACMD_CLEAR] & strb[0];
  wire apply_bit   = wdata[`SMB_RACMD_APPLY] & strb[0];
  wire program_bit = wdata[`SMB_FCMD_PROGRAM] & strb[0];

  reg               clear_pulse_reg;
  reg               apply_pulse_reg;
  reg               program_pulse_reg;
  reg [PULSE_W-1:0] pulse_reg;
  reg [RETRY_W-1:0] retry_reg;
  reg [ INST_W-1:0] sel_reg;
  reg [TILES_W-1:0] tiles_reg;

  // A command accepted in the previous cycle has not reached the fuse
  // controller's busy yet, so it counts as work here.
  wire fuse_working = fuse_busy | clear_pulse_reg | apply_pulse_reg | program_pulse_reg;
  wire allocating   = |ra_busy;
  wire cmd_blocked  = blk_lock | fuse_working | allocating;

  wire [FIELD_W-1:0] field_mask = {{8{strb[1]}}, {8{strb[0]}}};
  wire [PULSE_W-1:0] pulse_new  = (pulse_reg & ~field_mask) | (wdata[PULSE_W-1:0] & field_mask);
  wire [TILES_W-1:0] tiles_new  = (tiles_reg & ~field_mask) | (wdata[TILES_W-1:0] & field_mask);

  wire bad_ra_cmd  = is_ra_cmd & (clear_bit | apply_bit) & cmd_blocked;
  wire bad_program = is_fuse_cmd & program_bit & (cmd_blocked | fuse_image | secondary);
  wire bad_sel     = is_ra_sel & strb[0] & (wdata[INST_W-1:0] >= SEL_LIMIT);
  wire bad_pulse   = is_fuse_pulse & (fuse_working | (pulse_new == {PULSE_W{1'b0}}));
  wire bad_retry   = is_fuse_retry & fuse_working;
  wire bad_tiles   = is_fuse_tiles & fuse_working;

  wire write_err = ~writable | bad_ra_cmd | bad_program | bad_sel | bad_pulse | bad_retry |
                   bad_tiles;
  wire req_err   = ~mapped | (blk_write & write_err);

  wire wr_ok = blk_req & blk_write & ~req_err;
  wire rd_ok = blk_req & ~blk_write & ~req_err;

  assign blk_err = req_err;

  // ==========================================================================
  // Registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_pulse_reg   <= 1'b0;
      apply_pulse_reg   <= 1'b0;
      program_pulse_reg <= 1'b0;
      pulse_reg         <= `SMB_FUSE_PULSE_RESET;
      retry_reg         <= `SMB_FUSE_RETRY_RESET;
      sel_reg           <= {INST_W{1'b0}};
      tiles_reg         <= {TILES_W{1'b0}};
    end else begin
      clear_pulse_reg   <= wr_ok & is_ra_cmd & clear_bit;
      apply_pulse_reg   <= wr_ok & is_ra_cmd & apply_bit;
      program_pulse_reg <= wr_ok & is_fuse_cmd & program_bit;
      if (wr_ok & is_fuse_pulse) begin
        pulse_reg <= pulse_new;
      end
      if (wr_ok & is_fuse_retry & strb[0]) begin
        retry_reg <= wdata[RETRY_W-1:0];
      end
      if (wr_ok & is_ra_sel & strb[0]) begin
        sel_reg <= wdata[INST_W-1:0];
      end
      if (wr_ok & is_fuse_tiles) begin
        tiles_reg <= tiles_new;
      end
    end
  end

  assign cmd_clear   = clear_pulse_reg;
  assign cmd_apply   = apply_pulse_reg;
  assign cmd_program = program_pulse_reg;
  assign cfg_pulse   = pulse_reg;
  assign cfg_retry   = retry_reg;
  assign cfg_tiles   = tiles_reg;

  // ==========================================================================
  // Result views
  // ==========================================================================
  reg [VEC_W-1:0] repaired;
  reg [VEC_W-1:0] unrepairable;

  always @(*) begin : result_vectors
    integer i;
    repaired     = {VEC_W{1'b0}};
    unrepairable = {VEC_W{1'b0}};
    for (i = 0; i < NAB; i = i + 1) begin
      repaired[i]     = (ra_state[2*i+:2] == `SMB_RA_REPAIRED);
      unrepairable[i] = (ra_state[2*i+:2] == `SMB_RA_UNREPAIRABLE);
    end
  end

  // selected instance
  reg [        1:0] sel_state;
  reg               sel_busy;
  reg [        1:0] sel_row_en;
  reg [2*ROW_W-1:0] sel_row;
  reg [        1:0] sel_col_en;
  reg [2*COL_W-1:0] sel_col;
  reg [        1:0] sel_row_bad;
  reg [        1:0] sel_col_bad;
  reg [        1:0] sel_row_used;
  reg [        1:0] sel_col_used;

  always @(*) begin : select_view
    integer i;
    sel_state    = 2'd0;
    sel_busy     = 1'b0;
    sel_row_en   = 2'd0;
    sel_row      = {(2 * ROW_W) {1'b0}};
    sel_col_en   = 2'd0;
    sel_col      = {(2 * COL_W) {1'b0}};
    sel_row_bad  = 2'd0;
    sel_col_bad  = 2'd0;
    sel_row_used = 2'd0;
    sel_col_used = 2'd0;
    for (i = 0; i < NAB; i = i + 1) begin
      if (sel_reg == i[INST_W-1:0]) begin
        sel_state    = ra_state[2*i+:2];
        sel_busy     = ra_busy[i];
        sel_row_en   = ra_row_en[2*i+:2];
        sel_row      = ra_row[2*ROW_W*i+:2*ROW_W];
        sel_col_en   = ra_col_en[2*i+:2];
        sel_col      = ra_col[2*COL_W*i+:2*COL_W];
        sel_row_bad  = ra_row_bad[2*i+:2];
        sel_col_bad  = ra_col_bad[2*i+:2];
        sel_row_used = rep_row_en[2*i+:2];
        sel_col_used = rep_col_en[2*i+:2];
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  reg [WORD_W-1:0] read_word;

  always @(*) begin : read_mux
    read_word = {WORD_W{1'b0}};
    case (offset)
      `SMB_RREG_RA_REPAIRED_LO: read_word = repaired[WORD_W-1:0];
      `SMB_RREG_RA_REPAIRED_HI: read_word = repaired[VEC_W-1:WORD_W];
      `SMB_RREG_RA_UNREP_LO:    read_word = unrepairable[WORD_W-1:0];
      `SMB_RREG_RA_UNREP_HI:    read_word = unrepairable[VEC_W-1:WORD_W];
      `SMB_RREG_RA_SEL:         read_word[INST_W-1:0] = sel_reg;
      `SMB_RREG_RA_RESULT: begin
        read_word[`SMB_RAR_STATE_HI:`SMB_RAR_STATE_LO]       = sel_state;
        read_word[`SMB_RAR_BUSY]                             = sel_busy;
        read_word[`SMB_RAR_ROW_EN_HI:`SMB_RAR_ROW_EN_LO]     = sel_row_en;
        read_word[`SMB_RAR_COL_EN_HI:`SMB_RAR_COL_EN_LO]     = sel_col_en;
        read_word[`SMB_RAR_ROW_BAD_HI:`SMB_RAR_ROW_BAD_LO]   = sel_row_bad;
        read_word[`SMB_RAR_COL_BAD_HI:`SMB_RAR_COL_BAD_LO]   = sel_col_bad;
        read_word[`SMB_RAR_ROW_USED_HI:`SMB_RAR_ROW_USED_LO] = sel_row_used;
        read_word[`SMB_RAR_COL_USED_HI:`SMB_RAR_COL_USED_LO] = sel_col_used;
      end
      `SMB_RREG_RA_ROWS: begin
        read_word[`SMB_FREC_ROW0_LO+:ROW_W] = sel_row[0+:ROW_W];
        read_word[`SMB_FREC_ROW1_LO+:ROW_W] = sel_row[ROW_W+:ROW_W];
      end
      `SMB_RREG_RA_COLS: begin
        read_word[0+:COL_W]     = sel_col[0+:COL_W];
        read_word[COL_W+:COL_W] = sel_col[COL_W+:COL_W];
      end
      `SMB_RREG_FUSE_STATUS: begin
        read_word[`SMB_FST_BUSY]                             = fuse_busy;
        read_word[`SMB_FST_IMAGE]                            = fuse_image;
        read_word[`SMB_FST_BOOT_ERR]                         = fuse_boot_err;
        read_word[`SMB_FST_LINK_ERR]                         = fuse_link_err;
        read_word[`SMB_FST_PROG_DONE]                        = fuse_prog_done;
        read_word[`SMB_FST_VERIFY_ERR]                       = fuse_verify_err;
        read_word[`SMB_FST_PROG_ERR_HI:`SMB_FST_PROG_ERR_LO] = fuse_prog_err;
        read_word[`SMB_FST_WORDS_HI_HI:`SMB_FST_WORDS_HI_LO] = fuse_words[WORDS_W-1:8];
        read_word[`SMB_FST_WORDS_HI:`SMB_FST_WORDS_LO]       = fuse_words[7:0];
        read_word[`SMB_FST_RECORDS_HI:`SMB_FST_RECORDS_LO]   = fuse_records;
      end
      `SMB_RREG_FUSE_PULSE:     read_word[PULSE_W-1:0] = pulse_reg;
      `SMB_RREG_FUSE_RETRY:     read_word[RETRY_W-1:0] = retry_reg;
      `SMB_RREG_FUSE_TILES:     read_word[TILES_W-1:0] = tiles_reg;
      `SMB_RREG_FUSE_LINK: begin
        read_word[`SMB_FLK_FRAMES_HI:`SMB_FLK_FRAMES_LO]     = fuse_frames;
        read_word[`SMB_FLK_ATTEMPTS_HI:`SMB_FLK_ATTEMPTS_LO] = fuse_attempts;
        read_word[`SMB_FLK_WAITING]                          = fuse_waiting;
        read_word[`SMB_FLK_LOCKED]                           = fuse_locked;
        read_word[`SMB_FLK_PENDING]                          = fuse_pending;
      end
      default:                  read_word = {WORD_W{1'b0}};
    endcase
  end

  reg [WORD_W-1:0] rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= {WORD_W{1'b0}};
    end else begin
      rdata_reg <= rd_ok ? read_word : {WORD_W{1'b0}};
    end
  end

  assign blk_rdata = rdata_reg;

endmodule
