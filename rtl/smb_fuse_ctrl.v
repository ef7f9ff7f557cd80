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
  localparam NAB     = NUM_A + NUM_B;
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam INST_W  = `SMB_INST_W;
  localparam TILE_W  = `SMB_TILE_W;
  localparam LINK_W  = `SMB_LINK_W;
  localparam COUNT_W = `SMB_FHDR_COUNT_W;
  localparam WORDS_W = `SMB_FUSE_WORDS_W;
  localparam KEY_W   = TILE_W + INST_W;
  localparam TIMER_W = LINK_LIMIT_W;

  localparam SR_A = `SMB_A_SPARE_ROWS;
  localparam SR_B = `SMB_B_SPARE_ROWS;
  localparam SC_A = `SMB_A_SPARE_IO;
  localparam SC_B = `SMB_B_SPARE_IO;

  localparam ROW_W = `SMB_FREC_ROW_W;
  localparam COL_W = `SMB_FREC_COL_W;

  // The array may still answer a read issued before a reset, so the first
  // read waits out the longest read latency.
  localparam [TIMER_W-1:0] DRAIN_LAST = 16;

  localparam [FD_W-1:0] CHECK_SEED = `SMB_FUSE_CHECK_SEED;

  // Record bits that a shape may set, everything else must read zero. Field
  // values wider than the shape's entries are cut to the entry width.
  localparam [FD_W-1:0] INST_MASK = (1 << INST_W) - 1;
  localparam [FD_W-1:0] COL_MASK  = (1 << COL_W) - 1;
  localparam [FD_W-1:0] ROW_MASK  = (1 << ROW_W) - 1;
  localparam [FD_W-1:0] TILE_MASK = ((1 << TILE_W) - 1) << `SMB_FREC_TILE_LO;
  localparam [FD_W-1:0] COLS_USED = (COL_MASK << `SMB_FREC_COL0_LO) | (COL_MASK << `SMB_FREC_COL1_LO);
  localparam [FD_W-1:0] USED0_A   = INST_MASK | COLS_USED |
                                    (((1 << SR_A) - 1) << `SMB_FREC_ROW_EN_LO) |
                                    (((1 << SC_A) - 1) << `SMB_FREC_COL_EN_LO);
  localparam [FD_W-1:0] USED0_B   = INST_MASK | COLS_USED |
                                    (((1 << SR_B) - 1) << `SMB_FREC_ROW_EN_LO) |
                                    (((1 << SC_B) - 1) << `SMB_FREC_COL_EN_LO);
  localparam [FD_W-1:0] USED1_A   = (ROW_MASK << `SMB_FREC_ROW0_LO) |
                                    ((SR_A > 1) ? (ROW_MASK << `SMB_FREC_ROW1_LO) : 0);
  localparam [FD_W-1:0] USED1_B   = (ROW_MASK << `SMB_FREC_ROW0_LO) |
                                    ((SR_B > 1) ? (ROW_MASK << `SMB_FREC_ROW1_LO) : 0);

  localparam LAST_A_INDEX = NUM_A - 1;

  localparam [INST_W-1:0] LAST_A       = LAST_A_INDEX[INST_W-1:0];
  localparam [INST_W-1:0] END_AB       = NAB[INST_W-1:0];
  localparam [COUNT_W-1:0] MAX_RECORDS = NAB[COUNT_W-1:0];

  // controller states
  localparam STATE_W                    = 4;
  localparam [STATE_W-1:0] ST_DRAIN     = 4'd0;
  localparam [STATE_W-1:0] ST_READ_WAIT = 4'd1;
  localparam [STATE_W-1:0] ST_INST      = 4'd2;
  localparam [STATE_W-1:0] ST_SHIFT     = 4'd3;
  localparam [STATE_W-1:0] ST_UPDATE    = 4'd4;
  localparam [STATE_W-1:0] ST_CLEAR     = 4'd5;
  localparam [STATE_W-1:0] ST_IDLE      = 4'd6;
  localparam [STATE_W-1:0] ST_CAPTURE   = 4'd7;
  localparam [STATE_W-1:0] ST_P_INST    = 4'd8;
  localparam [STATE_W-1:0] ST_P_REC     = 4'd9;
  localparam [STATE_W-1:0] ST_WRITE     = 4'd10;
  localparam [STATE_W-1:0] ST_RING      = 4'd11;
  localparam [STATE_W-1:0] ST_SEND      = 4'd12;
  localparam [STATE_W-1:0] ST_LOCKED    = 4'd13;

  // what a read or a programmed word is for
  localparam STEP_W                   = 3;
  localparam [STEP_W-1:0] STEP_HEADER = 3'd0;
  localparam [STEP_W-1:0] STEP_REC0   = 3'd1;
  localparam [STEP_W-1:0] STEP_REC1   = 3'd2;
  localparam [STEP_W-1:0] STEP_CHECK  = 3'd3;

  localparam MODE_W                    = 2;
  localparam [MODE_W-1:0] MODE_BOOT    = 2'd0;
  localparam [MODE_W-1:0] MODE_APPLY   = 2'd1;
  localparam [MODE_W-1:0] MODE_PROGRAM = 2'd2;

  function [FD_W-1:0] header_word;
    input [COUNT_W-1:0] count;
    begin
      header_word = {`SMB_FUSE_MAGIC, 7'd0, count};
    end
  endfunction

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

  // image
  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [COUNT_W-1:0] index_reg;
  reg [COUNT_W-1:0] index_next;
  reg               rec_valid_reg;
  reg               rec_valid_next;
  reg [   FD_W-1:0] rec0_reg;
  reg [   FD_W-1:0] rec0_next;
  reg [   FD_W-1:0] rec1_reg;
  reg [   FD_W-1:0] rec1_next;
  reg [   FD_W-1:0] check_reg;
  reg [   FD_W-1:0] check_next;
  reg [  KEY_W-1:0] key_reg;
  reg [  KEY_W-1:0] key_next;
  reg [        7:0] applied_reg;
  reg [        7:0] applied_next;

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
  reg             fetch;
  reg             write;
  reg  [FA_W-1:0] start_addr;
  reg  [FD_W-1:0] start_data;

  // chain walk
  wire [INST_W-1:0] inst;
  wire              at_end;
  wire              last_bit;
  wire              used;
  wire [  FD_W-1:0] walk_word0;
  wire [  FD_W-1:0] walk_word1;
  reg               walk_restart;
  reg               walk_advance;
  reg               walk_begin;
  reg               walk_fill;
  reg               walk_apply;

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
  reg               ring_bcast;
  reg               ring_poll;
  reg               ring_collect;
  reg               ring_release;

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
  wire [FD_W-1:0] word      = secondary ? rx_word[FD_W-1:0] : read_data;
  wire            word_done = secondary ? (link_start | link_frame) : read_done;
  wire            invalid   = link_start & (rx_word[`SMB_LINK_KIND_HI:`SMB_LINK_KIND_LO] ==
                                            `SMB_LINK_CTRL);

  wire [INST_W-1:0] rec_inst  = rec0_reg[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire [TILE_W-1:0] rec_tile  = rec0_reg[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO];
  wire              rec_is_a  = (rec_inst <= LAST_A);
  wire [INST_W-1:0] word_inst = word[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire [ KEY_W-1:0] word_key  = {word[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO], word_inst};
  wire              word_is_a = (word_inst <= LAST_A);
  wire [  FD_W-1:0] used0     = (word_is_a ? USED0_A : USED0_B) | (multi ? TILE_MASK : {FD_W{1'b0}});

  // A ring image may hold up to 511 records, a standalone one NUM_A + NUM_B.
  wire header_ok = (word[31:16] == `SMB_FUSE_MAGIC) & (word[15:COUNT_W] == 0) &
                   (multi | (word[COUNT_W-1:0] <= MAX_RECORDS));
  wire ascending = ~multi | (index_reg == {COUNT_W{1'b0}}) | (word_key > key_reg);
  wire rec0_ok   = (word_inst < END_AB) & ~|(word & ~used0) & ascending;
  wire rec1_ok   = ~|(word & ~(rec_is_a ? USED1_A : USED1_B));

  wire [FD_W-1:0] header   = header_word(index_reg);
  wire [FA_W-1:0] rec_addr = {index_reg, 1'b1};

  wire timer_expired = &timer_reg;
  wire loading       = secondary & (mode_reg == MODE_BOOT) &
                       ((state_reg == ST_READ_WAIT) | (state_reg == ST_INST) | (state_reg == ST_SHIFT));
  wire can_lock      = (state_reg == ST_IDLE) & ~cmd_apply & ~run_active & ~ra_allocating;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : walk
    reg reject;

    state_next      = state_reg;
    mode_next       = mode_reg;
    step_next       = step_reg;
    counting_next   = counting_reg;
    count_next      = count_reg;
    index_next      = index_reg;
    rec_valid_next  = rec_valid_reg;
    rec0_next       = rec0_reg;
    rec1_next       = rec1_reg;
    check_next      = check_reg;
    key_next        = key_reg;
    applied_next    = applied_reg;
    ready_next      = ready_reg;
    error_next      = error_reg;
    image_next      = image_reg;
    prog_done_next  = prog_done_reg;
    verify_err_next = verify_err_reg;
    words_next      = words_reg;
    records_next    = records_reg;
    fetch           = 1'b0;
    write           = 1'b0;
    start_addr      = {FA_W{1'b0}};
    start_data      = {FD_W{1'b0}};
    walk_restart    = 1'b0;
    walk_advance    = 1'b0;
    walk_begin      = 1'b0;
    walk_fill       = 1'b0;
    walk_apply      = 1'b0;
    ring_bcast      = 1'b0;
    ring_poll       = 1'b0;
    ring_collect    = 1'b0;
    ring_release    = 1'b0;
    count_done      = 1'b0;
    collect_done    = 1'b0;
    load_fail       = 1'b0;
    reject          = 1'b0;

    case (state_reg)
      // ----------------------------------------------------------------------
      // boot load
      // ----------------------------------------------------------------------
      ST_DRAIN: begin
        if (secondary) begin
          state_next = ST_READ_WAIT;
          step_next  = STEP_HEADER;
        end else if (timer_reg == DRAIN_LAST) begin
          state_next = ST_READ_WAIT;
          step_next  = STEP_HEADER;
          fetch      = 1'b1;
        end
      end

      ST_READ_WAIT: begin
        if (read_expired) begin
          state_next = ST_CLEAR;
          error_next = 1'b1;
          if (step_reg == STEP_HEADER) begin
            image_next = 1'b1;
          end
        end else if (link_restart) begin
          step_next = STEP_HEADER;
        end else if (word_done) begin
          case (step_reg)
            STEP_HEADER: begin
              if (invalid) begin
                state_next = ST_CLEAR;
                image_next = 1'b1;
                error_next = 1'b1;
              end else if (word == {FD_W{1'b0}}) begin
                state_next = ST_CLEAR;
                image_next = 1'b0;
              end else if (!header_ok) begin
                reject     = 1'b1;
                image_next = 1'b1;
              end else begin
                state_next     = ST_INST;
                image_next     = 1'b1;
                count_next     = word[COUNT_W-1:0];
                index_next     = {COUNT_W{1'b0}};
                walk_restart   = 1'b1;
                rec_valid_next = 1'b0;
                applied_next   = 8'd0;
                check_next     = CHECK_SEED ^ word;
              end
            end
            STEP_REC0: begin
              if (!rec0_ok) begin
                reject = 1'b1;
              end else begin
                step_next  = STEP_REC1;
                fetch      = 1'b1;
                start_addr = array_addr + 1'b1;
                rec0_next  = word;
                key_next   = word_key;
                check_next = check_reg ^ word;
              end
            end
            // records of other tiles are read and checked, then dropped
            STEP_REC1: begin
              if (!rec1_ok) begin
                reject = 1'b1;
              end else begin
                state_next     = ST_INST;
                rec1_next      = word;
                rec_valid_next = (rec_tile == own_tile);
                index_next     = index_reg + 1'b1;
                check_next     = check_reg ^ word;
              end
            end
            default: begin
              if (word == check_reg) begin
                state_next   = ST_UPDATE;
                records_next = applied_reg;
              end else begin
                reject = 1'b1;
              end
            end
          endcase
        end
      end

      // Every instance takes its record when the next record names it and
      // zeros otherwise. A record behind the walk broke the ascending order.
      ST_INST: begin
        if (at_end) begin
          if (rec_valid_reg || (!multi && (index_reg != count_reg))) begin
            reject = 1'b1;
          end else if (index_reg != count_reg) begin
            state_next = ST_READ_WAIT;
            step_next  = STEP_REC0;
            fetch      = 1'b1;
            start_addr = rec_addr;
          end else begin
            state_next = ST_READ_WAIT;
            step_next  = STEP_CHECK;
            fetch      = 1'b1;
            start_addr = rec_addr;
          end
        end else if (!rec_valid_reg && (index_reg != count_reg)) begin
          state_next = ST_READ_WAIT;
          step_next  = STEP_REC0;
          fetch      = 1'b1;
          start_addr = rec_addr;
        end else if (rec_valid_reg && (rec_inst < inst)) begin
          reject = 1'b1;
        end else begin
          state_next = ST_SHIFT;
          walk_begin = 1'b1;
          walk_fill  = 1'b1;
          if (rec_valid_reg && (rec_inst == inst)) begin
            walk_apply     = 1'b1;
            rec_valid_next = 1'b0;
            applied_next   = applied_reg + 1'b1;
          end
        end
      end

      ST_SHIFT: begin
        if (last_bit) begin
          if (mode_reg == MODE_PROGRAM) begin
            state_next = ST_P_REC;
          end else begin
            state_next   = ST_INST;
            walk_advance = 1'b1;
          end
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
          ring_bcast = 1'b1;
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
          ring_bcast = 1'b1;
        end
      end

      ST_CAPTURE: begin
        if (mode_reg == MODE_APPLY) begin
          state_next = ST_UPDATE;
        end else begin
          state_next   = ST_P_INST;
          walk_restart = 1'b1;
          index_next   = {COUNT_W{1'b0}};
          check_next   = CHECK_SEED;
        end
      end

      // ----------------------------------------------------------------------
      // programming walk: count, program or send the records
      // ----------------------------------------------------------------------
      ST_P_INST: begin
        if (!at_end) begin
          state_next = ST_SHIFT;
          walk_begin = 1'b1;
        end else if (counting_reg) begin
          counting_next = 1'b0;
          if (secondary) begin
            state_next = ST_LOCKED;
            count_done = 1'b1;
          end else begin
            state_next = ST_RING;
            ring_poll  = 1'b1;
          end
        end else if (secondary) begin
          state_next   = ST_IDLE;
          collect_done = 1'b1;
        end else if (primary) begin
          state_next   = ST_RING;
          ring_collect = 1'b1;
        end else begin
          state_next = ST_WRITE;
          step_next  = STEP_CHECK;
          write      = 1'b1;
          start_addr = rec_addr;
          start_data = check_reg ^ header;
        end
      end

      ST_P_REC: begin
        if (!used) begin
          state_next   = ST_P_INST;
          walk_advance = 1'b1;
        end else if (counting_reg) begin
          state_next   = ST_P_INST;
          walk_advance = 1'b1;
          index_next   = index_reg + 1'b1;
        end else if (secondary) begin
          state_next = ST_SEND;
        end else begin
          state_next = ST_WRITE;
          step_next  = STEP_REC0;
          write      = 1'b1;
          start_addr = rec_addr;
          start_data = walk_word0;
          rec1_next  = walk_word1;
          check_next = check_reg ^ walk_word0 ^ walk_word1;
        end
      end

      ST_WRITE: begin
        if (write_done) begin
          case (step_reg)
            STEP_REC0: begin
              step_next  = STEP_REC1;
              write      = 1'b1;
              start_addr = array_addr + 1'b1;
              start_data = rec1_reg;
            end
            STEP_REC1: begin
              state_next   = ST_P_INST;
              index_next   = index_reg + 1'b1;
              walk_advance = 1'b1;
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
          state_next   = primary ? ST_RING : ST_IDLE;
          ring_release = primary;
        end
      end

      // ----------------------------------------------------------------------
      // ring
      // ----------------------------------------------------------------------
      ST_RING: begin
        if (ring_own) begin
          state_next   = ST_P_INST;
          walk_restart = 1'b1;
          index_next   = {COUNT_W{1'b0}};
          check_next   = CHECK_SEED;
        end else if (ring_done) begin
          state_next     = ST_IDLE;
          prog_done_next = ring_success;
        end
      end

      ST_SEND: begin
        if (send_ready) begin
          state_next   = ST_P_INST;
          walk_advance = 1'b1;
        end
      end

      ST_LOCKED: begin
        if (collect_start) begin
          state_next   = ST_P_INST;
          walk_restart = 1'b1;
        end else if (!locked) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    // A secondary that waits through the no-progress limit has failed too.
    if (loading && timer_expired && !link_start && !link_frame) begin
      reject = 1'b1;
    end

    // A failed check ends the boot load with an error, and a secondary tries
    // again until its attempts run out.
    if (reject) begin
      load_fail = secondary;
      if (secondary && !last_attempt) begin
        state_next = ST_READ_WAIT;
        step_next  = STEP_HEADER;
      end else begin
        state_next = ST_CLEAR;
        error_next = 1'b1;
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
  wire timer_restart = secondary ? (link_start | link_frame | load_fail) : ring_restart;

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
      count_reg      <= {COUNT_W{1'b0}};
      index_reg      <= {COUNT_W{1'b0}};
      rec_valid_reg  <= 1'b0;
      rec0_reg       <= {FD_W{1'b0}};
      rec1_reg       <= {FD_W{1'b0}};
      check_reg      <= {FD_W{1'b0}};
      key_reg        <= {KEY_W{1'b0}};
      applied_reg    <= 8'd0;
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
      count_reg      <= count_next;
      index_reg      <= index_next;
      rec_valid_reg  <= rec_valid_next;
      rec0_reg       <= rec0_next;
      rec1_reg       <= rec1_next;
      check_reg      <= check_next;
      key_reg        <= key_next;
      applied_reg    <= applied_next;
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
  wire in_ring = (state_reg == ST_RING);

  smb_fuse_array u_array (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_pulse    (cfg_pulse),
      .cfg_retry    (cfg_retry),
      .read_start   ((fetch & ~secondary) | ring_read),
      .write_start  (write | ring_write),
      .start_addr   (in_ring ? ring_addr : start_addr),
      .start_data   (in_ring ? ring_data : start_data),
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
  // Chain walk
  // ==========================================================================
  // A programming walk feeds the chain back into itself so the captured
  // results survive it.
  smb_fuse_walk #(
      .NUM_A(NUM_A),
      .NUM_B(NUM_B)
  ) u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .restart    (walk_restart),
      .advance    (walk_advance),
      .begin_shift(walk_begin),
      .fill       (walk_fill),
      .apply      (walk_apply),
      .shift      (chain_shift),
      .feedback   (mode_reg == MODE_PROGRAM),
      .rec0       (rec0_reg),
      .rec1       (rec1_reg),
      .tile       (own_tile),
      .chain_in   (chain_in),
      .chain_out  (chain_out),
      .inst       (inst),
      .at_end     (at_end),
      .last_bit   (last_bit),
      .used       (used),
      .out_word0  (walk_word0),
      .out_word1  (walk_word1)
  );

  // ==========================================================================
  // Ring, primary side
  // ==========================================================================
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
      .own_index    (index_reg),
      .own_check    (check_reg),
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
      .want_start   (secondary & (state_reg == ST_READ_WAIT) & (mode_reg == MODE_BOOT) &
                     (step_reg == STEP_HEADER)),
      .want_frame   (secondary & (state_reg == ST_READ_WAIT) & (mode_reg == MODE_BOOT) &
                     (step_reg != STEP_HEADER)),
      .hold_frame   (loading & (state_reg != ST_READ_WAIT)),
      .can_lock     (can_lock),
      .count_done   (count_done),
      .count        (index_reg),
      .send_valid   (state_reg == ST_SEND),
      .send_word0   (walk_word0),
      .send_word1   (walk_word1),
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
  assign chain_shift   = (state_reg == ST_SHIFT);
  assign chain_capture = (state_reg == ST_CAPTURE);
  assign chain_update  = (state_reg == ST_UPDATE);
  assign ra_clear      = (state_reg == ST_CLEAR) | cmd_clear;

  // A poll or a broadcast about to start counts as work, so that the
  // register block refuses a command that would meet it.
  assign busy          = (state_reg != ST_IDLE) | poll_held | ring_want;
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
