// ============================================================================
// smb_fuse_ctrl.v : fuse boot load, programming and image broadcast
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_ctrl #(
    parameter NUM_A        = `SMB_FULL_NUM_A,
    parameter NUM_B        = `SMB_FULL_NUM_B,
    parameter LINK_LIMIT_W = `SMB_LINK_LIMIT_W_TILE
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [`SMB_ROLE_W-1:0] fuse_role,
    input wire [`SMB_TILE_W-1:0] tile_id,

    // commands from the repair register block, one-cycle pulses
    input wire                         cmd_clear,
    input wire                         cmd_apply,
    input wire                         cmd_program,
    input wire [`SMB_FUSE_PULSE_W-1:0] cfg_pulse,
    input wire [`SMB_FUSE_RETRY_W-1:0] cfg_retry,
    input wire [                 15:0] cfg_tiles,

    // what keeps a secondary from answering a poll ready
    input wire run_active,
    input wire ra_allocating,

    // repair chain and RA slices
    output wire chain_shift,
    output wire chain_capture,
    output wire chain_update,
    output wire chain_in,
    input  wire chain_out,
    output wire ra_clear,

    // status
    output wire                         busy,
    output wire                         image,
    output wire                         prog_done,
    output wire                         verify_err,
    output wire                         link_err,
    output wire [      `SMB_PERR_W-1:0] prog_err,
    output wire [`SMB_FUSE_WORDS_W-1:0] words,
    output wire [                  7:0] records,
    output wire [                  7:0] frames,
    output wire [                  2:0] attempts,
    output wire                         waiting,
    output wire                         locked,
    output wire                         pending,
    output wire                         repair_ready,
    output wire                         repair_error,

    // fuse array
    output wire [`SMB_FUSE_ADDR_W-1:0] m_fuse_addr,
    output wire                        m_fuse_rd,
    input  wire [`SMB_FUSE_DATA_W-1:0] m_fuse_rdata,
    input  wire                        m_fuse_rvalid,
    output wire                        m_fuse_prog,
    output wire [`SMB_FUSE_DATA_W-1:0] m_fuse_wdata,

    // fuse link
    input  wire                   rx_valid,
    input  wire [`SMB_LINK_W-1:0] rx_word,
    output wire                   rx_take,
    output wire                   rx_forward,
    output wire                   tx_valid,
    output wire [`SMB_LINK_W-1:0] tx_word,
    input  wire                   tx_ready
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam TILE_W  = `SMB_TILE_W;
  localparam LINK_W  = `SMB_LINK_W;
  localparam COUNT_W = `SMB_FHDR_COUNT_W;
  localparam WORDS_W = `SMB_FUSE_WORDS_W;
  localparam TIMER_W = LINK_LIMIT_W;

  // The array may still answer a read issued before a reset, so the first
  // read waits out the longest read latency.
  localparam [TIMER_W-1:0] DRAIN_LAST = 16;

  // controller states
  localparam STATE_W                  = 4;
  localparam [STATE_W-1:0] ST_DRAIN   = 4'd0;
  localparam [STATE_W-1:0] ST_LOAD    = 4'd1;
  localparam [STATE_W-1:0] ST_UPDATE  = 4'd2;
  localparam [STATE_W-1:0] ST_CLEAR   = 4'd3;
  localparam [STATE_W-1:0] ST_IDLE    = 4'd4;
  localparam [STATE_W-1:0] ST_CAPTURE = 4'd5;
  localparam [STATE_W-1:0] ST_WALK    = 4'd6;
  localparam [STATE_W-1:0] ST_WRITE   = 4'd7;
  localparam [STATE_W-1:0] ST_SEND    = 4'd8;
  localparam [STATE_W-1:0] ST_RING    = 4'd9;
  localparam [STATE_W-1:0] ST_LOCKED  = 4'd10;

  // the word being programmed
  localparam STEP_W                   = 2;
  localparam [STEP_W-1:0] STEP_HEADER = 2'd0;
  localparam [STEP_W-1:0] STEP_REC0   = 2'd1;
  localparam [STEP_W-1:0] STEP_REC1   = 2'd2;
  localparam [STEP_W-1:0] STEP_CHECK  = 2'd3;

  localparam MODE_W                    = 2;
  localparam [MODE_W-1:0] MODE_BOOT    = 2'd0;
  localparam [MODE_W-1:0] MODE_APPLY   = 2'd1;
  localparam [MODE_W-1:0] MODE_PROGRAM = 2'd2;

  // ==========================================================================
  // Role
  // ==========================================================================
  wire              primary   = (fuse_role == `SMB_ROLE_PRIMARY);
  wire              secondary = (fuse_role == `SMB_ROLE_SECONDARY);
  wire              multi     = primary | secondary;
  wire [TILE_W-1:0] own_tile  = multi ? tile_id : {TILE_W{1'b0}};

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [ MODE_W-1:0] mode_reg;
  reg [ MODE_W-1:0] mode_next;
  reg [ STEP_W-1:0] step_reg;
  reg [ STEP_W-1:0] step_next;
  reg [TIMER_W-1:0] timer_reg;
  reg [TIMER_W-1:0] timer_next;
  reg               counting_reg;
  reg               counting_next;

  // status
  reg               ready_reg;
  reg               ready_next;
  reg               error_reg;
  reg               error_next;
  reg               image_reg;
  reg               image_next;
  reg               prog_done_reg;
  reg               prog_done_next;
  reg               verify_err_reg;
  reg               verify_err_next;
  reg [WORDS_W-1:0] words_reg;
  reg [WORDS_W-1:0] words_next;
  reg [        7:0] records_reg;
  reg [        7:0] records_next;

  // ==========================================================================
  // Units
  // ==========================================================================
  // array
  wire            read_done;
  wire            read_expired;
  wire [FD_W-1:0] read_data;
  wire            write_done;
  wire            write_failed;
  wire [FA_W-1:0] array_addr;
  reg             read;
  reg             write;
  reg  [FA_W-1:0] start_addr;
  reg  [FD_W-1:0] start_data;

  // image and chain walk
  wire               fetch;
  wire [   FA_W-1:0] fetch_addr;
  wire               want_word;
  wire               at_header;
  wire               header_taken;
  wire               walk_reject;
  wire               blank;
  wire               loaded;
  wire [        7:0] applied;
  wire               walk_end;
  wire               rec_ready;
  wire [   FD_W-1:0] rec_word0;
  wire [   FD_W-1:0] rec_word1;
  wire [COUNT_W-1:0] index;
  wire [   FD_W-1:0] check;
  reg                load_start;
  reg                load_abort;
  reg                walk_start;
  reg                rec_done;

  // primary side of the ring
  wire              ring_read;
  wire              ring_write;
  wire [  FA_W-1:0] ring_addr;
  wire [  FD_W-1:0] ring_data;
  wire              ring_restart;
  wire              ring_want;
  wire              ring_own;
  wire              ring_done;
  wire              ring_success;
  wire              ring_take;
  wire              ring_tx_valid;
  wire [LINK_W-1:0] ring_tx_word;
  wire [       7:0] ring_frames;
  wire              ring_bcast;
  wire              ring_poll;
  wire              ring_collect;
  wire              ring_release;

  // secondary side
  wire              link_start;
  wire              link_frame;
  wire              link_restart;
  wire              poll_held;
  wire              poll_start;
  wire              collect_start;
  wire              send_ready;
  wire              last_attempt;
  wire              second_take;
  wire              second_tx_valid;
  wire [LINK_W-1:0] second_tx_word;
  wire [       7:0] second_frames;
  reg               count_done;
  reg               collect_done;
  reg               load_fail;

  // ==========================================================================
  // Decode
  // ==========================================================================
  // A secondary takes its image words from the link, everyone else from the
  // array.
  wire [FD_W-1:0] word       = secondary ? rx_word[FD_W-1:0] : read_data;
  wire            word_valid = secondary ? (link_start | link_frame) : read_done;
  wire [     1:0] kind       = rx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO];
  wire            invalid    = link_start & (kind == `SMB_LINK_CTRL);

  wire [FD_W-1:0] header = {`SMB_FUSE_MAGIC, 7'd0, index};

  wire timer_expired = &timer_reg;
  wire loading       = secondary & (state_reg == ST_LOAD);
  wire can_lock      = (state_reg == ST_IDLE) & ~cmd_apply & ~run_active & ~ra_allocating;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : control
    reg reject;

    state_next      = state_reg;
    mode_next       = mode_reg;
    step_next       = step_reg;
    counting_next   = counting_reg;
    ready_next      = ready_reg;
    error_next      = error_reg;
    image_next      = image_reg;
    prog_done_next  = prog_done_reg;
    verify_err_next = verify_err_reg;
    words_next      = words_reg;
    records_next    = records_reg;
    read            = 1'b0;
    write           = 1'b0;
    start_addr      = {FA_W{1'b0}};
    start_data      = {FD_W{1'b0}};
    load_start      = 1'b0;
    load_abort      = 1'b0;
    walk_start      = 1'b0;
    rec_done        = 1'b0;
    count_done      = 1'b0;
    collect_done    = 1'b0;
    load_fail       = 1'b0;
    reject          = 1'b0;

    case (state_reg)
      // ----------------------------------------------------------------------
      // boot load
      // ----------------------------------------------------------------------
      ST_DRAIN: begin
        if (secondary || (timer_reg == DRAIN_LAST)) begin
          state_next = ST_LOAD;
          load_start = 1'b1;
          read       = ~secondary;
        end
      end

      // The walk checks every word, the controller fetches them.
      ST_LOAD: begin
        read       = fetch & ~secondary;
        start_addr = fetch_addr;
        if (header_taken) begin
          image_next = (word != {FD_W{1'b0}});
        end
        if (read_expired || invalid) begin
          state_next = ST_CLEAR;
          error_next = 1'b1;
          load_abort = 1'b1;
          if (at_header) begin
            image_next = 1'b1;
          end
        end else if (walk_reject) begin
          reject = 1'b1;
        end else if (blank) begin
          state_next = ST_CLEAR;
        end else if (loaded) begin
          state_next   = ST_UPDATE;
          records_next = applied;
        end
      end

      ST_UPDATE: begin
        state_next = ST_CLEAR;
      end

      // After its boot load the primary sends its image round the ring.
      ST_CLEAR: begin
        state_next = ST_IDLE;
        ready_next = 1'b1;
        if (primary && (mode_reg == MODE_BOOT)) begin
          state_next = ST_RING;
        end
      end

      // ----------------------------------------------------------------------
      // commands
      // ----------------------------------------------------------------------
      ST_IDLE: begin
        if (cmd_program) begin
          state_next      = ST_CAPTURE;
          mode_next       = MODE_PROGRAM;
          counting_next   = primary;
          image_next      = image_reg | ~primary;
          prog_done_next  = 1'b0;
          verify_err_next = 1'b0;
          words_next      = {WORDS_W{1'b0}};
        end else if (cmd_apply) begin
          state_next = ST_CAPTURE;
          mode_next  = MODE_APPLY;
        end else if (poll_start) begin
          state_next    = ST_CAPTURE;
          mode_next     = MODE_PROGRAM;
          counting_next = 1'b1;
        end else if (ring_want) begin
          state_next = ST_RING;
        end
      end

      ST_CAPTURE: begin
        if (mode_reg == MODE_APPLY) begin
          state_next = ST_UPDATE;
        end else begin
          state_next = ST_WALK;
          walk_start = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // programming walk: count, program or send the records
      // ----------------------------------------------------------------------
      ST_WALK: begin
        if (walk_end && counting_reg) begin
          counting_next = 1'b0;
          state_next    = secondary ? ST_LOCKED : ST_RING;
          count_done    = secondary;
        end else if (walk_end && multi) begin
          state_next   = secondary ? ST_IDLE : ST_RING;
          collect_done = secondary;
        end else if (walk_end) begin
          state_next = ST_WRITE;
          step_next  = STEP_CHECK;
          write      = 1'b1;
          start_addr = {index, 1'b1};
          start_data = check ^ header;
        end else if (rec_ready && secondary) begin
          state_next = ST_SEND;
        end else if (rec_ready) begin
          state_next = ST_WRITE;
          step_next  = STEP_REC0;
          write      = 1'b1;
          start_addr = {index, 1'b1};
          start_data = rec_word0;
        end
      end

      ST_WRITE: begin
        if (write_done) begin
          case (step_reg)
            STEP_REC0: begin
              step_next  = STEP_REC1;
              write      = 1'b1;
              start_addr = array_addr + 1'b1;
              start_data = rec_word1;
            end
            STEP_REC1: begin
              state_next = ST_WALK;
              rec_done   = 1'b1;
            end
            STEP_CHECK: begin
              step_next  = STEP_HEADER;
              write      = 1'b1;
              start_data = header;
            end
            default: begin
              state_next     = ST_IDLE;
              prog_done_next = 1'b1;
            end
          endcase
        end else if (write_failed) begin
          // The header is never written, and the primary releases the ring.
          state_next = primary ? ST_RING : ST_IDLE;
        end
      end

      ST_SEND: begin
        if (send_ready) begin
          state_next = ST_WALK;
          rec_done   = 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // ring
      // ----------------------------------------------------------------------
      ST_RING: begin
        if (ring_own) begin
          state_next = ST_WALK;
          walk_start = 1'b1;
        end else if (ring_done) begin
          state_next     = ST_IDLE;
          prog_done_next = prog_done_reg | ring_success;
        end
      end

      ST_LOCKED: begin
        if (collect_start) begin
          state_next = ST_WALK;
          walk_start = 1'b1;
        end else if (!locked) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // A secondary that waits through the no-progress limit has failed too.
    if (loading && timer_expired && !word_valid) begin
      reject = 1'b1;
    end

    // A failed check ends the boot load with an error, and a secondary tries
    // again until its attempts run out.
    if (reject) begin
      load_fail = secondary;
      if (secondary && !last_attempt) begin
        state_next = ST_LOAD;
        load_start = 1'b1;
      end else begin
        state_next = ST_CLEAR;
        error_next = 1'b1;
        load_abort = 1'b1;
      end
    end

    // array results, whoever started the word
    if (write_done) begin
      words_next = words_reg + 1'b1;
    end
    if (write_failed) begin
      verify_err_next = 1'b1;
    end
    if (primary && (write || ring_write)) begin
      image_next = 1'b1;
    end
  end

  // The timer counts the drain after reset and the no-progress limit of the
  // ring, and stops at the limit.
  wire timer_restart = secondary ? (word_valid | load_fail) : ring_restart;

  always @(*) begin : link_timer
    timer_next = timer_reg;
    if (timer_restart) begin
      timer_next = {TIMER_W{1'b0}};
    end else if (!timer_expired) begin
      timer_next = timer_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_DRAIN;
      mode_reg       <= MODE_BOOT;
      step_reg       <= STEP_HEADER;
      timer_reg      <= {TIMER_W{1'b0}};
      counting_reg   <= 1'b0;
      ready_reg      <= 1'b0;
      error_reg      <= 1'b0;
      image_reg      <= 1'b0;
      prog_done_reg  <= 1'b0;
      verify_err_reg <= 1'b0;
      words_reg      <= {WORDS_W{1'b0}};
      records_reg    <= 8'd0;
    end else begin
      state_reg      <= state_next;
      mode_reg       <= mode_next;
      step_reg       <= step_next;
      timer_reg      <= timer_next;
      counting_reg   <= counting_next;
      ready_reg      <= ready_next;
      error_reg      <= error_next;
      image_reg      <= image_next;
      prog_done_reg  <= prog_done_next;
      verify_err_reg <= verify_err_next;
      words_reg      <= words_next;
      records_reg    <= records_next;
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================
  // The controller and the ring unit never start an array word in the same
  // cycle.
  wire ring_array = ring_read | ring_write;

  smb_fuse_array u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pulse    (cfg_pulse),
      .cfg_retry    (cfg_retry),
      .read_start   (read | ring_read),
      .write_start  (write | ring_write),
      .start_addr   (ring_array ? ring_addr : start_addr),
      .start_data   (ring_array ? ring_data : start_data),
      .read_done    (read_done),
      .read_expired (read_expired),
      .read_data    (read_data),
      .write_done   (write_done),
      .write_failed (write_failed),
      .addr         (array_addr),
      .m_fuse_addr  (m_fuse_addr),
      .m_fuse_rd    (m_fuse_rd),
      .m_fuse_rdata (m_fuse_rdata),
      .m_fuse_rvalid(m_fuse_rvalid),
      .m_fuse_prog  (m_fuse_prog),
      .m_fuse_wdata (m_fuse_wdata)
  );

  // ==========================================================================
  // Image and chain walk
  // ==========================================================================
  // A programming walk feeds the chain back into itself so the captured
  // results survive it.
  smb_fuse_walk #(
      .NUM_A(NUM_A),
      .NUM_B(NUM_B)
  ) u_walk (
      .clk         (clk),
      .rst_n       (rst_n),
      .multi       (multi),
      .own_tile    (own_tile),
      .load_start  (load_start),
      .abort       (load_abort),
      .restart     (link_restart),
      .word        (word),
      .word_valid  (word_valid),
      .fetch       (fetch),
      .fetch_addr  (fetch_addr),
      .want_word   (want_word),
      .at_header   (at_header),
      .header_taken(header_taken),
      .reject      (walk_reject),
      .blank       (blank),
      .loaded      (loaded),
      .applied     (applied),
      .walk_start  (walk_start),
      .counting    (counting_reg),
      .feedback    (mode_reg == MODE_PROGRAM),
      .rec_done    (rec_done),
      .walk_end    (walk_end),
      .rec_ready   (rec_ready),
      .rec_word0   (rec_word0),
      .rec_word1   (rec_word1),
      .index       (index),
      .check       (check),
      .chain_shift (chain_shift),
      .chain_in    (chain_in),
      .chain_out   (chain_out)
  );

  // ==========================================================================
  // Ring, primary side
  // ==========================================================================
  // Each command goes with a step of the sequence into ST_RING. They are
  // decoded apart from the sequence block, which reads the ring unit's
  // answers, so that Verilator sees no loop through the two blocks.
  wire boot_bcast = (state_reg == ST_CLEAR) & (mode_reg == MODE_BOOT);
  wire idle_bcast = (state_reg == ST_IDLE) & ~cmd_program & ~cmd_apply & ~poll_start & ring_want;

  assign ring_bcast   = primary & (boot_bcast | idle_bcast);
  assign ring_poll    = primary & (state_reg == ST_WALK) & walk_end & counting_reg;
  assign ring_collect = primary & (state_reg == ST_WALK) & walk_end & ~counting_reg;
  assign ring_release = primary & (state_reg == ST_WRITE) & ~write_done & write_failed;

  smb_fuse_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (primary),
      .tile_id      (tile_id),
      .cfg_tiles    (cfg_tiles),
      .cmd_program  (cmd_program & (state_reg == ST_IDLE)),
      .cmd_bcast    (ring_bcast),
      .cmd_poll     (ring_poll),
      .cmd_collect  (ring_collect),
      .cmd_release  (ring_release),
      .boot_invalid (error_reg),
      .own_index    (index),
      .own_check    (check),
      .read_start   (ring_read),
      .write_start  (ring_write),
      .start_addr   (ring_addr),
      .start_data   (ring_data),
      .read_done    (read_done),
      .read_expired (read_expired),
      .read_data    (read_data),
      .write_done   (write_done),
      .write_failed (write_failed),
      .timer_restart(ring_restart),
      .timer_expired(timer_expired),
      .rx_valid     (rx_valid),
      .rx_word      (rx_word),
      .rx_take      (ring_take),
      .tx_valid     (ring_tx_valid),
      .tx_word      (ring_tx_word),
      .tx_ready     (tx_ready),
      .bcast_want   (ring_want),
      .own_go       (ring_own),
      .done         (ring_done),
      .success      (ring_success),
      .pending      (pending),
      .frames       (ring_frames),
      .link_err     (link_err),
      .prog_err     (prog_err)
  );

  // ==========================================================================
  // Ring, secondary side
  // ==========================================================================
  smb_fuse_second u_second (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (secondary),
      .tile_id      (tile_id),
      .want_start   (loading & want_word & at_header),
      .want_frame   (loading & want_word & ~at_header),
      .hold_frame   (loading & ~want_word),
      .can_lock     (can_lock),
      .count_done   (count_done),
      .count        (index),
      .send_valid   (state_reg == ST_SEND),
      .send_word0   (rec_word0),
      .send_word1   (rec_word1),
      .collect_done (collect_done),
      .load_fail    (load_fail),
      .link_start   (link_start),
      .link_frame   (link_frame),
      .link_restart (link_restart),
      .poll_held    (poll_held),
      .poll_start   (poll_start),
      .collect_start(collect_start),
      .send_ready   (send_ready),
      .last_attempt (last_attempt),
      .rx_valid     (rx_valid),
      .rx_word      (rx_word),
      .rx_take      (second_take),
      .tx_valid     (second_tx_valid),
      .tx_word      (second_tx_word),
      .tx_ready     (tx_ready),
      .locked       (locked),
      .attempts     (attempts),
      .frames       (second_frames)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign chain_capture = (state_reg == ST_CAPTURE);
  assign chain_update  = (state_reg == ST_UPDATE);
  assign ra_clear      = (state_reg == ST_CLEAR) | cmd_clear;

  // A poll or a broadcast about to start counts as work, so that the
  // register block refuses a command that would meet it.
  assign busy          = (state_reg != ST_IDLE) | poll_held | ring_want | locked;
  assign image         = image_reg;
  assign prog_done     = prog_done_reg;
  assign verify_err    = verify_err_reg;
  assign words         = words_reg;
  assign records       = records_reg;
  assign frames        = ring_frames | second_frames;
  assign waiting       = secondary & ~ready_reg;
  assign repair_ready  = ready_reg;
  assign repair_error  = error_reg;

  // The primary takes every word and forwards none, a secondary forwards
  // every word it takes.
  assign rx_take       = ring_take | second_take;
  assign rx_forward    = second_take;
  assign tx_valid      = ring_tx_valid | second_tx_valid;
  assign tx_word       = ring_tx_word | second_tx_word;

endmodule
