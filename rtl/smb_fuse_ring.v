// ============================================================================
// smb_fuse_ring.v : primary side of the fuse image ring
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_ring (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   enable,
    input wire [`SMB_TILE_W-1:0] tile_id,
    input wire [           15:0] cfg_tiles,

    // commands from the fuse controller, one-cycle pulses
    input wire                         cmd_program,
    input wire                         cmd_bcast,
    input wire                         cmd_poll,
    input wire                         cmd_collect,
    input wire                         cmd_release,
    input wire                         boot_invalid,
    input wire [`SMB_FHDR_COUNT_W-1:0] own_index,
    input wire [ `SMB_FUSE_DATA_W-1:0] own_check,

    // fuse array
    output reg                         read_start,
    output reg                         write_start,
    output reg  [`SMB_FUSE_ADDR_W-1:0] start_addr,
    output reg  [`SMB_FUSE_DATA_W-1:0] start_data,
    input  wire                        read_done,
    input  wire                        read_expired,
    input  wire [`SMB_FUSE_DATA_W-1:0] read_data,
    input  wire                        write_done,
    input  wire                        write_failed,

    // no-progress timer
    output reg  timer_restart,
    input  wire timer_expired,

    // link
    input  wire                   rx_valid,
    input  wire [`SMB_LINK_W-1:0] rx_word,
    output wire                   rx_take,
    output wire                   tx_valid,
    output wire [`SMB_LINK_W-1:0] tx_word,
    input  wire                   tx_ready,

    // results
    output wire                   bcast_want,
    output reg                    own_go,
    output reg                    done,
    output reg                    success,
    output wire                   pending,
    output wire [            7:0] frames,
    output wire                   link_err,
    output wire [`SMB_PERR_W-1:0] prog_err
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam LINK_W  = `SMB_LINK_W;
  localparam TILE_W  = `SMB_TILE_W;
  localparam COUNT_W = `SMB_FHDR_COUNT_W;
  localparam PERR_W  = `SMB_PERR_W;
  localparam TILES   = 1 << TILE_W;
  localparam TABLE_W = TILES * COUNT_W;
  localparam SIZE_W  = FA_W + 1;

  localparam [7:0] FRAMES_MAX = 8'hff;

  localparam STATE_W                  = 4;
  localparam [STATE_W-1:0] ST_IDLE    = 4'd0;
  localparam [STATE_W-1:0] ST_BCAST   = 4'd1;
  localparam [STATE_W-1:0] ST_POLL    = 4'd2;
  localparam [STATE_W-1:0] ST_OWN     = 4'd3;
  localparam [STATE_W-1:0] ST_COLLECT = 4'd4;
  localparam [STATE_W-1:0] ST_RECORD  = 4'd5;
  localparam [STATE_W-1:0] ST_CHECK   = 4'd6;
  localparam [STATE_W-1:0] ST_HEADER  = 4'd7;
  localparam [STATE_W-1:0] ST_RELEASE = 4'd8;

  `include "smb_link_word.vh"

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [ STATE_W-1:0] state_reg;
  reg [ STATE_W-1:0] state_next;
  reg                send_valid_reg;
  reg                send_valid_next;
  reg [  LINK_W-1:0] send_word_reg;
  reg [  LINK_W-1:0] send_word_next;
  reg                pending_reg;
  reg                pending_next;
  reg [         7:0] frames_reg;
  reg [         7:0] frames_next;
  reg                link_err_reg;
  reg                link_err_next;
  reg [  PERR_W-1:0] prog_err_reg;
  reg [  PERR_W-1:0] prog_err_next;

  // broadcast: words read, sent and returned
  reg                reading_reg;
  reg                reading_next;
  reg                known_reg;
  reg                known_next;
  reg                failed_reg;
  reg                failed_next;
  reg [  SIZE_W-1:0] next_reg;
  reg [  SIZE_W-1:0] next_next;
  reg [  SIZE_W-1:0] total_reg;
  reg [  SIZE_W-1:0] total_next;
  reg [  SIZE_W-1:0] sent_reg;
  reg [  SIZE_W-1:0] sent_next;
  reg [  LINK_W-1:0] sent_xor_reg;
  reg [  LINK_W-1:0] sent_xor_next;
  reg                back_reg;
  reg                back_next;
  reg [  SIZE_W-1:0] back_count_reg;
  reg [  SIZE_W-1:0] back_count_next;
  reg [  LINK_W-1:0] back_xor_reg;
  reg [  LINK_W-1:0] back_xor_next;

  // poll: status words and the record count of every tile
  reg [  TILE_W-1:0] last_tile_reg;
  reg [  TILE_W-1:0] last_tile_next;
  reg [   TILES-1:0] seen_reg;
  reg [   TILES-1:0] seen_next;
  reg                order_bad_reg;
  reg                order_bad_next;
  reg                not_ready_reg;
  reg                not_ready_next;
  reg                too_large_reg;
  reg                too_large_next;
  reg [ COUNT_W-1:0] sum_reg;
  reg [ COUNT_W-1:0] sum_next;
  reg [ TABLE_W-1:0] left_reg;
  reg [ TABLE_W-1:0] left_next;

  // collection
  reg [    FA_W-1:0] addr_reg;
  reg [    FA_W-1:0] addr_next;
  reg [    FD_W-1:0] check_reg;
  reg [    FD_W-1:0] check_next;
  reg                word1_reg;
  reg                word1_next;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire [        1:0] rx_kind    = rx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO];
  wire [        3:0] rx_op      = rx_word[`SMB_LCTL_OP_HI:`SMB_LCTL_OP_LO];
  wire               rx_ctrl    = (rx_kind == `SMB_LINK_CTRL);
  wire               rx_invalid = rx_ctrl & (rx_op == `SMB_LOP_INVALID);
  wire               rx_start   = (rx_kind == `SMB_LINK_START) | rx_invalid;
  wire               rx_frame   = (rx_kind == `SMB_LINK_FRAME);
  wire               rx_record  = (rx_kind == `SMB_LINK_RECORD);
  wire               rx_request = rx_ctrl & (rx_op == `SMB_LOP_REQUEST);
  wire               rx_status  = rx_ctrl & (rx_op == `SMB_LOP_STATUS);
  wire               rx_poll    = rx_ctrl & (rx_op == `SMB_LOP_POLL);
  wire               rx_collect = rx_ctrl & (rx_op == `SMB_LOP_COLLECT);
  wire               rx_abort   = rx_ctrl & (rx_op == `SMB_LOP_ABORT);
  wire [ TILE_W-1:0] rx_tile    = rx_word[`SMB_LCTL_TILE_HI:`SMB_LCTL_TILE_LO];
  wire [ TILE_W-1:0] rec_tile   = rx_word[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO];
  wire [COUNT_W-1:0] rx_count   = rx_word[`SMB_LCTL_COUNT_HI:`SMB_LCTL_COUNT_LO];

  wire               tx_fire = enable & send_valid_reg & tx_ready;
  wire               rx_here = enable & rx_valid & ~tx_fire;

  // The poll and collect words must be out before their answers count.
  wire               sent_out = ~send_valid_reg;

  wire [  TILES-1:0] expected  = cfg_tiles & ~({{(TILES - 1) {1'b0}}, 1'b1} << tile_id);
  wire [  COUNT_W:0] sum_add   = {1'b0, sum_reg} + {1'b0, rx_count};
  wire [COUNT_W-1:0] tile_left = left_reg[rec_tile*COUNT_W+:COUNT_W];
  wire [   FD_W-1:0] header    = {`SMB_FUSE_MAGIC, 7'd0, sum_reg};

  // control words of this tile
  wire [ LINK_W-1:0] invalid_word = control_word(`SMB_LOP_INVALID, tile_id);
  wire [ LINK_W-1:0] poll_word    = control_word(`SMB_LOP_POLL, tile_id);
  wire [ LINK_W-1:0] collect_word = control_word(`SMB_LOP_COLLECT, tile_id);
  wire [ LINK_W-1:0] release_word = control_word(`SMB_LOP_RELEASE, tile_id);

  wire               back_full = back_reg & known_reg & (back_count_reg == total_reg);
  wire               back_same = (sent_reg == total_reg) & (back_xor_reg == sent_xor_reg);
  wire               bcast_ok  = back_full & back_same;

  wire [ PERR_W-1:0] poll_code = (order_bad_reg || (seen_reg != expected)) ? `SMB_PERR_TILES :
                                 not_ready_reg ? `SMB_PERR_NOT_READY :
                                 too_large_reg ? `SMB_PERR_TOO_LARGE : `SMB_PERR_NONE;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  reg take;

  always @(*) begin : next_state
    reg release_ring;

    state_next      = state_reg;
    send_valid_next = send_valid_reg & ~tx_fire;
    send_word_next  = send_word_reg;
    pending_next    = pending_reg;
    frames_next     = frames_reg;
    link_err_next   = link_err_reg;
    prog_err_next   = prog_err_reg;
    reading_next    = reading_reg;
    known_next      = known_reg;
    failed_next     = failed_reg;
    next_next       = next_reg;
    total_next      = total_reg;
    sent_next       = sent_reg;
    sent_xor_next   = sent_xor_reg;
    back_next       = back_reg;
    back_count_next = back_count_reg;
    back_xor_next   = back_xor_reg;
    last_tile_next  = last_tile_reg;
    seen_next       = seen_reg;
    order_bad_next  = order_bad_reg;
    not_ready_next  = not_ready_reg;
    too_large_next  = too_large_reg;
    sum_next        = sum_reg;
    left_next       = left_reg;
    addr_next       = addr_reg;
    check_next      = check_reg;
    word1_next      = word1_reg;
    read_start      = 1'b0;
    write_start     = 1'b0;
    start_addr      = {FA_W{1'b0}};
    start_data      = {FD_W{1'b0}};
    timer_restart   = 1'b0;
    own_go          = 1'b0;
    done            = 1'b0;
    success         = 1'b0;
    take            = rx_here;
    release_ring    = 1'b0;

    // Every word that reaches the primary ends here, and a request is noted
    // whatever the primary is doing.
    if (take && rx_request) begin
      pending_next = 1'b1;
    end

    if (cmd_program) begin
      link_err_next = 1'b0;
      prog_err_next = `SMB_PERR_NONE;
    end

    case (state_reg)
      // ----------------------------------------------------------------------
      // broadcast
      // ----------------------------------------------------------------------
      ST_IDLE: begin
        if (cmd_bcast) begin
          state_next      = ST_BCAST;
          frames_next     = (frames_reg == FRAMES_MAX) ? FRAMES_MAX : frames_reg + 1'b1;
          link_err_next   = 1'b0;
          timer_restart   = 1'b1;
          failed_next     = 1'b0;
          sent_next       = {SIZE_W{1'b0}};
          sent_xor_next   = {LINK_W{1'b0}};
          back_next       = 1'b0;
          back_count_next = {SIZE_W{1'b0}};
          back_xor_next   = {LINK_W{1'b0}};
          next_next       = {SIZE_W{1'b0}};
          total_next      = {SIZE_W{1'b0}};
          if (boot_invalid) begin
            send_valid_next = 1'b1;
            send_word_next  = invalid_word;
            known_next      = 1'b1;
            next_next       = {{(SIZE_W - 1) {1'b0}}, 1'b1};
            total_next      = {{(SIZE_W - 1) {1'b0}}, 1'b1};
          end else begin
            known_next   = 1'b0;
            reading_next = 1'b1;
            read_start   = 1'b1;
          end
        end else if (cmd_poll) begin
          state_next      = ST_POLL;
          send_valid_next = 1'b1;
          send_word_next  = poll_word;
          timer_restart   = 1'b1;
          last_tile_next  = tile_id;
          seen_next       = {TILES{1'b0}};
          order_bad_next  = 1'b0;
          not_ready_next  = 1'b0;
          too_large_next  = 1'b0;
          sum_next        = own_index;
          left_next       = {TABLE_W{1'b0}};
        end
      end

      // The image is read again, one word at a time, and every word goes
      // out before the next is read.
      ST_BCAST: begin
        if (read_done) begin
          reading_next    = 1'b0;
          send_valid_next = 1'b1;
          send_word_next  = {`SMB_LINK_FRAME, read_data};
          next_next       = next_reg + 1'b1;
          if (next_reg == {SIZE_W{1'b0}}) begin
            send_word_next = {`SMB_LINK_START, read_data};
            known_next     = 1'b1;
            total_next     = (read_data == {FD_W{1'b0}}) ? {{(SIZE_W - 1) {1'b0}}, 1'b1} :
                             {1'b0, read_data[COUNT_W-1:0], 1'b1} + 1'b1;
          end
        end else if (read_expired) begin
          reading_next = 1'b0;
          failed_next  = 1'b1;
        end else if (!reading_reg && !send_valid_reg && known_reg && !failed_reg &&
                     (next_reg != total_reg)) begin
          reading_next = 1'b1;
          read_start   = 1'b1;
          start_addr   = next_reg[FA_W-1:0];
        end

        if (tx_fire) begin
          sent_next     = sent_reg + 1'b1;
          sent_xor_next = sent_xor_reg ^ send_word_reg;
          timer_restart = 1'b1;
          if (sent_reg == {SIZE_W{1'b0}}) begin
            pending_next = 1'b0;
          end
        end

        // the returning frame, from its first word on
        if (take && (sent_reg != {SIZE_W{1'b0}})) begin
          if (rx_start && back_reg) begin
            failed_next = 1'b1;
          end else if (rx_start) begin
            back_next       = 1'b1;
            back_count_next = {{(SIZE_W - 1) {1'b0}}, 1'b1};
            back_xor_next   = rx_word;
            timer_restart   = 1'b1;
          end else if (rx_frame && back_reg) begin
            back_count_next = back_count_reg + 1'b1;
            back_xor_next   = back_xor_reg ^ rx_word;
            timer_restart   = 1'b1;
          end
        end

        // A read in flight is waited for, so the array is idle at the end.
        if ((back_full || failed_reg || timer_expired) && !reading_reg) begin
          state_next      = ST_IDLE;
          send_valid_next = 1'b0;
          link_err_next   = ~bcast_ok;
          done            = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // programming
      // ----------------------------------------------------------------------
      ST_POLL: begin
        if (take && sent_out) begin
          timer_restart = 1'b1;
          if (rx_status) begin
            last_tile_next = rx_tile;
            seen_next      = seen_reg | ({{(TILES - 1) {1'b0}}, 1'b1} << rx_tile);
            sum_next       = sum_add[COUNT_W-1:0];
            left_next[rx_tile*COUNT_W+:COUNT_W] = rx_count;
            if (rx_tile <= last_tile_reg) begin
              order_bad_next = 1'b1;
            end
            if (!rx_word[`SMB_LCTL_READY]) begin
              not_ready_next = 1'b1;
            end
            if (sum_add[COUNT_W]) begin
              too_large_next = 1'b1;
            end
          end else if (rx_poll && (poll_code == `SMB_PERR_NONE)) begin
            state_next = ST_OWN;
            own_go     = 1'b1;
          end else if (rx_poll) begin
            prog_err_next = poll_code;
            release_ring  = 1'b1;
          end
        end else if (timer_expired) begin
          prog_err_next = `SMB_PERR_TIMEOUT;
          link_err_next = 1'b1;
          release_ring  = 1'b1;
        end
      end

      ST_OWN: begin
        if (cmd_collect) begin
          state_next      = ST_COLLECT;
          send_valid_next = 1'b1;
          send_word_next  = collect_word;
          timer_restart   = 1'b1;
          addr_next       = {own_index, 1'b1};
          check_next      = own_check;
          word1_next      = 1'b0;
        end else if (cmd_release) begin
          release_ring = 1'b1;
        end
      end

      // A record word stays in the link until it is programmed, so the
      // primary's pace holds the ring.
      ST_COLLECT: begin
        if (rx_here && sent_out && rx_record && (word1_reg || (tile_left != 0))) begin
          state_next  = ST_RECORD;
          take        = 1'b0;
          write_start = 1'b1;
          start_addr  = addr_reg;
          start_data  = rx_word[FD_W-1:0];
        end else if (take && sent_out) begin
          timer_restart = 1'b1;
          if (rx_record || rx_abort) begin
            prog_err_next = rx_abort ? `SMB_PERR_ABORT : `SMB_PERR_COUNT;
            link_err_next = 1'b1;
            release_ring  = 1'b1;
          end else if (rx_collect && (left_reg != {TABLE_W{1'b0}})) begin
            prog_err_next = `SMB_PERR_COUNT;
            link_err_next = 1'b1;
            release_ring  = 1'b1;
          end else if (rx_collect) begin
            state_next  = ST_CHECK;
            write_start = 1'b1;
            start_addr  = addr_reg;
            start_data  = check_reg ^ header;
          end
        end else if (timer_expired) begin
          prog_err_next = `SMB_PERR_TIMEOUT;
          link_err_next = 1'b1;
          release_ring  = 1'b1;
        end
      end

      ST_RECORD: begin
        take = rx_here & (write_done | write_failed);
        if (write_done) begin
          state_next    = ST_COLLECT;
          timer_restart = 1'b1;
          addr_next     = addr_reg + 1'b1;
          check_next    = check_reg ^ rx_word[FD_W-1:0];
          word1_next    = ~word1_reg;
          if (!word1_reg) begin
            left_next[rec_tile*COUNT_W+:COUNT_W] = tile_left - 1'b1;
          end
        end else if (write_failed) begin
          release_ring = 1'b1;
        end
      end

      // the check word, then the header with the count of every tile
      ST_CHECK: begin
        if (write_done) begin
          state_next  = ST_HEADER;
          write_start = 1'b1;
          start_data  = header;
        end else if (write_failed) begin
          release_ring = 1'b1;
        end
      end

      ST_HEADER: begin
        if (write_done) begin
          state_next = ST_IDLE;
          done       = 1'b1;
          success    = 1'b1;
        end else if (write_failed) begin
          release_ring = 1'b1;
        end
      end

      ST_RELEASE: begin
        if (tx_fire || timer_expired) begin
          state_next      = ST_IDLE;
          send_valid_next = 1'b0;
          done            = 1'b1;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // Every programming that does not succeed ends with a release word.
    if (release_ring) begin
      state_next      = ST_RELEASE;
      send_valid_next = 1'b1;
      send_word_next  = release_word;
      timer_restart   = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      send_valid_reg <= 1'b0;
      send_word_reg  <= {LINK_W{1'b0}};
      pending_reg    <= 1'b0;
      frames_reg     <= 8'd0;
      link_err_reg   <= 1'b0;
      prog_err_reg   <= `SMB_PERR_NONE;
      reading_reg    <= 1'b0;
      known_reg      <= 1'b0;
      failed_reg     <= 1'b0;
      next_reg       <= {SIZE_W{1'b0}};
      total_reg      <= {SIZE_W{1'b0}};
      sent_reg       <= {SIZE_W{1'b0}};
      sent_xor_reg   <= {LINK_W{1'b0}};
      back_reg       <= 1'b0;
      back_count_reg <= {SIZE_W{1'b0}};
      back_xor_reg   <= {LINK_W{1'b0}};
      last_tile_reg  <= {TILE_W{1'b0}};
      seen_reg       <= {TILES{1'b0}};
      order_bad_reg  <= 1'b0;
      not_ready_reg  <= 1'b0;
      too_large_reg  <= 1'b0;
      sum_reg        <= {COUNT_W{1'b0}};
      left_reg       <= {TABLE_W{1'b0}};
      addr_reg       <= {FA_W{1'b0}};
      check_reg      <= {FD_W{1'b0}};
      word1_reg      <= 1'b0;
    end else begin
      state_reg      <= state_next;
      send_valid_reg <= send_valid_next;
      send_word_reg  <= send_word_next;
      pending_reg    <= pending_next;
      frames_reg     <= frames_next;
      link_err_reg   <= link_err_next;
      prog_err_reg   <= prog_err_next;
      reading_reg    <= reading_next;
      known_reg      <= known_next;
      failed_reg     <= failed_next;
      next_reg       <= next_next;
      total_reg      <= total_next;
      sent_reg       <= sent_next;
      sent_xor_reg   <= sent_xor_next;
      back_reg       <= back_next;
      back_count_reg <= back_count_next;
      back_xor_reg   <= back_xor_next;
      last_tile_reg  <= last_tile_next;
      seen_reg       <= seen_next;
      order_bad_reg  <= order_bad_next;
      not_ready_reg  <= not_ready_next;
      too_large_reg  <= too_large_next;
      sum_reg        <= sum_next;
      left_reg       <= left_next;
      addr_reg       <= addr_next;
      check_reg      <= check_next;
      word1_reg      <= word1_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rx_take    = take;
  assign tx_valid   = tx_fire;
  assign tx_word    = tx_fire ? send_word_reg : {LINK_W{1'b0}};

  assign bcast_want = enable & pending_reg & (state_reg == ST_IDLE);
  assign pending    = pending_reg;
  assign frames     = frames_reg;
  assign link_err   = link_err_reg;
  assign prog_err   = prog_err_reg;

endmodule
