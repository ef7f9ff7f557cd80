// ============================================================================
// smb_fuse_walk.v : image word checks and repair chain walk
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_walk #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   multi,
    input wire [`SMB_TILE_W-1:0] own_tile,

    // load: image words in the order of the image
    input  wire                        load_start,
    input  wire                        abort,
    input  wire                        restart,
    input  wire [`SMB_FUSE_DATA_W-1:0] word,
    input  wire                        word_valid,
    output wire                        fetch,
    output wire [`SMB_FUSE_ADDR_W-1:0] fetch_addr,
    output wire                        want_word,
    output wire                        at_header,
    output wire                        header_taken,
    output wire                        reject,
    output wire                        blank,
    output wire                        loaded,
    output wire [                 7:0] applied,

    // programming walk: every used record is shown until it is handled
    input  wire                         walk_start,
    input  wire                         counting,
    input  wire                         feedback,
    input  wire                         rec_done,
    output wire                         walk_end,
    output wire                         rec_ready,
    output wire [ `SMB_FUSE_DATA_W-1:0] rec_word0,
    output wire [ `SMB_FUSE_DATA_W-1:0] rec_word1,
    output wire [`SMB_FHDR_COUNT_W-1:0] index,
    output wire [ `SMB_FUSE_DATA_W-1:0] check,

    // repair chain
    output wire chain_shift,
    output wire chain_in,
    input  wire chain_out
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NAB     = NUM_A + NUM_B;
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam INST_W  = `SMB_INST_W;
  localparam TILE_W  = `SMB_TILE_W;
  localparam COUNT_W = `SMB_FHDR_COUNT_W;
  localparam KEY_W   = TILE_W + INST_W;

  localparam SR_A = `SMB_A_SPARE_ROWS;
  localparam SR_B = `SMB_B_SPARE_ROWS;
  localparam SC_A = `SMB_A_SPARE_IO;
  localparam SC_B = `SMB_B_SPARE_IO;
  localparam RB_A = `SMB_A_ROW_BITS;
  localparam RB_B = `SMB_B_ROW_BITS;
  localparam IW_A = `SMB_A_IO_IDX_W;
  localparam IW_B = `SMB_B_IO_IDX_W;

  localparam SEG_A_W   = `SMB_A_SEG_W;
  localparam SEG_B_W   = `SMB_B_SEG_W;
  localparam SEG_W     = (SEG_A_W > SEG_B_W) ? SEG_A_W : SEG_B_W;
  localparam SEG_CNT_W = 6;

  localparam ROW_W = `SMB_FREC_ROW_W;
  localparam COL_W = `SMB_FREC_COL_W;

  localparam [SEG_CNT_W-1:0] SEG_A_LAST = SEG_A_W - 1;
  localparam [SEG_CNT_W-1:0] SEG_B_LAST = SEG_B_W - 1;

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

  localparam STATE_W                = 3;
  localparam [STATE_W-1:0] ST_IDLE  = 3'd0;
  localparam [STATE_W-1:0] ST_WORD  = 3'd1;
  localparam [STATE_W-1:0] ST_INST  = 3'd2;
  localparam [STATE_W-1:0] ST_SHIFT = 3'd3;
  localparam [STATE_W-1:0] ST_NEXT  = 3'd4;
  localparam [STATE_W-1:0] ST_REC   = 3'd5;
  localparam [STATE_W-1:0] ST_HOLD  = 3'd6;

  // the image word expected next
  localparam STEP_W                   = 2;
  localparam [STEP_W-1:0] STEP_HEADER = 2'd0;
  localparam [STEP_W-1:0] STEP_REC0   = 2'd1;
  localparam [STEP_W-1:0] STEP_REC1   = 2'd2;
  localparam [STEP_W-1:0] STEP_CHECK  = 2'd3;

  // ==========================================================================
  // Segment and record conversion
  // ==========================================================================
  function [SEG_W-1:0] record_to_seg;
    input is_a;
    // The instance number and the zero fields were checked as the record
    // was read, so only the repair fields are taken here.
    /* verilator lint_off UNUSEDSIGNAL */
    input [FD_W-1:0] first;
    input [FD_W-1:0] second;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [1:0] row_en;
    reg [1:0] col_en;
    begin
      row_en = first[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO];
      col_en = first[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO];
      record_to_seg = {SEG_W{1'b0}};
      if (is_a) begin
        record_to_seg[SEG_A_W-1:0] = {
          first[`SMB_FREC_COL1_LO+:IW_A],
          first[`SMB_FREC_COL0_LO+:IW_A],
          col_en[SC_A-1:0],
          second[`SMB_FREC_ROW1_LO+:RB_A],
          second[`SMB_FREC_ROW0_LO+:RB_A],
          row_en
        };
      end else begin
        record_to_seg[SEG_B_W-1:0] = {
          first[`SMB_FREC_COL1_LO+:IW_B],
          first[`SMB_FREC_COL0_LO+:IW_B],
          col_en[SC_B-1:0],
          second[`SMB_FREC_ROW0_LO+:RB_B],
          row_en[SR_B-1:0]
        };
      end
    end
  endfunction

  // A collected segment sits at the top of the register, low bit first.
  function [2*FD_W:0] seg_to_record;
    input is_a;
    input [INST_W-1:0] number;
    input [TILE_W-1:0] tile_field;
    input [SEG_W-1:0] seg;
    reg [SEG_A_W-1:0] seg_a;
    reg [SEG_B_W-1:0] seg_b;
    reg [        1:0] row_en;
    reg [        1:0] col_en;
    reg [  ROW_W-1:0] row0;
    reg [  ROW_W-1:0] row1;
    reg [  COL_W-1:0] col0;
    reg [  COL_W-1:0] col1;
    reg [   FD_W-1:0] first;
    reg [   FD_W-1:0] second;
    begin
      seg_a  = seg[SEG_W-1-:SEG_A_W];
      seg_b  = seg[SEG_W-1-:SEG_B_W];
      row_en = 2'd0;
      row0   = {ROW_W{1'b0}};
      row1   = {ROW_W{1'b0}};
      col0   = {COL_W{1'b0}};
      col1   = {COL_W{1'b0}};
      if (is_a) begin
        {col1[IW_A-1:0], col0[IW_A-1:0], col_en, row1[RB_A-1:0], row0[RB_A-1:0], row_en} = seg_a;
      end else begin
        {col1[IW_B-1:0], col0[IW_B-1:0], col_en, row0[RB_B-1:0], row_en[SR_B-1:0]} = seg_b;
      end
      // entries with a clear enable are written as zero
      row0 = row_en[0] ? row0 : {ROW_W{1'b0}};
      row1 = row_en[1] ? row1 : {ROW_W{1'b0}};
      col0 = col_en[0] ? col0 : {COL_W{1'b0}};
      col1 = col_en[1] ? col1 : {COL_W{1'b0}};
      first = {FD_W{1'b0}};
      first[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO] = number;
      first[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO] = row_en;
      first[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO] = col_en;
      first[`SMB_FREC_COL0_LO+:COL_W] = col0;
      first[`SMB_FREC_COL1_LO+:COL_W] = col1;
      first[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO] = tile_field;
      second = {FD_W{1'b0}};
      second[`SMB_FREC_ROW0_LO+:ROW_W] = row0;
      second[`SMB_FREC_ROW1_LO+:ROW_W] = row1;
      seg_to_record = {(|row_en) | (|col_en), second, first};
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [  STATE_W-1:0] state_reg;
  reg [  STATE_W-1:0] state_next;
  reg [   STEP_W-1:0] step_reg;
  reg [   STEP_W-1:0] step_next;
  reg [   INST_W-1:0] inst_reg;
  reg [   INST_W-1:0] inst_next;
  reg [SEG_CNT_W-1:0] bits_reg;
  reg [SEG_CNT_W-1:0] bits_next;
  reg [    SEG_W-1:0] seg_reg;
  reg [    SEG_W-1:0] seg_next;

  // image
  reg [  COUNT_W-1:0] count_reg;
  reg [  COUNT_W-1:0] count_next;
  reg [  COUNT_W-1:0] index_reg;
  reg [  COUNT_W-1:0] index_next;
  reg                 rec_valid_reg;
  reg                 rec_valid_next;
  reg [     FD_W-1:0] rec0_reg;
  reg [     FD_W-1:0] rec0_next;
  reg [     FD_W-1:0] rec1_reg;
  reg [     FD_W-1:0] rec1_next;
  reg [     FD_W-1:0] check_reg;
  reg [     FD_W-1:0] check_next;
  reg [    KEY_W-1:0] key_reg;
  reg [    KEY_W-1:0] key_next;
  reg [          7:0] applied_reg;
  reg [          7:0] applied_next;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire                 inst_is_a = (inst_reg <= LAST_A);
  wire [SEG_CNT_W-1:0] seg_last  = inst_is_a ? SEG_A_LAST : SEG_B_LAST;
  wire [    SEG_W-1:0] rec_seg   = record_to_seg(inst_is_a, rec0_reg, rec1_reg);
  wire [     2*FD_W:0] collected = seg_to_record(inst_is_a, inst_reg, own_tile, seg_reg);
  wire                 used      = collected[2*FD_W];

  wire [INST_W-1:0] rec_inst  = rec0_reg[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire [TILE_W-1:0] rec_tile  = rec0_reg[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO];
  wire              rec_is_a  = (rec_inst <= LAST_A);
  wire [INST_W-1:0] word_inst = word[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire [ KEY_W-1:0] word_key  = {word[`SMB_FREC_TILE_HI:`SMB_FREC_TILE_LO], word_inst};
  wire              word_is_a = (word_inst <= LAST_A);
  wire [  FD_W-1:0] tile_bits = multi ? TILE_MASK : {FD_W{1'b0}};
  wire [  FD_W-1:0] used0     = (word_is_a ? USED0_A : USED0_B) | tile_bits;

  // A ring image may hold up to 511 records, a standalone one NUM_A + NUM_B.
  // Records of a ring image ascend by tile and instance, and those of other
  // tiles are checked and then dropped.
  wire header_ok = (word[31:16] == `SMB_FUSE_MAGIC) & (word[15:COUNT_W] == 0) &
                   (multi | (word[COUNT_W-1:0] <= MAX_RECORDS));
  wire ascending = ~multi | (index_reg == {COUNT_W{1'b0}}) | (word_key > key_reg);
  wire rec0_ok   = (word_inst < END_AB) & ~|(word & ~used0) & ascending;
  wire rec1_ok   = ~|(word & ~(rec_is_a ? USED1_A : USED1_B));

  wire [FA_W-1:0] rec_addr = {index_reg, 1'b1};
  wire            at_end   = (inst_reg == END_AB);
  wire            last_bit = (bits_reg == {SEG_CNT_W{1'b0}});
  wire            taken    = (state_reg == ST_WORD) & word_valid;

  // ==========================================================================
  // Word checks
  // ==========================================================================
  // The answers to the fuse controller are decoded apart from the sequence
  // block, which reads the controller's commands, because those commands are
  // made from the answers. Verilator would see one block as a loop.
  reg            fetch_now;
  reg [FA_W-1:0] fetch_at;
  reg            bad;
  reg            empty;
  reg            matched;

  always @(*) begin : word_check
    fetch_now = 1'b0;
    fetch_at  = rec_addr;
    bad       = 1'b0;
    empty     = 1'b0;
    matched   = 1'b0;

    // image word
    if (taken && !restart) begin
      case (step_reg)
        STEP_HEADER: begin
          if (word == {FD_W{1'b0}}) begin
            empty = 1'b1;
          end else if (!header_ok) begin
            bad = 1'b1;
          end
        end
        STEP_REC0: begin
          if (!rec0_ok) begin
            bad = 1'b1;
          end else begin
            fetch_now = 1'b1;
            fetch_at  = rec_addr + 1'b1;
          end
        end
        STEP_REC1: begin
          if (!rec1_ok) begin
            bad = 1'b1;
          end
        end
        default: begin
          if (word == check_reg) begin
            matched = 1'b1;
          end else begin
            bad = 1'b1;
          end
        end
      endcase
    end

    // A record behind the walk broke the ascending order.
    if (state_reg == ST_INST) begin
      if (at_end) begin
        if (rec_valid_reg || (!multi && (index_reg != count_reg))) begin
          bad = 1'b1;
        end else begin
          fetch_now = 1'b1;
        end
      end else if (!rec_valid_reg && (index_reg != count_reg)) begin
        fetch_now = 1'b1;
      end else if (rec_valid_reg && (rec_inst < inst_reg)) begin
        bad = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : next_state
    state_next     = state_reg;
    step_next      = step_reg;
    inst_next      = inst_reg;
    bits_next      = bits_reg;
    seg_next       = seg_reg;
    count_next     = count_reg;
    index_next     = index_reg;
    rec_valid_next = rec_valid_reg;
    rec0_next      = rec0_reg;
    rec1_next      = rec1_reg;
    check_next     = check_reg;
    key_next       = key_reg;
    applied_next   = applied_reg;

    case (state_reg)
      // ----------------------------------------------------------------------
      // load
      // ----------------------------------------------------------------------
      ST_WORD: begin
        if (restart) begin
          step_next = STEP_HEADER;
        end else if (word_valid) begin
          case (step_reg)
            STEP_HEADER: begin
              if (empty) begin
                state_next = ST_IDLE;
              end else if (!bad) begin
                state_next     = ST_INST;
                count_next     = word[COUNT_W-1:0];
                index_next     = {COUNT_W{1'b0}};
                inst_next      = {INST_W{1'b0}};
                rec_valid_next = 1'b0;
                applied_next   = 8'd0;
                check_next     = CHECK_SEED ^ word;
              end
            end
            STEP_REC0: begin
              if (!bad) begin
                step_next  = STEP_REC1;
                rec0_next  = word;
                key_next   = word_key;
                check_next = check_reg ^ word;
              end
            end
            STEP_REC1: begin
              if (!bad) begin
                state_next     = ST_INST;
                rec1_next      = word;
                rec_valid_next = (rec_tile == own_tile);
                index_next     = index_reg + 1'b1;
                check_next     = check_reg ^ word;
              end
            end
            default: begin
              if (matched) begin
                state_next = ST_IDLE;
              end
            end
          endcase
        end
      end

      // Every instance takes its record when the next record names it and
      // zeros otherwise.
      ST_INST: begin
        if (at_end) begin
          if (!bad) begin
            state_next = ST_WORD;
            step_next  = (index_reg != count_reg) ? STEP_REC0 : STEP_CHECK;
          end
        end else if (fetch_now) begin
          state_next = ST_WORD;
          step_next  = STEP_REC0;
        end else if (!bad) begin
          state_next = ST_SHIFT;
          bits_next  = seg_last;
          seg_next   = {SEG_W{1'b0}};
          if (rec_valid_reg && (rec_inst == inst_reg)) begin
            seg_next       = rec_seg;
            rec_valid_next = 1'b0;
            applied_next   = applied_reg + 1'b1;
          end
        end
      end

      // A walk that keeps the chain shifts every bit back into its top.
      ST_SHIFT: begin
        bits_next = bits_reg - 1'b1;
        seg_next  = {feedback & chain_out, seg_reg[SEG_W-1:1]};
        if (last_bit && feedback) begin
          state_next = ST_REC;
        end else if (last_bit) begin
          state_next = ST_INST;
          inst_next  = inst_reg + 1'b1;
        end
      end

      // ----------------------------------------------------------------------
      // programming walk
      // ----------------------------------------------------------------------
      ST_NEXT: begin
        if (at_end) begin
          state_next = ST_IDLE;
        end else begin
          state_next = ST_SHIFT;
          bits_next  = seg_last;
        end
      end

      ST_REC: begin
        if (!used || counting) begin
          state_next = ST_NEXT;
          inst_next  = inst_reg + 1'b1;
          index_next = index_reg + used;
        end else begin
          state_next = ST_HOLD;
          check_next = check_reg ^ collected[FD_W-1:0] ^ collected[2*FD_W-1:FD_W];
        end
      end

      ST_HOLD: begin
        if (rec_done) begin
          state_next = ST_NEXT;
          inst_next  = inst_reg + 1'b1;
          index_next = index_reg + 1'b1;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (bad) begin
      state_next = ST_IDLE;
    end

    // commands from the fuse controller
    if (load_start) begin
      state_next = ST_WORD;
      step_next  = STEP_HEADER;
    end else if (abort) begin
      state_next = ST_IDLE;
    end else if (walk_start) begin
      state_next = ST_NEXT;
      inst_next  = {INST_W{1'b0}};
      index_next = {COUNT_W{1'b0}};
      check_next = CHECK_SEED;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= ST_IDLE;
      step_reg      <= STEP_HEADER;
      inst_reg      <= {INST_W{1'b0}};
      bits_reg      <= {SEG_CNT_W{1'b0}};
      seg_reg       <= {SEG_W{1'b0}};
      count_reg     <= {COUNT_W{1'b0}};
      index_reg     <= {COUNT_W{1'b0}};
      rec_valid_reg <= 1'b0;
      rec0_reg      <= {FD_W{1'b0}};
      rec1_reg      <= {FD_W{1'b0}};
      check_reg     <= {FD_W{1'b0}};
      key_reg       <= {KEY_W{1'b0}};
      applied_reg   <= 8'd0;
    end else begin
      state_reg     <= state_next;
      step_reg      <= step_next;
      inst_reg      <= inst_next;
      bits_reg      <= bits_next;
      seg_reg       <= seg_next;
      count_reg     <= count_next;
      index_reg     <= index_next;
      rec_valid_reg <= rec_valid_next;
      rec0_reg      <= rec0_next;
      rec1_reg      <= rec1_next;
      check_reg     <= check_next;
      key_reg       <= key_next;
      applied_reg   <= applied_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign fetch        = fetch_now;
  assign fetch_addr   = fetch_at;
  assign want_word    = (state_reg == ST_WORD);
  assign at_header    = (step_reg == STEP_HEADER);
  assign header_taken = taken & ~restart & (step_reg == STEP_HEADER);
  assign reject       = bad;
  assign blank        = empty;
  assign loaded       = matched;
  assign applied      = applied_reg;

  assign walk_end     = (state_reg == ST_NEXT) & at_end;
  assign rec_ready    = (state_reg == ST_REC) & used & ~counting;
  assign rec_word0    = collected[FD_W-1:0];
  assign rec_word1    = collected[2*FD_W-1:FD_W];
  assign index        = index_reg;
  assign check        = check_reg;

  assign chain_shift  = (state_reg == ST_SHIFT);
  assign chain_in     = feedback ? chain_out : seg_reg[0];

endmodule
