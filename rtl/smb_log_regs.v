// ============================================================================
// smb_log_regs.v : diagnostic log register block
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_log_regs #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_INST = 48
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    // block port
    input  wire                                       blk_req,
    input  wire                                       blk_write,
    input  wire [                `SMB_BLK_ADDR_W-1:0] blk_addr,
    // every field of the block sits in the low two bytes
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                               31:0] blk_wdata,
    input  wire [                                3:0] blk_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                       blk_lock,
    output wire                                       blk_err,
    output wire [                               31:0] blk_rdata,
    // configuration
    output wire [                                1:0] cfg_mode,
    output wire [                    `SMB_INST_W-1:0] cfg_diag_inst,
    output wire [              `SMB_STOP_COUNT_W-1:0] cfg_stop_count,
    // commands, in the request cycle
    output wire                                       pop_req,
    output wire                                       clear_req,
    // log state
    input  wire [               `SMB_LOG_COUNT_W-1:0] log_count,
    input  wire [                `SMB_OVERFLOW_W-1:0] log_overflow,
    input  wire                                       log_ovf_sat,
    input  wire [                       NUM_CTRL-1:0] log_stopped,
    input  wire [                       NUM_CTRL-1:0] log_hold,
    input  wire [`SMB_BITMAP_BEATS*`SMB_BITMAP_W-1:0] head_record
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam WORD_W = 32;
  localparam BLK_W = `SMB_BLK_ADDR_W;
  localparam INST_W = `SMB_INST_W;
  localparam STOP_W = `SMB_STOP_COUNT_W;
  localparam MODE_W = 2;
  localparam ENTRY_W = 3;

  // byte offsets, and word indices on the block port
  localparam [`SMB_PADDR_W-1:0] OFF_MODE = `SMB_LREG_MODE;
  localparam [`SMB_PADDR_W-1:0] OFF_DIAG_INST = `SMB_LREG_DIAG_INST;
  localparam [`SMB_PADDR_W-1:0] OFF_STOP_COUNT = `SMB_LREG_STOP_COUNT;
  localparam [`SMB_PADDR_W-1:0] OFF_STATUS = `SMB_LREG_STATUS;
  localparam [`SMB_PADDR_W-1:0] OFF_OVERFLOW = `SMB_LREG_OVERFLOW;
  localparam [`SMB_PADDR_W-1:0] OFF_CMD = `SMB_LREG_CMD;
  localparam [`SMB_PADDR_W-1:0] OFF_ENTRY0 = `SMB_LREG_ENTRY0;
  localparam [`SMB_PADDR_W-1:0] OFF_ENTRY5 = `SMB_LREG_ENTRY5;

  localparam [BLK_W-1:0] R_MODE = OFF_MODE[BLK_W+1:2];
  localparam [BLK_W-1:0] R_DIAG_INST = OFF_DIAG_INST[BLK_W+1:2];
  localparam [BLK_W-1:0] R_STOP_COUNT = OFF_STOP_COUNT[BLK_W+1:2];
  localparam [BLK_W-1:0] R_STATUS = OFF_STATUS[BLK_W+1:2];
  localparam [BLK_W-1:0] R_OVERFLOW = OFF_OVERFLOW[BLK_W+1:2];
  localparam [BLK_W-1:0] R_CMD = OFF_CMD[BLK_W+1:2];
  localparam [BLK_W-1:0] R_ENTRY0 = OFF_ENTRY0[BLK_W+1:2];
  localparam [BLK_W-1:0] R_ENTRY5 = OFF_ENTRY5[BLK_W+1:2];

  localparam [MODE_W-1:0] MODE_RESERVED = 2'd3;
  localparam [INST_W-1:0] INST_LIMIT = NUM_INST[INST_W-1:0];

  // ==========================================================================
  // Decode and refusals
  // ==========================================================================
  wire is_mode = (blk_addr == R_MODE);
  wire is_diag = (blk_addr == R_DIAG_INST);
  wire is_stop = (blk_addr == R_STOP_COUNT);
  wire is_status = (blk_addr == R_STATUS);
  wire is_overflow = (blk_addr == R_OVERFLOW);
  wire is_cmd = (blk_addr == R_CMD);
  wire is_entry = (blk_addr >= R_ENTRY0) & (blk_addr <= R_ENTRY5);

  wire mapped = is_mode | is_diag | is_stop | is_status | is_overflow | is_cmd | is_entry;
  wire read_only = is_status | is_overflow | is_entry;
  wire lockable = is_mode | is_diag | is_stop;

  wire [MODE_W-1:0] mode_new = blk_wdata[MODE_W-1:0];
  wire [INST_W-1:0] diag_new = blk_wdata[INST_W-1:0];

  reg [MODE_W-1:0] mode_reg;
  reg [INST_W-1:0] diag_reg;
  reg [STOP_W-1:0] stop_reg;

  wire log_empty = (log_count == {`SMB_LOG_COUNT_W{1'b0}});
  wire stream_mode = (mode_reg == `SMB_LOG_MODE_STREAM);

  // LOG_CMD fields in unstrobed bytes are taken as zero
  wire pop_bit = blk_wdata[`SMB_LCMD_POP] & blk_wstrb[0];
  wire clear_bit = blk_wdata[`SMB_LCMD_CLEAR] & blk_wstrb[0];

  wire bad_mode = is_mode & blk_wstrb[0] & (mode_new == MODE_RESERVED);
  wire bad_diag = is_diag & blk_wstrb[0] & (diag_new >= INST_LIMIT);
  wire bad_cmd = is_cmd & ((pop_bit & (log_empty | stream_mode)) | (clear_bit & blk_lock));

  wire write_err = read_only | (lockable & blk_lock) | bad_mode | bad_diag | bad_cmd;

  assign blk_err = ~mapped | (blk_write & write_err);

  wire wr_ok = blk_req & blk_write & ~blk_err;

  // LOG_CMD acts one edge after its write, which keeps the command port's
  // address decode off the record store's write enable and read address.
  reg pop_req_reg;
  reg clear_req_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_req_reg   <= 1'b0;
      clear_req_reg <= 1'b0;
    end else begin
      pop_req_reg   <= wr_ok & is_cmd & pop_bit;
      clear_req_reg <= wr_ok & is_cmd & clear_bit;
    end
  end

  assign pop_req   = pop_req_reg;
  assign clear_req = clear_req_reg;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg <= `SMB_LOG_MODE_COUNT;
      diag_reg <= {INST_W{1'b0}};
      stop_reg <= {STOP_W{1'b0}};
    end else if (wr_ok) begin
      if (is_mode & blk_wstrb[0]) begin
        mode_reg <= mode_new;
      end
      if (is_diag & blk_wstrb[0]) begin
        diag_reg <= diag_new;
      end
      if (is_stop & blk_wstrb[0]) begin
        stop_reg[7:0] <= blk_wdata[7:0];
      end
      if (is_stop & blk_wstrb[1]) begin
        stop_reg[15:8] <= blk_wdata[15:8];
      end
    end
  end

  assign cfg_mode       = mode_reg;
  assign cfg_diag_inst  = diag_reg;
  assign cfg_stop_count = stop_reg;

  // ==========================================================================
  // Read data
  // ==========================================================================
  wire [ENTRY_W-1:0] entry_idx = blk_addr[ENTRY_W-1:0] - R_ENTRY0[ENTRY_W-1:0];

  reg  [ WORD_W-1:0] status_word;
  reg  [ WORD_W-1:0] entry_word;
  reg  [ WORD_W-1:0] read_word;
  reg  [ WORD_W-1:0] rdata_reg;

  always @(*) begin
    status_word = {WORD_W{1'b0}};
    status_word[`SMB_LST_COUNT_HI:`SMB_LST_COUNT_LO] = log_count;
    status_word[`SMB_LST_EMPTY] = log_empty;
    status_word[`SMB_LST_FULL] = (log_count == `SMB_LOG_DEPTH);
    status_word[`SMB_LST_OVF_SAT] = log_ovf_sat;
    status_word[`SMB_LST_STOPPED_LO+:NUM_CTRL] = log_stopped;
    status_word[`SMB_LST_HOLD_LO+:NUM_CTRL] = log_hold;
  end

  // ENTRY reads zero while the log is empty
  always @(*) begin : entry_mux
    integer k;
    entry_word = {WORD_W{1'b0}};
    for (k = 0; k < 2 * `SMB_BITMAP_BEATS; k = k + 1) begin
      if (entry_idx == k[ENTRY_W-1:0]) begin
        entry_word = head_record[k*WORD_W+:WORD_W];
      end
    end
    if (log_empty) begin
      entry_word = {WORD_W{1'b0}};
    end
  end

  always @(*) begin
    read_word = {WORD_W{1'b0}};
    if (is_mode) begin
      read_word[MODE_W-1:0] = mode_reg;
    end
    if (is_diag) begin
      read_word[INST_W-1:0] = diag_reg;
    end
    if (is_stop) begin
      read_word[STOP_W-1:0] = stop_reg;
    end
    if (is_status) begin
      read_word = status_word;
    end
    if (is_overflow) begin
      read_word = log_overflow;
    end
    if (is_entry) begin
      read_word = entry_word;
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
