// ============================================================================
// smb_lock_checker.sv : bound assertions for the programming lock
// ============================================================================
`include "smb_defs.vh"

module smb_lock_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`SMB_ROLE_W-1:0] fuse_role,
    input wire [`SMB_TILE_W-1:0] tile_id,
    input wire                   cmd_clear,
    input wire                   cmd_apply,
    input wire                   run_active,
    input wire                   ra_allocating,
    input wire                   busy,
    input wire                   waiting,
    input wire                   locked,
    input wire                   rx_valid,
    // only the kind and opcode of a received word are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SMB_LINK_W-1:0] rx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                   rx_take,
    input wire                   tx_valid,
    input wire [`SMB_LINK_W-1:0] tx_word
);

  localparam OP_W = `SMB_LCTL_OP_HI - `SMB_LCTL_OP_LO + 1;
  localparam COUNT_W = `SMB_LCTL_COUNT_HI - `SMB_LCTL_COUNT_LO + 1;

  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Word decode
  // ==========================================================================
  wire secondary = fuse_role == `SMB_ROLE_SECONDARY;
  wire primary = fuse_role == `SMB_ROLE_PRIMARY;

  wire [1:0] rx_kind = rx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO];
  wire [OP_W-1:0] rx_op = rx_word[`SMB_LCTL_OP_HI:`SMB_LCTL_OP_LO];
  wire rx_ctrl = rx_valid && rx_kind == `SMB_LINK_CTRL;
  wire rx_poll = rx_ctrl && rx_op == `SMB_LOP_POLL;
  wire rx_collect = rx_ctrl && rx_op == `SMB_LOP_COLLECT;
  wire rx_release = rx_ctrl && rx_op == `SMB_LOP_RELEASE;
  wire                      rx_start = rx_valid && (rx_kind == `SMB_LINK_START ||
                                                    (rx_ctrl && rx_op == `SMB_LOP_INVALID));

  wire [1:0] tx_kind = tx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO];
  wire [OP_W-1:0] tx_op = tx_word[`SMB_LCTL_OP_HI:`SMB_LCTL_OP_LO];
  wire [`SMB_TILE_W-1:0] tx_tile = tx_word[`SMB_LCTL_TILE_HI:`SMB_LCTL_TILE_LO];
  wire tx_ready_flag = tx_word[`SMB_LCTL_READY];
  wire [COUNT_W-1:0] tx_count = tx_word[`SMB_LCTL_COUNT_HI:`SMB_LCTL_COUNT_LO];
  wire tx_ctrl = tx_valid && tx_kind == `SMB_LINK_CTRL;
  wire tx_status = tx_ctrl && tx_op == `SMB_LOP_STATUS;
  wire tx_abort = tx_ctrl && tx_op == `SMB_LOP_ABORT;
  wire tx_record = tx_valid && tx_kind == `SMB_LINK_RECORD;

  // opcode, tile and, for a status word, the ready flag and the count
  wire [`SMB_LINK_W-1:0] ctrl_fields = {
    2'b11,
    {OP_W{1'b1}},
    {`SMB_TILE_W{1'b1}},
    tx_op == `SMB_LOP_STATUS,
    {(`SMB_LCTL_READY - `SMB_LCTL_COUNT_HI - 1) {1'b0}},
    {COUNT_W{tx_op == `SMB_LOP_STATUS}}
  };

  // ==========================================================================
  // Poll and collection model
  // ==========================================================================
  // A poll or collect word stays in the receive register from its arrival to
  // its take, and this tile inserts its answers in that window.
  reg rst_n_reg;
  reg rx_valid_reg;
  reg locked_reg;
  reg locked_in_poll;
  reg status_sent;
  reg [COUNT_W-1:0] status_count;
  reg collect_locked;
  reg abort_sent;
  reg [COUNT_W+1-1:0] record_words;

  wire arrival = rx_valid & ~rx_valid_reg;

  always @(posedge clk) begin
    rst_n_reg    <= rst_n;
    rx_valid_reg <= rx_valid;
    locked_reg   <= locked;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      locked_in_poll <= 1'b0;
      status_sent    <= 1'b0;
      status_count   <= {COUNT_W{1'b0}};
      collect_locked <= 1'b0;
      abort_sent     <= 1'b0;
      record_words   <= {(COUNT_W + 1) {1'b0}};
    end else begin
      if (arrival) begin
        locked_in_poll <= 1'b0;
        status_sent    <= 1'b0;
      end else if (locked && !locked_reg) begin
        locked_in_poll <= 1'b1;
      end
      if (tx_status) begin
        status_sent  <= 1'b1;
        status_count <= tx_count;
      end

      if (arrival && rx_collect) begin
        collect_locked <= locked;
        abort_sent     <= 1'b0;
        record_words   <= {(COUNT_W + 1) {1'b0}};
      end
      if (tx_abort) begin
        abort_sent <= 1'b1;
      end
      if (tx_record) begin
        record_words <= record_words + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // The checks skip the first cycle after a reset, whose values are the
  // reset values.
  default disable iff (!rst_n || !rst_n_reg || !reset_seen);

  // ==========================================================================
  // Locking
  // ==========================================================================
  a_lock_on_secondary :
  assert property (locked |-> secondary);

  a_lock_on_poll :
  assert property ($rose(locked) |-> $past(rx_poll));

  a_lock_when_ready :
  assert property ($rose(locked) |-> $past(!run_active && !ra_allocating && !waiting));

  // the wait and the lock are work that FUSE_STATUS.BUSY shows
  a_lock_is_work :
  assert property (locked || waiting |-> busy);

  a_ra_cmd_refused :
  assert property (locked |-> !cmd_clear && !cmd_apply);

  // ==========================================================================
  // Release
  // ==========================================================================
  a_release_unlocks :
  assert property (rx_take && rx_release |=> !locked);

  a_frame_start_unlocks :
  assert property (rx_take && rx_start |=> !locked);

  a_collect_unlocks :
  assert property (rx_take && rx_collect |=> !locked);

  a_unlock_at_step_end :
  assert property ($fell(locked) |-> $past(rx_release || rx_start || rx_collect));

  // ==========================================================================
  // Answers of a secondary
  // ==========================================================================
  a_status_in_poll :
  assert property (tx_status |-> secondary && rx_poll && !status_sent);

  // the lock can rise with the status word
  a_status_ready_is_lock :
  assert property (tx_status |-> tx_ready_flag == (locked_in_poll || (locked && !locked_reg)) &&
      (locked || !tx_ready_flag));

  a_poll_answered :
  assert property (rx_take && rx_poll && secondary |-> status_sent);

  a_abort_in_collect :
  assert property (tx_abort |-> secondary && rx_collect && !collect_locked && !abort_sent);

  a_records_while_locked :
  assert property (tx_record |-> secondary && rx_collect && collect_locked && locked);

  a_collect_answered :
  assert property (rx_take && rx_collect && secondary |->
      collect_locked ? record_words == {status_count, 1'b0} : abort_sent);

  // record word 0 carries the tile number, word 1 only rows
  a_record_tile :
  assert property (tx_record && !record_words[0] |->
      tx_word[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO] == tile_id && tx_word[31:30] == 2'b00);

  a_ctrl_word_format :
  assert property (tx_ctrl |-> tx_tile == tile_id && (tx_word & ~ctrl_fields) == '0);

  a_ctrl_opcode_by_role :
  assert property (tx_ctrl |->
      secondary ? tx_op inside {`SMB_LOP_REQUEST, `SMB_LOP_STATUS, `SMB_LOP_ABORT} :
      primary && tx_op inside {`SMB_LOP_INVALID, `SMB_LOP_POLL, `SMB_LOP_COLLECT,
                               `SMB_LOP_RELEASE});

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_fuse_ctrl smb_lock_checker u_lock_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .fuse_role    (fuse_role),
    .tile_id      (tile_id),
    .cmd_clear    (cmd_clear),
    .cmd_apply    (cmd_apply),
    .run_active   (run_active),
    .ra_allocating(ra_allocating),
    .busy         (busy),
    .waiting      (waiting),
    .locked       (locked),
    .rx_valid     (rx_valid),
    .rx_word      (rx_word),
    .rx_take      (rx_take),
    .tx_valid     (tx_valid),
    .tx_word      (tx_word)
);
