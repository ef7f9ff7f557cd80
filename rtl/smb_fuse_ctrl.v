// ============================================================================
// smb_fuse_ctrl.v : fuse boot load, programming and repair chain control
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_ctrl #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B        = `SMB_FULL_NUM_B,
    /* verilator lint_off UNUSEDPARAM */
    parameter LINK_LIMIT_W = `SMB_LINK_LIMIT_W_TILE
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire                   clk,
    input wire                   rst_n,
    // the ring sequences are not built yet
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SMB_ROLE_W-1:0] fuse_role,
    input wire [`SMB_TILE_W-1:0] tile_id,
    /* verilator lint_on UNUSEDSIGNAL */

    // commands from the repair register block, one-cycle pulses
    input wire                         cmd_clear,
    input wire                         cmd_apply,
    input wire                         cmd_program,
    input wire [`SMB_FUSE_PULSE_W-1:0] cfg_pulse,
    input wire [`SMB_FUSE_RETRY_W-1:0] cfg_retry,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                 15:0] cfg_tiles,
    input wire                         run_active,
    input wire                         ra_allocating,
    /* verilator lint_on UNUSEDSIGNAL */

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
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   rx_valid,
    input  wire [`SMB_LINK_W-1:0] rx_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   rx_take,
    output wire                   rx_forward,
    output wire                   tx_valid,
    output wire [`SMB_LINK_W-1:0] tx_word,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   tx_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NAB     = NUM_A + NUM_B;
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam PULSE_W = `SMB_FUSE_PULSE_W;
  localparam RETRY_W = `SMB_FUSE_RETRY_W;
  localparam INST_W  = `SMB_INST_W;
  localparam COUNT_W = 8;
  localparam TIMER_W = PULSE_W;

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

  // The array may still answer a read issued before a reset, so the first
  // read waits out the longest read latency.
  localparam [TIMER_W-1:0] DRAIN_LAST = 16;
  // a response registered in cycle r + 65 left the pins within 64 cycles
  localparam [TIMER_W-1:0] READ_EXPIRED = `SMB_FUSE_READ_TIMEOUT + 1;

  localparam [FD_W-1:0] CHECK_SEED = `SMB_FUSE_CHECK_SEED;

  // Record bits that a shape may set, everything else must read zero. Field
  // values wider than the shape's entries are cut to the entry width.
  localparam [FD_W-1:0] INST_MASK = (1 << INST_W) - 1;
  localparam [FD_W-1:0] COL_MASK  = (1 << COL_W) - 1;
  localparam [FD_W-1:0] ROW_MASK  = (1 << ROW_W) - 1;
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

  localparam [SEG_CNT_W-1:0] SEG_A_LAST = SEG_A_W - 1;
  localparam [SEG_CNT_W-1:0] SEG_B_LAST = SEG_B_W - 1;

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
  localparam [STATE_W-1:0] ST_W_SETUP   = 4'd10;
  localparam [STATE_W-1:0] ST_W_PULSE   = 4'd11;
  localparam [STATE_W-1:0] ST_W_HOLD    = 4'd12;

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

  // ==========================================================================
  // Segment and record conversion
  // ==========================================================================
  function [SEG_W-1:0] record_to_seg;
    input is_a;
    // The instance number and the zero fields were checked as the record
    // was read, so only the repair fields are taken here.
    /* verilator lint_off UNUSEDSIGNAL */
    input [FD_W-1:0] word0;
    input [FD_W-1:0] word1;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [1:0] row_en;
    reg [1:0] col_en;
    begin
      row_en = word0[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO];
      col_en = word0[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO];
      record_to_seg = {SEG_W{1'b0}};
      if (is_a) begin
        record_to_seg[SEG_A_W-1:0] = {
          word0[`SMB_FREC_COL1_LO+:IW_A],
          word0[`SMB_FREC_COL0_LO+:IW_A],
          col_en[SC_A-1:0],
          word1[`SMB_FREC_ROW1_LO+:RB_A],
          word1[`SMB_FREC_ROW0_LO+:RB_A],
          row_en
        };
      end else begin
        record_to_seg[SEG_B_W-1:0] = {
          word0[`SMB_FREC_COL1_LO+:IW_B],
          word0[`SMB_FREC_COL0_LO+:IW_B],
          col_en[SC_B-1:0],
          word1[`SMB_FREC_ROW0_LO+:RB_B],
          row_en[SR_B-1:0]
        };
      end
    end
  endfunction

  // A collected segment sits at the top of the register, low bit first.
  function [2*FD_W:0] seg_to_record;
    input is_a;
    input [INST_W-1:0] inst;
    input [SEG_W-1:0] seg;
    reg [SEG_A_W-1:0] seg_a;
    reg [SEG_B_W-1:0] seg_b;
    reg [        1:0] row_en;
    reg [        1:0] col_en;
    reg [  ROW_W-1:0] row0;
    reg [  ROW_W-1:0] row1;
    reg [  COL_W-1:0] col0;
    reg [  COL_W-1:0] col1;
    reg [   FD_W-1:0] word0;
    reg [   FD_W-1:0] word1;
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
      word0 = {FD_W{1'b0}};
      word0[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO] = inst;
      word0[`SMB_FREC_ROW_EN_HI:`SMB_FREC_ROW_EN_LO] = row_en;
      word0[`SMB_FREC_COL_EN_HI:`SMB_FREC_COL_EN_LO] = col_en;
      word0[`SMB_FREC_COL0_LO+:COL_W] = col0;
      word0[`SMB_FREC_COL1_LO+:COL_W] = col1;
      word1 = {FD_W{1'b0}};
      word1[`SMB_FREC_ROW0_LO+:ROW_W] = row0;
      word1[`SMB_FREC_ROW1_LO+:ROW_W] = row1;
      seg_to_record = {(|row_en) | (|col_en), word1, word0};
    end
  endfunction

  function [FD_W-1:0] header_word;
    input [COUNT_W-1:0] count;
    begin
      header_word = {`SMB_FUSE_MAGIC, 8'd0, count};
    end
  endfunction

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
  reg [RETRY_W-1:0] retry_reg;
  reg [RETRY_W-1:0] retry_next;

  // fuse pins
  reg [FA_W-1:0] addr_reg;
  reg [FA_W-1:0] addr_next;
  reg [FD_W-1:0] wdata_reg;
  reg [FD_W-1:0] wdata_next;
  reg            rd_reg;
  reg            rd_next;
  reg            prog_reg;
  reg            prog_next;
  reg            rvalid_reg;
  reg [FD_W-1:0] rdata_reg;

  // chain walk
  reg [   INST_W-1:0] inst_reg;
  reg [   INST_W-1:0] inst_next;
  reg [SEG_CNT_W-1:0] bits_reg;
  reg [SEG_CNT_W-1:0] bits_next;
  reg [    SEG_W-1:0] seg_reg;
  reg [    SEG_W-1:0] seg_next;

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
  reg [COUNT_W-1:0] words_reg;
  reg [COUNT_W-1:0] words_next;
  reg [COUNT_W-1:0] records_reg;
  reg [COUNT_W-1:0] records_next;

  // ==========================================================================
  // Decode
  // ==========================================================================
  wire                 inst_is_a = (inst_reg <= LAST_A);
  wire [SEG_CNT_W-1:0] seg_last  = inst_is_a ? SEG_A_LAST : SEG_B_LAST;

  wire [INST_W-1:0] rec_inst  = rec0_reg[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire              rec_is_a  = (rec_inst <= LAST_A);
  wire [INST_W-1:0] read_inst = rdata_reg[`SMB_FREC_INST_HI:`SMB_FREC_INST_LO];
  wire              read_is_a = (read_inst <= LAST_A);

  wire header_ok = (rdata_reg[31:16] == `SMB_FUSE_MAGIC) & (rdata_reg[15:8] == 8'd0) &
                   (rdata_reg[COUNT_W-1:0] <= MAX_RECORDS);
  wire rec0_ok = (read_inst < END_AB) & ~|(rdata_reg & ~(read_is_a ? USED0_A : USED0_B));
  wire rec1_ok = ~|(rdata_reg & ~(rec_is_a ? USED1_A : USED1_B));

  wire read_done    = (timer_reg != {TIMER_W{1'b0}}) & rvalid_reg;
  wire read_expired = (timer_reg == READ_EXPIRED) & ~rvalid_reg;
  wire readback_ok  = read_done & (rdata_reg == wdata_reg);

  wire [SEG_W-1:0] record_seg = record_to_seg(inst_is_a, rec0_reg, rec1_reg);
  wire [ FD_W-1:0] header     = header_word(index_reg);
  wire [ 2*FD_W:0] collected  = seg_to_record(inst_is_a, inst_reg, seg_reg);
  wire             collected_used = collected[2*FD_W];

  // first and second word of record j
  wire [FA_W-1:0] rec_addr = {{(FA_W - COUNT_W - 1) {1'b0}}, index_reg, 1'b1};

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : walk
    state_next      = state_reg;
    mode_next       = mode_reg;
    step_next       = step_reg;
    timer_next      = timer_reg;
    retry_next      = retry_reg;
    addr_next       = addr_reg;
    wdata_next      = wdata_reg;
    rd_next         = 1'b0;
    prog_next       = 1'b0;
    inst_next       = inst_reg;
    bits_next       = bits_reg;
    seg_next        = seg_reg;
    count_next      = count_reg;
    index_next      = index_reg;
    rec_valid_next  = rec_valid_reg;
    rec0_next       = rec0_reg;
    rec1_next       = rec1_reg;
    check_next      = check_reg;
    ready_next      = ready_reg;
    error_next      = error_reg;
    image_next      = image_reg;
    prog_done_next  = prog_done_reg;
    verify_err_next = verify_err_reg;
    words_next      = words_reg;
    records_next    = records_reg;

    case (state_reg)
      // ----------------------------------------------------------------------
      // boot load
      // ----------------------------------------------------------------------
      ST_DRAIN: begin
        timer_next = timer_reg + 1'b1;
        if (timer_reg == DRAIN_LAST) begin
          state_next = ST_READ_WAIT;
          step_next  = STEP_HEADER;
          addr_next  = {FA_W{1'b0}};
          rd_next    = 1'b1;
          timer_next = {TIMER_W{1'b0}};
        end
      end

      ST_READ_WAIT: begin
        timer_next = timer_reg + 1'b1;
        if (mode_reg == MODE_PROGRAM) begin
          if (readback_ok) begin
            words_next = words_reg + 1'b1;
            retry_next = cfg_retry;
            case (step_reg)
              STEP_REC0: begin
                state_next = ST_W_SETUP;
                step_next  = STEP_REC1;
                addr_next  = addr_reg + 1'b1;
                wdata_next = rec1_reg;
              end
              STEP_REC1: begin
                state_next = ST_P_INST;
                index_next = index_reg + 1'b1;
                inst_next  = inst_reg + 1'b1;
              end
              STEP_CHECK: begin
                state_next = ST_W_SETUP;
                step_next  = STEP_HEADER;
                addr_next  = {FA_W{1'b0}};
                wdata_next = header;
              end
              default: begin
                state_next     = ST_IDLE;
                prog_done_next = 1'b1;
              end
            endcase
          end else if (read_done | read_expired) begin
            // A word that reads back wrong is programmed again until the
            // retries run out, and the header is then never written.
            if (retry_reg != {RETRY_W{1'b0}}) begin
              state_next = ST_W_SETUP;
              retry_next = retry_reg - 1'b1;
            end else begin
              state_next      = ST_IDLE;
              verify_err_next = 1'b1;
            end
          end
        end else if (read_expired) begin
          state_next = ST_CLEAR;
          error_next = 1'b1;
          if (step_reg == STEP_HEADER) begin
            image_next = 1'b1;
          end
        end else if (read_done) begin
          case (step_reg)
            STEP_HEADER: begin
              if (rdata_reg == {FD_W{1'b0}}) begin
                state_next = ST_CLEAR;
              end else if (!header_ok) begin
                state_next = ST_CLEAR;
                image_next = 1'b1;
                error_next = 1'b1;
              end else begin
                state_next     = ST_INST;
                image_next     = 1'b1;
                count_next     = rdata_reg[COUNT_W-1:0];
                index_next     = {COUNT_W{1'b0}};
                inst_next      = {INST_W{1'b0}};
                rec_valid_next = 1'b0;
                check_next     = CHECK_SEED ^ rdata_reg;
              end
            end
            STEP_REC0: begin
              if (!rec0_ok) begin
                state_next = ST_CLEAR;
                error_next = 1'b1;
              end else begin
                step_next  = STEP_REC1;
                addr_next  = addr_reg + 1'b1;
                rd_next    = 1'b1;
                timer_next = {TIMER_W{1'b0}};
                rec0_next  = rdata_reg;
                check_next = check_reg ^ rdata_reg;
              end
            end
            STEP_REC1: begin
              if (!rec1_ok) begin
                state_next = ST_CLEAR;
                error_next = 1'b1;
              end else begin
                state_next     = ST_INST;
                rec1_next      = rdata_reg;
                rec_valid_next = 1'b1;
                index_next     = index_reg + 1'b1;
                check_next     = check_reg ^ rdata_reg;
              end
            end
            default: begin
              if (rdata_reg == check_reg) begin
                state_next   = ST_UPDATE;
                records_next = count_reg;
              end else begin
                state_next = ST_CLEAR;
                error_next = 1'b1;
              end
            end
          endcase
        end
      end

      // Every instance takes its record when the next record names it and
      // zeros otherwise. A record behind the walk broke the ascending order.
      ST_INST: begin
        if (inst_reg == END_AB) begin
          if (rec_valid_reg || (index_reg != count_reg)) begin
            state_next = ST_CLEAR;
            error_next = 1'b1;
          end else begin
            state_next = ST_READ_WAIT;
            step_next  = STEP_CHECK;
            addr_next  = {{(FA_W - COUNT_W - 1) {1'b0}}, count_reg, 1'b1};
            rd_next    = 1'b1;
            timer_next = {TIMER_W{1'b0}};
          end
        end else if (!rec_valid_reg && (index_reg != count_reg)) begin
          state_next = ST_READ_WAIT;
          step_next  = STEP_REC0;
          addr_next  = rec_addr;
          rd_next    = 1'b1;
          timer_next = {TIMER_W{1'b0}};
        end else if (rec_valid_reg && (rec_inst < inst_reg)) begin
          state_next = ST_CLEAR;
          error_next = 1'b1;
        end else begin
          state_next = ST_SHIFT;
          bits_next  = seg_last;
          seg_next   = {SEG_W{1'b0}};
          if (rec_valid_reg && (rec_inst == inst_reg)) begin
            seg_next       = record_seg;
            rec_valid_next = 1'b0;
          end
        end
      end

      ST_SHIFT: begin
        bits_next = bits_reg - 1'b1;
        if (mode_reg == MODE_PROGRAM) begin
          seg_next = {chain_out, seg_reg[SEG_W-1:1]};
        end else begin
          seg_next = {1'b0, seg_reg[SEG_W-1:1]};
        end
        if (bits_reg == {SEG_CNT_W{1'b0}}) begin
          if (mode_reg == MODE_PROGRAM) begin
            state_next = ST_P_REC;
          end else begin
            state_next = ST_INST;
            inst_next  = inst_reg + 1'b1;
          end
        end
      end

      ST_UPDATE: begin
        state_next = ST_CLEAR;
      end

      ST_CLEAR: begin
        state_next = ST_IDLE;
        ready_next = 1'b1;
      end

      // ----------------------------------------------------------------------
      // commands
      // ----------------------------------------------------------------------
      ST_IDLE: begin
        if (cmd_program) begin
          state_next      = ST_CAPTURE;
          mode_next       = MODE_PROGRAM;
          image_next      = 1'b1;
          prog_done_next  = 1'b0;
          verify_err_next = 1'b0;
          words_next      = {COUNT_W{1'b0}};
        end else if (cmd_apply) begin
          state_next = ST_CAPTURE;
          mode_next  = MODE_APPLY;
        end
      end

      ST_CAPTURE: begin
        if (mode_reg == MODE_APPLY) begin
          state_next = ST_UPDATE;
        end else begin
          state_next = ST_P_INST;
          inst_next  = {INST_W{1'b0}};
          index_next = {COUNT_W{1'b0}};
          check_next = CHECK_SEED;
        end
      end

      // ----------------------------------------------------------------------
      // programming: records, check word, header
      // ----------------------------------------------------------------------
      ST_P_INST: begin
        retry_next = cfg_retry;
        if (inst_reg == END_AB) begin
          state_next = ST_W_SETUP;
          step_next  = STEP_CHECK;
          addr_next  = rec_addr;
          wdata_next = check_reg ^ header;
        end else begin
          state_next = ST_SHIFT;
          bits_next  = seg_last;
        end
      end

      ST_P_REC: begin
        if (collected_used) begin
          state_next = ST_W_SETUP;
          step_next  = STEP_REC0;
          addr_next  = rec_addr;
          wdata_next = collected[FD_W-1:0];
          rec1_next  = collected[2*FD_W-1:FD_W];
          check_next = check_reg ^ collected[FD_W-1:0] ^ collected[2*FD_W-1:FD_W];
        end else begin
          state_next = ST_P_INST;
          inst_next  = inst_reg + 1'b1;
        end
      end

      // Address and data are set up one cycle ahead of the strobe and held
      // one cycle after it.
      ST_W_SETUP: begin
        state_next = ST_W_PULSE;
        prog_next  = 1'b1;
        timer_next = {{(TIMER_W - 1) {1'b0}}, 1'b1};
      end

      ST_W_PULSE: begin
        if (timer_reg == cfg_pulse) begin
          state_next = ST_W_HOLD;
        end else begin
          prog_next  = 1'b1;
          timer_next = timer_reg + 1'b1;
        end
      end

      ST_W_HOLD: begin
        state_next = ST_READ_WAIT;
        rd_next    = 1'b1;
        timer_next = {TIMER_W{1'b0}};
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_DRAIN;
      mode_reg       <= MODE_BOOT;
      step_reg       <= STEP_HEADER;
      timer_reg      <= {TIMER_W{1'b0}};
      retry_reg      <= {RETRY_W{1'b0}};
      addr_reg       <= {FA_W{1'b0}};
      wdata_reg      <= {FD_W{1'b0}};
      rd_reg         <= 1'b0;
      prog_reg       <= 1'b0;
      rvalid_reg     <= 1'b0;
      rdata_reg      <= {FD_W{1'b0}};
      inst_reg       <= {INST_W{1'b0}};
      bits_reg       <= {SEG_CNT_W{1'b0}};
      seg_reg        <= {SEG_W{1'b0}};
      count_reg      <= {COUNT_W{1'b0}};
      index_reg      <= {COUNT_W{1'b0}};
      rec_valid_reg  <= 1'b0;
      rec0_reg       <= {FD_W{1'b0}};
      rec1_reg       <= {FD_W{1'b0}};
      check_reg      <= {FD_W{1'b0}};
      ready_reg      <= 1'b0;
      error_reg      <= 1'b0;
      image_reg      <= 1'b0;
      prog_done_reg  <= 1'b0;
      verify_err_reg <= 1'b0;
      words_reg      <= {COUNT_W{1'b0}};
      records_reg    <= {COUNT_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      mode_reg       <= mode_next;
      step_reg       <= step_next;
      timer_reg      <= timer_next;
      retry_reg      <= retry_next;
      addr_reg       <= addr_next;
      wdata_reg      <= wdata_next;
      rd_reg         <= rd_next;
      prog_reg       <= prog_next;
      rvalid_reg     <= m_fuse_rvalid;
      rdata_reg      <= m_fuse_rdata;
      inst_reg       <= inst_next;
      bits_reg       <= bits_next;
      seg_reg        <= seg_next;
      count_reg      <= count_next;
      index_reg      <= index_next;
      rec_valid_reg  <= rec_valid_next;
      rec0_reg       <= rec0_next;
      rec1_reg       <= rec1_next;
      check_reg      <= check_next;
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
  // Outputs
  // ==========================================================================
  // A programming walk feeds the chain back into itself so the captured
  // results survive it.
  assign chain_shift   = (state_reg == ST_SHIFT);
  assign chain_capture = (state_reg == ST_CAPTURE);
  assign chain_update  = (state_reg == ST_UPDATE);
  assign chain_in      = (mode_reg == MODE_PROGRAM) ? chain_out : seg_reg[0];
  assign ra_clear      = (state_reg == ST_CLEAR) | cmd_clear;

  assign busy          = (state_reg != ST_IDLE);
  assign image         = image_reg;
  assign prog_done     = prog_done_reg;
  assign verify_err    = verify_err_reg;
  assign words         = {3'd0, words_reg};
  assign records       = records_reg;
  assign repair_ready  = ready_reg;
  assign repair_error  = error_reg;

  assign m_fuse_addr   = addr_reg;
  assign m_fuse_rd     = rd_reg;
  assign m_fuse_prog   = prog_reg;
  assign m_fuse_wdata  = wdata_reg;

  assign link_err      = 1'b0;
  assign prog_err      = 3'd0;
  assign frames        = 8'd0;
  assign attempts      = 3'd0;
  assign waiting       = 1'b0;
  assign locked        = 1'b0;
  assign pending       = 1'b0;
  assign rx_take       = 1'b0;
  assign rx_forward    = 1'b0;
  assign tx_valid      = 1'b0;
  assign tx_word       = {`SMB_LINK_W{1'b0}};

endmodule
