// ============================================================================
// smb_ra_table.v : RA fail table, must-repair commits and committed lines
// ============================================================================
`include "smb_defs.vh"

module smb_ra_table #(
    parameter CELLS      = 10,
    parameter ROW_BITS   = 10,
    parameter IO_IDX_W   = 7,
    parameter SPARE_ROWS = 2,
    parameter SPARE_IO   = 2
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           clear,
    input  wire                           freeze,
    // line budgets, c (good columns not committed) and r (candidate rows)
    input  wire [                    1:0] col_budget,
    input  wire [                    1:0] row_budget,
    // stage 1 result of a main-pass read
    input  wire                           cell_valid,
    input  wire [           ROW_BITS-1:0] cell_row,
    input  wire                           cell_exceed,
    input  wire                           cell_two,
    input  wire [           IO_IDX_W-1:0] cell_io_lo,
    input  wire [           IO_IDX_W-1:0] cell_io_hi,
    // table and committed lines
    output wire [              CELLS-1:0] tab_valid,
    output wire [     CELLS*ROW_BITS-1:0] tab_row,
    output wire [     CELLS*IO_IDX_W-1:0] tab_io,
    output wire [        CELLS*CELLS-1:0] row_same,
    output wire [        CELLS*CELLS-1:0] io_same,
    output wire [              CELLS-1:0] row_lead,
    output wire [         SPARE_ROWS-1:0] cr_valid,
    output wire [SPARE_ROWS*ROW_BITS-1:0] cr_row,
    output wire [           SPARE_IO-1:0] cc_valid,
    output wire [  SPARE_IO*IO_IDX_W-1:0] cc_io,
    output wire                           change,
    output wire                           overflow
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam             ROW_SRC          = CELLS + 1;
  localparam             COL_SRC          = CELLS + 2;
  localparam             CNT_W            = 2;
  localparam integer     SPARE_ROWS_COUNT = SPARE_ROWS;
  localparam [2:0]       ROWS_MAX         = SPARE_ROWS_COUNT[2:0];
  localparam integer     SPARE_IO_COUNT   = SPARE_IO;
  localparam [2:0]       COLS_MAX         = SPARE_IO_COUNT[2:0];
  localparam             PAIRS            = CELLS * (CELLS - 1) / 2;

  // ==========================================================================
  // Saturating counts
  // ==========================================================================
  // Counts are carried as the flags {three or more, two or more, one or
  // more}. Adding to a count is then a shift and checking it against a
  // budget a 4:1 pick, with no adder in front of the commits.
  `include "smb_count_sat.vh"

  function automatic [2:0] cell_flags;
    input [CELLS-1:0] bits;
    reg [15:0] padded;
    begin
      padded            = 16'd0;
      padded[CELLS-1:0] = bits;
      cell_flags        = count_flags(padded);
    end
  endfunction

  function automatic [2:0] row_src_flags;
    input [CELLS:0] bits;
    reg [15:0] padded;
    begin
      padded          = 16'd0;
      padded[CELLS:0] = bits;
      row_src_flags   = count_flags(padded);
    end
  endfunction

  function automatic [2:0] col_src_flags;
    input [CELLS+1:0] bits;
    reg [15:0] padded;
    begin
      padded            = 16'd0;
      padded[CELLS+1:0] = bits;
      col_src_flags     = count_flags(padded);
    end
  endfunction

  // count raised by 0, 1 or 2, the step given as {two, one or more}
  function automatic [2:0] flags_raise;
    input [2:0] flags;
    input [1:0] step;
    begin
      flags_raise = {
        flags[2] | (flags[1] & step[0]) | (flags[0] & step[1]),
        flags[1] | (flags[0] & step[0]) | step[1],
        flags[0] | step[0]
      };
    end
  endfunction

  // saturated count above a limit
  function automatic count_above;
    input [2:0] flags;
    input [2:0] limit;
    begin
      case (limit)
        3'd0:    count_above = flags[0];
        3'd1:    count_above = flags[1];
        3'd2:    count_above = flags[2];
        default: count_above = 1'b0;
      endcase
    end
  endfunction

  function automatic [CNT_W-1:0] count_lines;
    input [1:0] bits;
    begin
      count_lines = {1'b0, bits[0]} + {1'b0, bits[1]};
    end
  endfunction

  // bit of the pair s < t in the packed upper triangle
  function automatic integer pair_index;
    input integer s;
    input integer t;
    begin
      pair_index = s * (2 * CELLS - s - 1) / 2 + t - s - 1;
    end
  endfunction

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [     CELLS-1:0] tab_valid_reg;
  reg [     CELLS-1:0] tab_valid_next;
  reg [  ROW_BITS-1:0] tab_row_reg    [     0:CELLS-1];
  reg [  IO_IDX_W-1:0] tab_io_reg     [     0:CELLS-1];

  reg [SPARE_ROWS-1:0] cr_valid_reg;
  reg [SPARE_ROWS-1:0] cr_valid_next;
  reg [  ROW_BITS-1:0] cr_row_reg     [0:SPARE_ROWS-1];
  reg [  ROW_BITS-1:0] cr_row_next    [0:SPARE_ROWS-1];
  reg [  SPARE_IO-1:0] cc_valid_reg;
  reg [  SPARE_IO-1:0] cc_valid_next;
  reg [  IO_IDX_W-1:0] cc_io_reg      [  0:SPARE_IO-1];
  reg [  IO_IDX_W-1:0] cc_io_next     [  0:SPARE_IO-1];

  // ==========================================================================
  // Pair matrices and leaders
  // ==========================================================================
  // An entry never changes while it is valid, so whether two entries share a
  // row or an I/O is written once, when the later of the two is inserted, and
  // held for pairs s < t only. Pairs with a free slot hold stale bits, which
  // every reader masks with the valid flags.
  reg [     PAIRS-1:0] pair_row_reg;
  reg [     PAIRS-1:0] pair_io_reg;

  reg [     CELLS-1:0] same_row       [     0:CELLS-1];
  reg [     CELLS-1:0] same_io        [     0:CELLS-1];
  reg [     CELLS-1:0] lead_row;
  reg [     CELLS-1:0] lead_io;

  always @(*) begin : pair_match
    integer s;
    integer t;

    for (s = 0; s < CELLS; s = s + 1) begin
      for (t = 0; t < CELLS; t = t + 1) begin
        if (s < t) begin
          same_row[s][t] = pair_row_reg[pair_index(s, t)];
          same_io[s][t]  = pair_io_reg[pair_index(s, t)];
        end else if (s > t) begin
          same_row[s][t] = pair_row_reg[pair_index(t, s)];
          same_io[s][t]  = pair_io_reg[pair_index(t, s)];
        end else begin
          same_row[s][t] = 1'b1;
          same_io[s][t]  = 1'b1;
        end
      end
    end
    for (s = 0; s < CELLS; s = s + 1) begin
      lead_row[s] = tab_valid_reg[s];
      lead_io[s]  = tab_valid_reg[s];
      for (t = 0; t < s; t = t + 1) begin
        if (tab_valid_reg[t] && same_row[s][t]) begin
          lead_row[s] = 1'b0;
        end
        if (tab_valid_reg[t] && same_io[s][t]) begin
          lead_io[s] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Read against the table
  // ==========================================================================
  // Stage 1 dropped committed lines one cycle ago. The I/Os and the row are
  // checked again here, against the lines committed since.
  reg             row_done;
  reg             lo_done;
  reg             hi_done;
  reg             read_ok;
  reg             lo_want;
  reg             hi_want;
  reg [CELLS-1:0] row_hit;
  reg [CELLS-1:0] lo_hit;
  reg [CELLS-1:0] hi_hit;
  reg             lo_new;
  reg             hi_new;
  reg [      2:0] read_flags;
  reg             read_must;
  reg             lo_col_must;
  reg             hi_col_must;

  always @(*) begin : read_match
    integer k;
    integer s;

    row_done = 1'b0;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      if (cr_valid_reg[k] && cr_row_reg[k] == cell_row) begin
        row_done = 1'b1;
      end
    end
    lo_done = 1'b0;
    hi_done = 1'b0;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      if (cc_valid_reg[k] && cc_io_reg[k] == cell_io_lo) begin
        lo_done = 1'b1;
      end
      if (cc_valid_reg[k] && cc_io_reg[k] == cell_io_hi) begin
        hi_done = 1'b1;
      end
    end

    read_ok = cell_valid & ~row_done & ~freeze;
    lo_want = ~cell_exceed & ~lo_done;
    hi_want = ~cell_exceed & cell_two & ~hi_done;

    for (s = 0; s < CELLS; s = s + 1) begin
      row_hit[s] = read_ok & tab_valid_reg[s] & (tab_row_reg[s] == cell_row);
      lo_hit[s]  = tab_valid_reg[s] & (tab_io_reg[s] == cell_io_lo);
      hi_hit[s]  = tab_valid_reg[s] & (tab_io_reg[s] == cell_io_hi);
    end

    lo_new      = read_ok & lo_want & ~|(row_hit & lo_hit);
    hi_new      = read_ok & hi_want & ~|(row_hit & hi_hit);

    read_flags  = flags_raise(cell_flags(row_hit), {lo_new & hi_new, lo_new | hi_new});
    read_must   = read_ok & (cell_exceed | count_above(read_flags, {1'b0, col_budget}));
    lo_col_must = lo_new & count_above(flags_raise(cell_flags(lo_hit), {1'b0, lo_new}), {1'b0, row_budget});
    hi_col_must = hi_new & count_above(flags_raise(cell_flags(hi_hit), {1'b0, hi_new}), {1'b0, row_budget});
  end

  // ==========================================================================
  // Must-repair lines
  // ==========================================================================
  // Every line of the table is checked against the budgets of this cycle, so
  // a commit that lowers a budget is followed by its cascade a cycle later.
  reg [CELLS-1:0] must_row;
  reg [CELLS-1:0] must_col;
  reg [CELLS-1:0] remove;
  reg [ROW_SRC-1:0] row_src;
  reg [COL_SRC-1:0] col_src;
  reg [ROW_BITS-1:0] row_src_val[0:ROW_SRC-1];
  reg [IO_IDX_W-1:0] col_src_val[0:COL_SRC-1];

  always @(*) begin : must_lines
    integer s;
    reg [2:0] row_flags;
    reg [2:0] col_flags;
    reg [1:0] col_step;

    for (s = 0; s < CELLS; s = s + 1) begin
      row_flags   = cell_flags(tab_valid_reg & same_row[s]);
      col_step    = {lo_hit[s] & lo_new & hi_hit[s] & hi_new, (lo_hit[s] & lo_new) | (hi_hit[s] & hi_new)};
      col_flags   = flags_raise(cell_flags(tab_valid_reg & same_io[s]), col_step);
      must_row[s] = tab_valid_reg[s] & ~freeze &
                    (row_hit[s] ? read_must : count_above(row_flags, {1'b0, col_budget}));
      must_col[s] = tab_valid_reg[s] & ~freeze & count_above(col_flags, {1'b0, row_budget});
    end
    remove         = must_row | must_col;

    row_src[0]     = read_must;
    row_src_val[0] = cell_row;
    for (s = 0; s < CELLS; s = s + 1) begin
      row_src[s+1]     = must_row[s] & lead_row[s] & ~row_hit[s];
      row_src_val[s+1] = tab_row_reg[s];
    end

    col_src[0]     = lo_col_must & ~|lo_hit;
    col_src_val[0] = cell_io_lo;
    col_src[1]     = hi_col_must & ~|hi_hit;
    col_src_val[1] = cell_io_hi;
    for (s = 0; s < CELLS; s = s + 1) begin
      col_src[s+2]     = must_col[s] & lead_io[s];
      col_src_val[s+2] = tab_io_reg[s];
    end
  end

  // ==========================================================================
  // Commits
  // ==========================================================================
  wire [1:0] cr_valid_pad;
  wire [1:0] cc_valid_pad;

  generate
    if (SPARE_ROWS > 1) begin : g_cr_two
      assign cr_valid_pad = cr_valid_reg[1:0];
    end else begin : g_cr_one
      assign cr_valid_pad = {1'b0, cr_valid_reg[0]};
    end
    if (SPARE_IO > 1) begin : g_cc_two
      assign cc_valid_pad = cc_valid_reg[1:0];
    end else begin : g_cc_one
      assign cc_valid_pad = {1'b0, cc_valid_reg[0]};
    end
  endgenerate

  // At most two lines of each kind fit, so the first and last flagged source
  // are all that is ever written.
  reg [         2:0] row_new_flags;
  reg [         2:0] col_new_flags;
  reg [   CNT_W-1:0] cr_count;
  reg [   CNT_W-1:0] cc_count;
  reg [ROW_BITS-1:0] row_first;
  reg [ROW_BITS-1:0] row_last;
  reg [IO_IDX_W-1:0] col_first;
  reg [IO_IDX_W-1:0] col_last;
  reg                cr_over;
  reg                cc_over;

  always @(*) begin : commit_pick
    integer i;

    row_new_flags = row_src_flags(row_src);
    col_new_flags = col_src_flags(col_src);
    cr_count      = count_lines(cr_valid_pad);
    cc_count      = count_lines(cc_valid_pad);

    row_first     = row_src_val[0];
    row_last      = row_src_val[0];
    for (i = ROW_SRC - 1; i >= 0; i = i - 1) begin
      if (row_src[i]) begin
        row_first = row_src_val[i];
      end
    end
    for (i = 0; i < ROW_SRC; i = i + 1) begin
      if (row_src[i]) begin
        row_last = row_src_val[i];
      end
    end
    col_first = col_src_val[0];
    col_last  = col_src_val[0];
    for (i = COL_SRC - 1; i >= 0; i = i - 1) begin
      if (col_src[i]) begin
        col_first = col_src_val[i];
      end
    end
    for (i = 0; i < COL_SRC; i = i + 1) begin
      if (col_src[i]) begin
        col_last = col_src_val[i];
      end
    end

    cr_over = ({1'b0, cr_count} > ROWS_MAX) | count_above(row_new_flags, ROWS_MAX - {1'b0, cr_count});
    cc_over = ({1'b0, cc_count} > COLS_MAX) | count_above(col_new_flags, COLS_MAX - {1'b0, cc_count});
  end

  // ==========================================================================
  // Insertion
  // ==========================================================================
  // New cells go only to slots that were free at the start of the cycle. A
  // table that cannot take them already holds more than 2 x R x C cells after
  // the commits of the cycle before, which no spare set covers.
  reg             lo_insert;
  reg             hi_insert;
  reg             free_any;
  reg             free_two;
  reg [CELLS-1:0] free_slots;
  reg [CELLS-1:0] lo_slot;
  reg [CELLS-1:0] hi_slot;
  reg             insert_over;

  always @(*) begin : insert_pick
    integer s;
    reg [CELLS-1:0] first_free;
    reg [CELLS-1:0] last_free;

    lo_insert  = lo_new & ~read_must & ~lo_col_must;
    hi_insert  = hi_new & ~read_must & ~hi_col_must;
    free_slots = ~tab_valid_reg;
    free_any   = |free_slots;
    free_two   = count_cells(free_slots) > 2'd1;

    first_free = {CELLS{1'b0}};
    last_free  = {CELLS{1'b0}};
    for (s = CELLS - 1; s >= 0; s = s - 1) begin
      if (free_slots[s]) begin
        first_free    = {CELLS{1'b0}};
        first_free[s] = 1'b1;
      end
    end
    for (s = 0; s < CELLS; s = s + 1) begin
      if (free_slots[s]) begin
        last_free    = {CELLS{1'b0}};
        last_free[s] = 1'b1;
      end
    end

    lo_slot     = lo_insert ? first_free : {CELLS{1'b0}};
    hi_slot     = !hi_insert ? {CELLS{1'b0}} : (lo_insert ? last_free : first_free);
    insert_over = (lo_insert & hi_insert & ~free_two) | ((lo_insert | hi_insert) & ~free_any);
  end

  // ==========================================================================
  // Next state
  // ==========================================================================
  wire update;

  assign update = ~freeze & ~cr_over & ~cc_over & ~insert_over;

  always @(*) begin : next_state
    integer k;
    reg [2:0] entry;

    tab_valid_next = (tab_valid_reg & ~remove) | lo_slot | hi_slot;

    cr_valid_next  = cr_valid_reg;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      cr_row_next[k] = cr_row_reg[k];
      entry = k[2:0];
      if (entry >= {1'b0, cr_count} && count_above(row_new_flags, entry - {1'b0, cr_count})) begin
        cr_valid_next[k] = 1'b1;
        cr_row_next[k]   = (entry == {1'b0, cr_count}) ? row_first : row_last;
      end
    end

    cc_valid_next = cc_valid_reg;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      cc_io_next[k] = cc_io_reg[k];
      entry = k[2:0];
      if (entry >= {1'b0, cc_count} && count_above(col_new_flags, entry - {1'b0, cc_count})) begin
        cc_valid_next[k] = 1'b1;
        cc_io_next[k]    = (entry == {1'b0, cc_count}) ? col_first : col_last;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tab_valid_reg <= {CELLS{1'b0}};
      cr_valid_reg  <= {SPARE_ROWS{1'b0}};
      cc_valid_reg  <= {SPARE_IO{1'b0}};
    end else if (update) begin
      tab_valid_reg <= tab_valid_next;
      cr_valid_reg  <= cr_valid_next;
      cc_valid_reg  <= cc_valid_next;
    end
  end

  always @(posedge clk) begin : data_regs
    integer k;

    for (k = 0; k < CELLS; k = k + 1) begin
      if (lo_slot[k] || hi_slot[k]) begin
        tab_row_reg[k] <= cell_row;
        tab_io_reg[k]  <= lo_slot[k] ? cell_io_lo : cell_io_hi;
      end
    end
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      cr_row_reg[k] <= cr_row_next[k];
    end
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      cc_io_reg[k] <= cc_io_next[k];
    end
  end

  // The pair of two cells inserted together shares the row and not the I/O,
  // because a read inserts two cells only for two different failing I/Os.
  wire [CELLS-1:0] new_slot;

  assign new_slot = lo_slot | hi_slot;

  always @(posedge clk) begin : pair_regs
    integer s;
    integer t;

    for (s = 0; s < CELLS; s = s + 1) begin
      for (t = s + 1; t < CELLS; t = t + 1) begin
        if (new_slot[s] && new_slot[t]) begin
          pair_row_reg[pair_index(s, t)] <= 1'b1;
          pair_io_reg[pair_index(s, t)]  <= 1'b0;
        end else if (new_slot[s]) begin
          pair_row_reg[pair_index(s, t)] <= row_hit[t];
          pair_io_reg[pair_index(s, t)]  <= lo_slot[s] ? lo_hit[t] : hi_hit[t];
        end else if (new_slot[t]) begin
          pair_row_reg[pair_index(s, t)] <= row_hit[s];
          pair_io_reg[pair_index(s, t)]  <= lo_slot[t] ? lo_hit[s] : hi_hit[s];
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  genvar gs;
  generate
    for (gs = 0; gs < CELLS; gs = gs + 1) begin : g_slot
      assign tab_row[gs*ROW_BITS+:ROW_BITS] = tab_row_reg[gs];
      assign tab_io[gs*IO_IDX_W+:IO_IDX_W]  = tab_io_reg[gs];
      assign row_same[gs*CELLS+:CELLS]      = same_row[gs];
      assign io_same[gs*CELLS+:CELLS]       = same_io[gs];
    end
    for (gs = 0; gs < SPARE_ROWS; gs = gs + 1) begin : g_cr
      assign cr_row[gs*ROW_BITS+:ROW_BITS] = cr_row_reg[gs];
    end
    for (gs = 0; gs < SPARE_IO; gs = gs + 1) begin : g_cc
      assign cc_io[gs*IO_IDX_W+:IO_IDX_W] = cc_io_reg[gs];
    end
  endgenerate

  assign tab_valid = tab_valid_reg;
  assign row_lead = lead_row;
  assign cr_valid = cr_valid_reg;
  assign cc_valid = cc_valid_reg;
  assign change    = |remove | lo_insert | hi_insert | row_new_flags[0] | col_new_flags[0];
  assign overflow = ~freeze & (cr_over | cc_over | insert_over);

endmodule
