// ============================================================================
// smb_fuse_second.v : secondary side of the fuse image ring
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_second (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   enable,
    input wire [`SMB_TILE_W-1:0] tile_id,

    // fuse controller
    input  wire                         want_start,
    input  wire                         want_frame,
    input  wire                         hold_frame,
    input  wire                         can_lock,
    input  wire                         count_done,
    input  wire [`SMB_FHDR_COUNT_W-1:0] count,
    input  wire                         send_valid,
    input  wire [ `SMB_FUSE_DATA_W-1:0] send_word0,
    input  wire [ `SMB_FUSE_DATA_W-1:0] send_word1,
    input  wire                         collect_done,
    input  wire                         load_fail,
    output wire                         link_start,
    output wire                         link_frame,
    output wire                         link_restart,
    output wire                         poll_held,
    output wire                         poll_start,
    output wire                         collect_start,
    output wire                         send_ready,
    output wire                         last_attempt,

    // link, of whose words only the kind and opcode matter here
    input  wire                   rx_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SMB_LINK_W-1:0] rx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   rx_take,
    output wire                   tx_valid,
    output wire [`SMB_LINK_W-1:0] tx_word,
    input  wire                   tx_ready,

    // status
    output wire       locked,
    output wire [2:0] attempts,
    output wire [7:0] frames
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam LINK_W  = `SMB_LINK_W;
  localparam TILE_W  = `SMB_TILE_W;
  localparam COUNT_W = `SMB_FHDR_COUNT_W;

  localparam [2:0] ATTEMPTS_MAX = `SMB_LINK_ATTEMPTS;
  localparam [2:0] ATTEMPTS_END = ATTEMPTS_MAX - 1'b1;
  localparam [7:0] FRAMES_MAX   = 8'hff;

  `include "smb_link_word.vh"

  function [LINK_W-1:0] status_word;
    input [TILE_W-1:0] tile;
    input ready;
    input [COUNT_W-1:0] records;
    begin
      status_word = control_word(`SMB_LOP_STATUS, tile);
      status_word[`SMB_LCTL_READY] = ready;
      status_word[`SMB_LCTL_COUNT_HI:`SMB_LCTL_COUNT_LO] = records;
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg              request_reg;
  reg              request_next;
  reg [       2:0] attempts_reg;
  reg [       2:0] attempts_next;
  reg [       7:0] frames_reg;
  reg [       7:0] frames_next;
  reg              lock_reg;
  reg              lock_next;
  reg              handled_reg;
  reg              handled_next;
  reg              walking_reg;
  reg              walking_next;

  // words to insert ahead of the word held in the link
  reg              q0_valid_reg;
  reg              q0_valid_next;
  reg [LINK_W-1:0] q0_word_reg;
  reg [LINK_W-1:0] q0_word_next;
  reg              q1_valid_reg;
  reg              q1_valid_next;
  reg [LINK_W-1:0] q1_word_reg;
  reg [LINK_W-1:0] q1_word_next;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire [1:0] rx_kind    = rx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO];
  wire [3:0] rx_op      = rx_word[`SMB_LCTL_OP_HI:`SMB_LCTL_OP_LO];
  wire       rx_ctrl    = (rx_kind == `SMB_LINK_CTRL);
  wire       rx_start   = (rx_kind == `SMB_LINK_START) | (rx_ctrl & (rx_op == `SMB_LOP_INVALID));
  wire       rx_frame   = (rx_kind == `SMB_LINK_FRAME);
  wire       rx_poll    = rx_ctrl & (rx_op == `SMB_LOP_POLL);
  wire       rx_collect = rx_ctrl & (rx_op == `SMB_LOP_COLLECT);
  wire       rx_release = rx_ctrl & (rx_op == `SMB_LOP_RELEASE);

  // Inserted words go first, so a status or the records precede the word
  // that asked for them.
  wire       insert_due = q0_valid_reg | request_reg;
  wire       tx_fire    = enable & tx_ready & insert_due;
  wire       free       = enable & tx_ready & ~insert_due & rx_valid;

  // A word of the frame being loaded waits while the chain shifts, and a
  // poll or collect word waits until it has been answered.
  reg        pass;

  always @(*) begin : word_pass
    pass = 1'b1;
    if (rx_start) begin
      pass = want_start | ~(want_frame | hold_frame);
    end else if (rx_frame) begin
      pass = ~hold_frame;
    end else if (rx_poll || rx_collect) begin
      pass = handled_reg;
    end
  end

  // words of this tile
  wire [LINK_W-1:0] request_word = control_word(`SMB_LOP_REQUEST, tile_id);
  wire [LINK_W-1:0] abort_word   = control_word(`SMB_LOP_ABORT, tile_id);
  wire [LINK_W-1:0] busy_word    = status_word(tile_id, 1'b0, {COUNT_W{1'b0}});
  wire [LINK_W-1:0] ready_word   = status_word(tile_id, 1'b1, count);

  wire forward = free & pass;
  wire head    = enable & rx_valid & ~handled_reg & ~walking_reg & ~q0_valid_reg;
  wire lock_ok = ~lock_reg & can_lock;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : next_state
    request_next  = request_reg;
    attempts_next = attempts_reg;
    frames_next   = frames_reg;
    lock_next     = lock_reg;
    handled_next  = handled_reg;
    walking_next  = walking_reg;
    q0_valid_next = q0_valid_reg;
    q0_word_next  = q0_word_reg;
    q1_valid_next = q1_valid_reg;
    q1_word_next  = q1_word_reg;

    // insertion
    if (tx_fire && q0_valid_reg) begin
      q0_valid_next = q1_valid_reg;
      q0_word_next  = q1_word_reg;
      q1_valid_next = 1'b0;
    end else if (tx_fire) begin
      request_next = 1'b0;
    end

    // attempts
    if (load_fail) begin
      request_next  = (attempts_reg != ATTEMPTS_END);
      attempts_next = (attempts_reg == ATTEMPTS_MAX) ? ATTEMPTS_MAX : attempts_reg + 1'b1;
    end
    if (link_start) begin
      frames_next = (frames_reg == FRAMES_MAX) ? FRAMES_MAX : frames_reg + 1'b1;
    end

    // forwarded words; a frame start, a release or a collect ends a lock
    if (forward) begin
      handled_next = 1'b0;
      if (rx_start || rx_release || rx_collect) begin
        lock_next = 1'b0;
      end
    end

    // poll
    if (head && rx_poll && lock_ok) begin
      walking_next = 1'b1;
    end else if (head && rx_poll) begin
      handled_next  = 1'b1;
      q0_valid_next = 1'b1;
      q0_word_next  = busy_word;
    end
    if (count_done) begin
      lock_next     = 1'b1;
      walking_next  = 1'b0;
      handled_next  = 1'b1;
      q0_valid_next = 1'b1;
      q0_word_next  = ready_word;
    end

    // collection
    if (head && rx_collect && lock_reg) begin
      walking_next = 1'b1;
    end else if (head && rx_collect) begin
      handled_next  = 1'b1;
      q0_valid_next = 1'b1;
      q0_word_next  = abort_word;
    end
    if (send_valid && send_ready) begin
      q0_valid_next = 1'b1;
      q0_word_next  = {`SMB_LINK_RECORD, send_word0};
      q1_valid_next = 1'b1;
      q1_word_next  = {`SMB_LINK_RECORD, send_word1};
    end
    // the lock ends as the collect word leaves, behind the last record word
    if (collect_done) begin
      walking_next = 1'b0;
      handled_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg  <= 1'b1;
      attempts_reg <= 3'd0;
      frames_reg   <= 8'd0;
      lock_reg     <= 1'b0;
      handled_reg  <= 1'b0;
      walking_reg  <= 1'b0;
      q0_valid_reg <= 1'b0;
      q0_word_reg  <= {LINK_W{1'b0}};
      q1_valid_reg <= 1'b0;
      q1_word_reg  <= {LINK_W{1'b0}};
    end else begin
      request_reg  <= request_next;
      attempts_reg <= attempts_next;
      frames_reg   <= frames_next;
      lock_reg     <= lock_next;
      handled_reg  <= handled_next;
      walking_reg  <= walking_next;
      q0_valid_reg <= q0_valid_next;
      q0_word_reg  <= q0_word_next;
      q1_valid_reg <= q1_valid_next;
      q1_word_reg  <= q1_word_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign link_start    = forward & rx_start & want_start;
  assign link_frame    = forward & rx_frame & want_frame;
  assign link_restart  = enable & rx_valid & rx_start & want_frame;
  assign poll_held     = enable & rx_valid & rx_poll & ~handled_reg;
  assign poll_start    = head & rx_poll & lock_ok;
  assign collect_start = head & rx_collect & lock_reg;
  assign send_ready    = enable & ~q0_valid_reg & ~q1_valid_reg;
  assign last_attempt  = (attempts_reg == ATTEMPTS_END);

  assign rx_take       = forward;
  assign tx_valid      = tx_fire;
  assign tx_word       = ~tx_fire ? {LINK_W{1'b0}} : q0_valid_reg ? q0_word_reg : request_word;

  assign locked        = lock_reg;
  assign attempts      = attempts_reg;
  assign frames        = frames_reg;

endmodule
