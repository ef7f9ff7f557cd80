// ============================================================================
// smb_ra_slice.v : redundancy analysis of one repairable SRAM
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_ra_slice #(
    parameter DATA_W     = 72,
    parameter SPARE_IO   = 2,
    parameter SPARE_ROWS = 2,
    parameter ADDR_W     = 13,
    parameter ROW_BITS   = 10,
    parameter COL_BITS   = 3,
    parameter IO_IDX_W   = 7,
    parameter MACRO_W    = 74,
    parameter CELLS      = 10
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // control
    input  wire                           clear,
    input  wire                           group_end,
    // The port keeps the name of the scheduler signal, which lint reports
    // because abort is also a C library function.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                           abort,
    /* verilator lint_on SYMRSVDWORD */
    // repair register of the collar, taken at clear
    input  wire [         SPARE_ROWS-1:0] rep_row_en,
    input  wire [SPARE_ROWS*ROW_BITS-1:0] rep_row,
    input  wire [           SPARE_IO-1:0] rep_col_en,
    input  wire [  SPARE_IO*IO_IDX_W-1:0] rep_col,
    // compare results of the collar
    input  wire                           fail_valid,
    input  wire [            MACRO_W-1:0] fail_vec,
    input  wire                           fail_pass,
    // The column field of the address never reaches the repair decision.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [             ADDR_W-1:0] fail_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    // result
    output wire                           busy,
    output wire [                    1:0] result_state,
    output wire [         SPARE_ROWS-1:0] result_row_en,
    output wire [SPARE_ROWS*ROW_BITS-1:0] result_row,
    output wire [           SPARE_IO-1:0] result_col_en,
    output wire [  SPARE_IO*IO_IDX_W-1:0] result_col,
    output wire [         SPARE_ROWS-1:0] row_bad,
    output wire [           SPARE_IO-1:0] col_bad
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam             CNT_W            = 2;
  localparam [CNT_W-1:0] CNT_MAX          = 2'd3;
  localparam             PAD_W            = 1 << IO_IDX_W;
  localparam             SET_W            = SPARE_ROWS * SPARE_IO;
  localparam integer     SPARE_ROWS_COUNT = SPARE_ROWS;
  localparam [CNT_W-1:0] ROWS_ALL         = SPARE_ROWS_COUNT[CNT_W-1:0];
  localparam integer     SPARE_IO_COUNT   = SPARE_IO;
  localparam [CNT_W-1:0] COLS_ALL         = SPARE_IO_COUNT[CNT_W-1:0];

  localparam               STATE_W   = 2;
  localparam [STATE_W-1:0] ST_IDLE   = 2'd0;
  localparam [STATE_W-1:0] ST_SETTLE = 2'd1;
  localparam [STATE_W-1:0] ST_SEARCH = 2'd2;

  // ==========================================================================
  // Wide counts and index encoders
  // ==========================================================================
  // set bits saturated at 3, as a tree of
  // thermometer flags (three or more, two or more, one or more) per node
  function automatic [CNT_W-1:0] count_wide;
    input [PAD_W-1:0] bits;
    reg [3*PAD_W-1:0] level;
    reg [2:0] low;
    reg [2:0] high;
    integer l;
    integer i;
    integer n;
    begin
      for (i = 0; i < PAD_W; i = i + 1) begin
        level[3*i+:3] = {2'b00, bits[i]};
      end
      n = PAD_W;
      for (l = 0; l < IO_IDX_W; l = l + 1) begin
        n = n >> 1;
        for (i = 0; i < n; i = i + 1) begin
          low = level[3*2*i+:3];
          high = level[3*(2*i+1)+:3];
          level[3*i+:3] = {
            low[2] | high[2] | (low[1] & high[0]) | (low[0] & high[1]),
            low[1] | high[1] | (low[0] & high[0]),
            low[0] | high[0]
          };
        end
      end
      count_wide = {level[1], (level[0] & ~level[1]) | level[2]};
    end
  endfunction

  // index of the lowest (high_first 0) or highest set bit, as a mux tree
  function automatic [IO_IDX_W-1:0] find_index;
    input [PAD_W-1:0] bits;
    input high_first;
    reg [PAD_W-1:0] any;
    reg [IO_IDX_W*PAD_W-1:0] index;
    reg [IO_IDX_W-1:0] pick;
    reg take_upper;
    integer l;
    integer i;
    integer n;
    begin
      any   = bits;
      index = {(IO_IDX_W * PAD_W) {1'b0}};
      n     = PAD_W;
      for (l = 0; l < IO_IDX_W; l = l + 1) begin
        n = n >> 1;
        for (i = 0; i < n; i = i + 1) begin
          take_upper = high_first ? any[2*i+1] : ~any[2*i];
          pick = take_upper ? index[IO_IDX_W*(2*i+1)+:IO_IDX_W] : index[IO_IDX_W*2*i+:IO_IDX_W];
          pick[l] = take_upper;
          index[IO_IDX_W*i+:IO_IDX_W] = pick;
          any[i] = any[2*i] | any[2*i+1];
        end
      end
      find_index = index[IO_IDX_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Table and committed lines
  // ==========================================================================
  wire [              CELLS-1:0] tab_valid;
  wire [     CELLS*ROW_BITS-1:0] tab_row;
  wire [     CELLS*IO_IDX_W-1:0] tab_io;
  wire [        CELLS*CELLS-1:0] row_same;
  wire [        CELLS*CELLS-1:0] io_same;
  wire [              CELLS-1:0] row_lead;
  wire [         SPARE_ROWS-1:0] cr_valid;
  wire [SPARE_ROWS*ROW_BITS-1:0] cr_row;
  wire [           SPARE_IO-1:0] cc_valid;
  wire [  SPARE_IO*IO_IDX_W-1:0] cc_io;
  wire                           tab_change;
  wire                           tab_overflow;

  // ==========================================================================
  // Spare state
  // ==========================================================================
  reg  [         SPARE_ROWS-1:0] used_row_reg;
  reg  [SPARE_ROWS*ROW_BITS-1:0] used_row_val_reg;
  reg  [           SPARE_IO-1:0] used_col_reg;
  reg  [  SPARE_IO*IO_IDX_W-1:0] used_col_val_reg;
  reg  [           SPARE_IO-1:0] bad_col_reg;
  reg  [              SET_W-1:0] set_valid_reg;
  reg  [     SET_W*IO_IDX_W-1:0] set_io_reg;
  reg  [         SPARE_ROWS-1:0] set_over_reg;
  reg                            unrep_reg;

  reg  [         SPARE_ROWS-1:0] used_row_next;
  reg  [           SPARE_IO-1:0] used_col_next;
  reg  [           SPARE_IO-1:0] bad_col_next;

  // ==========================================================================
  // Budgets
  // ==========================================================================
  // The good columns and candidate rows are kept in flops, loaded from the
  // spare state of the next cycle, so they always match the spare state. The
  // budgets then reach the must-repair checks of the table without the counts
  // in front of them.
  reg  [           SPARE_IO-1:0] good_reg;
  reg  [              CNT_W-1:0] good_count_reg;
  reg  [         SPARE_ROWS-1:0] cand_reg;
  reg  [              CNT_W-1:0] cand_count_reg;

  reg  [           SPARE_IO-1:0] good_next;
  reg  [              CNT_W-1:0] good_count_next;
  reg  [         SPARE_ROWS-1:0] cand_next;
  reg  [              CNT_W-1:0] cand_count_next;

  reg  [              CNT_W-1:0] cr_count;
  reg  [              CNT_W-1:0] cc_count;
  reg  [              CNT_W-1:0] col_budget;
  reg  [              CNT_W-1:0] row_budget;

  always @(*) begin : budgets
    integer k;

    cc_count = 2'd0;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      cc_count = cc_count + {1'b0, cc_valid[k]};
    end
    cr_count = 2'd0;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      cr_count = cr_count + {1'b0, cr_valid[k]};
    end

    // Stepped down once per committed column and held at zero, written
    // without a subtractor because the budget is in front of the table's
    // longest checks.
    col_budget = good_count_reg;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      if (cc_valid[k]) begin
        col_budget = {col_budget[1] & col_budget[0], col_budget[1] & ~col_budget[0]};
      end
    end
    row_budget = cand_count_reg;
  end

  // ==========================================================================
  // Stage 1 : committed lines dropped, failing I/Os counted and encoded
  // ==========================================================================
  wire                in_main;
  wire [ROW_BITS-1:0] in_row;
  wire                in_spare_row;
  wire [  DATA_W-1:0] in_data;
  wire [SPARE_IO-1:0] in_spare_bits;

  assign in_main       = (fail_pass == `SMB_PASS_MAIN);
  assign in_row        = fail_addr[ADDR_W-1:COL_BITS];
  assign in_data       = fail_vec[DATA_W-1:0];
  assign in_spare_bits = fail_vec[MACRO_W-1:DATA_W];

  generate
    if (SPARE_ROWS > 1) begin : g_spare_row_bit
      assign in_spare_row = fail_addr[COL_BITS];
    end else begin : g_spare_row_zero
      assign in_spare_row = 1'b0;
    end
  endgenerate

  reg [   PAD_W-1:0] in_left;
  reg [   CNT_W-1:0] in_count;
  reg [IO_IDX_W-1:0] in_io_lo;
  reg [IO_IDX_W-1:0] in_io_hi;
  reg                in_row_done;
  reg                in_used_row;
  reg                in_used_io;
  reg                in_used;

  always @(*) begin : stage1
    integer i;
    integer k;
    reg drop;

    in_left = {PAD_W{1'b0}};
    for (i = 0; i < DATA_W; i = i + 1) begin
      drop = 1'b0;
      for (k = 0; k < SPARE_IO; k = k + 1) begin
        if (cc_valid[k] && cc_io[k*IO_IDX_W+:IO_IDX_W] == i[IO_IDX_W-1:0]) begin
          drop = 1'b1;
        end
      end
      in_left[i] = in_data[i] & ~(in_main & drop);
    end
    in_count    = count_wide(in_left);
    in_io_lo    = find_index(in_left, 1'b0);
    in_io_hi    = find_index(in_left, 1'b1);

    in_row_done = 1'b0;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      if (cr_valid[k] && cr_row[k*ROW_BITS+:ROW_BITS] == in_row) begin
        in_row_done = 1'b1;
      end
    end

    // A fail in a line of the repair register counts with every data bit,
    // committed columns included, and makes the slice unrepairable.
    in_used_row = 1'b0;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      if (used_row_reg[k] && used_row_val_reg[k*ROW_BITS+:ROW_BITS] == in_row) begin
        in_used_row = 1'b1;
      end
    end
    in_used_io = 1'b0;
    for (i = 0; i < DATA_W; i = i + 1) begin
      for (k = 0; k < SPARE_IO; k = k + 1) begin
        if (used_col_reg[k] && used_col_val_reg[k*IO_IDX_W+:IO_IDX_W] == i[IO_IDX_W-1:0]) begin
          in_used_io = in_used_io | in_data[i];
        end
      end
    end
    in_used = in_main & ((in_used_row & (|in_data)) | in_used_io);
  end

  reg                s1_valid_reg;
  reg                s1_main_reg;
  reg                s1_cells_reg;
  reg                s1_used_reg;
  reg                s1_exceed_reg;
  reg [   CNT_W-1:0] s1_count_reg;
  reg [ROW_BITS-1:0] s1_row_reg;
  reg                s1_spare_row_reg;
  reg [IO_IDX_W-1:0] s1_io_lo_reg;
  reg [IO_IDX_W-1:0] s1_io_hi_reg;
  reg [SPARE_IO-1:0] s1_spare_bits_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= fail_valid;
    end
  end

  // A row over the column budget of this cycle stays over it, because every
  // column committed later removes at most one of its I/Os and lowers the
  // budget by one.
  always @(posedge clk) begin
    s1_main_reg       <= in_main;
    s1_cells_reg      <= in_main & ~in_row_done & (in_count != 2'd0);
    s1_used_reg       <= in_used;
    s1_exceed_reg     <= in_count > col_budget;
    s1_count_reg      <= in_count;
    s1_row_reg        <= in_row;
    s1_spare_row_reg  <= in_spare_row;
    s1_io_lo_reg      <= in_io_lo;
    s1_io_hi_reg      <= in_io_hi;
    s1_spare_bits_reg <= in_spare_bits;
  end

  // ==========================================================================
  // Stage 2 : fail table
  // ==========================================================================
  smb_ra_table #(
      .CELLS     (CELLS),
      .ROW_BITS  (ROW_BITS),
      .IO_IDX_W  (IO_IDX_W),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IO  (SPARE_IO)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .freeze     (unrep_reg),
      .col_budget (col_budget),
      .row_budget (row_budget),
      .cell_valid (s1_valid_reg & s1_cells_reg),
      .cell_row   (s1_row_reg),
      .cell_exceed(s1_exceed_reg),
      .cell_two   (s1_count_reg == 2'd2),
      .cell_io_lo (s1_io_lo_reg),
      .cell_io_hi (s1_io_hi_reg),
      .tab_valid  (tab_valid),
      .tab_row    (tab_row),
      .tab_io     (tab_io),
      .row_same   (row_same),
      .io_same    (io_same),
      .row_lead   (row_lead),
      .cr_valid   (cr_valid),
      .cr_row     (cr_row),
      .cc_valid   (cc_valid),
      .cc_io      (cc_io),
      .change     (tab_change),
      .overflow   (tab_overflow)
  );

  // ==========================================================================
  // Stage 2 : spare columns and spare row I/O sets
  // ==========================================================================
  // S(k) keeps up to two I/Os. A third one makes the row a non-candidate for
  // good, since the good columns never grow before a clear.
  reg [         SET_W-1:0] set_valid_next;
  reg [SET_W*IO_IDX_W-1:0] set_io_next;
  reg [    SPARE_ROWS-1:0] set_over_next;

  always @(*) begin : spare_sets
    integer k;
    reg spare_read;
    reg lo_known;
    reg hi_known;
    reg lo_add;
    reg hi_add;
    reg [IO_IDX_W-1:0] io0;
    reg [IO_IDX_W-1:0] io1;
    reg v0;
    reg v1;
    reg [2:0] total;

    set_valid_next = set_valid_reg;
    set_io_next    = set_io_reg;
    set_over_next  = set_over_reg;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      spare_read = s1_valid_reg & ~s1_main_reg & (s1_count_reg != 2'd0) &
                   (s1_spare_row_reg == k[0]);
      v0 = set_valid_reg[k*SPARE_IO];
      v1 = set_valid_reg[k*SPARE_IO+1];
      io0 = set_io_reg[k*SPARE_IO*IO_IDX_W+:IO_IDX_W];
      io1 = set_io_reg[(k*SPARE_IO+1)*IO_IDX_W+:IO_IDX_W];
      lo_known = (v0 & (io0 == s1_io_lo_reg)) | (v1 & (io1 == s1_io_lo_reg));
      hi_known = (v0 & (io0 == s1_io_hi_reg)) | (v1 & (io1 == s1_io_hi_reg));
      lo_add = ~lo_known;
      hi_add = (s1_count_reg == 2'd2) & ~hi_known;
      total = {2'b0, v0} + {2'b0, v1} + {2'b0, lo_add} + {2'b0, hi_add};
      if (spare_read) begin
        if (s1_count_reg == CNT_MAX || total > 3'd2) begin
          set_over_next[k] = 1'b1;
        end else if (!v0) begin
          set_valid_next[k*SPARE_IO]                     = lo_add | hi_add;
          set_valid_next[k*SPARE_IO+1]                   = lo_add & hi_add;
          set_io_next[k*SPARE_IO*IO_IDX_W+:IO_IDX_W]     = lo_add ? s1_io_lo_reg : s1_io_hi_reg;
          set_io_next[(k*SPARE_IO+1)*IO_IDX_W+:IO_IDX_W] = s1_io_hi_reg;
        end else if (!v1 && (lo_add || hi_add)) begin
          set_valid_next[k*SPARE_IO+1]                   = 1'b1;
          set_io_next[(k*SPARE_IO+1)*IO_IDX_W+:IO_IDX_W] = lo_add ? s1_io_lo_reg : s1_io_hi_reg;
        end
      end
    end

    if (clear) begin
      set_valid_next = {SET_W{1'b0}};
      set_over_next  = {SPARE_ROWS{1'b0}};
    end
  end

  always @(*) begin : spare_next
    if (clear) begin
      used_row_next = rep_row_en;
      used_col_next = rep_col_en;
      bad_col_next  = {SPARE_IO{1'b0}};
    end else begin
      used_row_next = used_row_reg;
      used_col_next = used_col_reg;
      bad_col_next  = bad_col_reg | (s1_spare_bits_reg & {SPARE_IO{s1_valid_reg}});
    end
  end

  always @(*) begin : budgets_next
    integer k;
    reg [CNT_W-1:0] members;

    good_next       = ~used_col_next & ~bad_col_next;
    good_count_next = 2'd0;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      good_count_next = good_count_next + {1'b0, good_next[k]};
    end

    cand_count_next = 2'd0;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      members         = {1'b0, set_valid_next[k*SPARE_IO]} +
                        {1'b0, set_valid_next[k*SPARE_IO+1]};
      cand_next[k]    = ~used_row_next[k] & ~set_over_next[k] & (members <= good_count_next);
      cand_count_next = cand_count_next + {1'b0, cand_next[k]};
    end
  end

  // With no spare used or bad and empty sets, every spare is good or a
  // candidate.
  always @(posedge clk) begin
    if (!rst_n) begin
      used_row_reg   <= {SPARE_ROWS{1'b0}};
      used_col_reg   <= {SPARE_IO{1'b0}};
      bad_col_reg    <= {SPARE_IO{1'b0}};
      set_valid_reg  <= {SET_W{1'b0}};
      set_over_reg   <= {SPARE_ROWS{1'b0}};
      good_reg       <= {SPARE_IO{1'b1}};
      good_count_reg <= COLS_ALL;
      cand_reg       <= {SPARE_ROWS{1'b1}};
      cand_count_reg <= ROWS_ALL;
    end else begin
      used_row_reg   <= used_row_next;
      used_col_reg   <= used_col_next;
      bad_col_reg    <= bad_col_next;
      set_valid_reg  <= set_valid_next;
      set_over_reg   <= set_over_next;
      good_reg       <= good_next;
      good_count_reg <= good_count_next;
      cand_reg       <= cand_next;
      cand_count_reg <= cand_count_next;
    end
  end

  // The repair register of the clear is kept, so the used spares and the
  // entries shown in the result always come from one register value.
  always @(posedge clk) begin
    if (!rst_n) begin
      used_row_val_reg <= {(SPARE_ROWS * ROW_BITS) {1'b0}};
      used_col_val_reg <= {(SPARE_IO * IO_IDX_W) {1'b0}};
    end else if (clear) begin
      used_row_val_reg <= rep_row;
      used_col_val_reg <= rep_col;
    end
  end

  always @(posedge clk) begin
    set_io_reg <= set_io_next;
  end

  // ==========================================================================
  // Unrepairable
  // ==========================================================================
  wire used_fail;

  assign used_fail = s1_valid_reg & s1_used_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      unrep_reg <= 1'b0;
    end else if (tab_overflow || used_fail || cr_count > cand_count_reg ||
                 cc_count > good_count_reg) begin
      unrep_reg <= 1'b1;
    end
  end

  // ==========================================================================
  // Final allocation
  // ==========================================================================
  wire                           final_start;
  wire                           final_stop;
  wire                           final_done;
  wire                           final_found;
  wire [         SPARE_ROWS-1:0] final_row_en;
  wire [SPARE_ROWS*ROW_BITS-1:0] final_row;
  wire [           SPARE_IO-1:0] final_col_en;
  wire [  SPARE_IO*IO_IDX_W-1:0] final_col;

  smb_ra_final #(
      .CELLS     (CELLS),
      .ROW_BITS  (ROW_BITS),
      .IO_IDX_W  (IO_IDX_W),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IO  (SPARE_IO)
  ) u_final (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (final_start),
      .stop      (final_stop),
      .tab_valid (tab_valid),
      .tab_row   (tab_row),
      .tab_io    (tab_io),
      .row_same  (row_same),
      .io_same   (io_same),
      .row_lead  (row_lead),
      .cr_valid  (cr_valid),
      .cr_row    (cr_row),
      .cc_valid  (cc_valid),
      .cc_io     (cc_io),
      .cand      (cand_reg),
      .good      (good_reg),
      .good_count(good_count_reg),
      .srow_valid(set_valid_reg),
      .srow_io   (set_io_reg),
      .done      (final_done),
      .found     (final_found),
      .new_row_en(final_row_en),
      .new_row   (final_row),
      .new_col_en(final_col_en),
      .new_col   (final_col)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  // After the lanes' end the pipeline drains and the must-repair cascade
  // runs out (a cycle with no read and no table change), then the search
  // starts. Any later read or change sends it back to settle.
  reg  [STATE_W-1:0] state_reg;
  reg  [STATE_W-1:0] state_next;
  reg                busy_reg;

  reg  [        1:0] res_state_reg;
  reg  [        1:0] res_state_next;
  reg                res_load;
  reg                res_from_search;

  wire               held;
  wire               in_flight;
  wire               quiet;

  assign held = (|tab_valid) | (|cr_valid) | (|cc_valid) | unrep_reg;
  assign in_flight = (s1_valid_reg & s1_cells_reg) | used_fail | (fail_valid & in_main & (|in_data));
  assign quiet = ~fail_valid & ~s1_valid_reg & ~tab_change;

  assign final_start = (state_reg == ST_SETTLE) & quiet & ~unrep_reg & ~clear & ~abort & ~group_end;
  assign final_stop = clear | abort | group_end | ((state_reg == ST_SEARCH) & (unrep_reg | ~quiet));

  always @(*) begin
    state_next      = state_reg;
    res_load        = 1'b0;
    res_from_search = 1'b0;
    res_state_next  = res_state_reg;

    if (abort) begin
      state_next     = ST_IDLE;
      res_load       = 1'b1;
      res_state_next = `SMB_RA_INCOMPLETE;
    end else if (group_end) begin
      if (held || in_flight) begin
        state_next = ST_SETTLE;
      end else begin
        state_next     = ST_IDLE;
        res_load       = 1'b1;
        res_state_next = `SMB_RA_CLEAN;
      end
    end else begin
      case (state_reg)
        ST_SETTLE: begin
          if (unrep_reg) begin
            state_next     = ST_IDLE;
            res_load       = 1'b1;
            res_state_next = `SMB_RA_UNREPAIRABLE;
          end else if (quiet) begin
            state_next = ST_SEARCH;
          end
        end
        ST_SEARCH: begin
          if (unrep_reg) begin
            state_next     = ST_IDLE;
            res_load       = 1'b1;
            res_state_next = `SMB_RA_UNREPAIRABLE;
          end else if (!quiet) begin
            state_next = ST_SETTLE;
          end else if (final_done) begin
            state_next      = ST_IDLE;
            res_load        = 1'b1;
            res_from_search = final_found;
            // A search starts only with table cells or committed lines, so
            // a cover it finds always holds a new line (dv/formal/ra_slice.sby).
            res_state_next  = final_found ? `SMB_RA_REPAIRED : `SMB_RA_UNREPAIRABLE;
          end
        end
        default: begin
          state_next = ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      state_reg <= ST_IDLE;
      busy_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      busy_reg  <= (state_next != ST_IDLE);
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================
  reg [         SPARE_ROWS-1:0] res_row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] res_row_reg;
  reg [           SPARE_IO-1:0] res_col_en_reg;
  reg [  SPARE_IO*IO_IDX_W-1:0] res_col_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      res_state_reg  <= `SMB_RA_CLEAN;
      res_row_en_reg <= {SPARE_ROWS{1'b0}};
      res_col_en_reg <= {SPARE_IO{1'b0}};
    end else if (res_load) begin
      res_state_reg  <= res_state_next;
      res_row_en_reg <= res_from_search ? final_row_en : {SPARE_ROWS{1'b0}};
      res_col_en_reg <= res_from_search ? final_col_en : {SPARE_IO{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (res_load && res_from_search) begin
      res_row_reg <= final_row;
      res_col_reg <= final_col;
    end
  end

  // New lines take free slots, the others show the repair register.
  genvar gk;
  generate
    for (gk = 0; gk < SPARE_ROWS; gk = gk + 1) begin : g_result_row
      assign result_row[gk*ROW_BITS+:ROW_BITS] = res_row_en_reg[gk] ?
          res_row_reg[gk*ROW_BITS+:ROW_BITS] : used_row_val_reg[gk*ROW_BITS+:ROW_BITS];
    end
    for (gk = 0; gk < SPARE_IO; gk = gk + 1) begin : g_result_col
      assign result_col[gk*IO_IDX_W+:IO_IDX_W] = res_col_en_reg[gk] ?
          res_col_reg[gk*IO_IDX_W+:IO_IDX_W] : used_col_val_reg[gk*IO_IDX_W+:IO_IDX_W];
    end
  endgenerate

  assign busy          = busy_reg;
  assign result_state  = res_state_reg;
  assign result_row_en = used_row_reg | res_row_en_reg;
  assign result_col_en = used_col_reg | res_col_en_reg;
  assign row_bad       = ~cand_reg;
  assign col_bad       = bad_col_reg;

endmodule
