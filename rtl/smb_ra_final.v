// ============================================================================
// smb_ra_final.v : RA final allocation, one candidate per cycle
// ============================================================================
`include "smb_defs.vh"

module smb_ra_final #(
    parameter CELLS      = 10,
    parameter ROW_BITS   = 10,
    parameter IO_IDX_W   = 7,
    parameter SPARE_ROWS = 2,
    parameter SPARE_IO   = 2
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    start,
    input  wire                                    stop,
    // settled table and committed lines
    input  wire [                       CELLS-1:0] tab_valid,
    input  wire [              CELLS*ROW_BITS-1:0] tab_row,
    input  wire [              CELLS*IO_IDX_W-1:0] tab_io,
    input  wire [                 CELLS*CELLS-1:0] row_same,
    input  wire [                 CELLS*CELLS-1:0] io_same,
    input  wire [                       CELLS-1:0] row_lead,
    input  wire [                  SPARE_ROWS-1:0] cr_valid,
    input  wire [         SPARE_ROWS*ROW_BITS-1:0] cr_row,
    input  wire [                    SPARE_IO-1:0] cc_valid,
    input  wire [           SPARE_IO*IO_IDX_W-1:0] cc_io,
    // spares
    input  wire [                  SPARE_ROWS-1:0] cand,
    input  wire [                    SPARE_IO-1:0] good,
    input  wire [                             1:0] good_count,
    input  wire [         SPARE_ROWS*SPARE_IO-1:0] srow_valid,
    input  wire [SPARE_ROWS*SPARE_IO*IO_IDX_W-1:0] srow_io,
    // result
    output wire                                    done,
    output wire                                    found,
    output wire [                  SPARE_ROWS-1:0] new_row_en,
    output wire [         SPARE_ROWS*ROW_BITS-1:0] new_row,
    output wire [                    SPARE_IO-1:0] new_col_en,
    output wire [           SPARE_IO*IO_IDX_W-1:0] new_col
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam              SLOT_W           = (CELLS > 2) ? $clog2(CELLS) : 1;
  localparam              CNT_W            = 2;
  localparam integer      SPARE_ROWS_COUNT = SPARE_ROWS;
  localparam [2:0]        ROWS_MAX         = SPARE_ROWS_COUNT[2:0];
  localparam integer      LAST_CELL        = CELLS - 1;
  localparam [SLOT_W-1:0] SLOT_LAST        = LAST_CELL[SLOT_W-1:0];
  localparam [SLOT_W-1:0] SLOT_ONE         = 1;
  localparam [SLOT_W-1:0] SLOT_TWO         = 2;
  localparam [CNT_W-1:0]  SIZE_MAX         = (SPARE_ROWS > 1) ? 2'd2 : 2'd1;

  // ==========================================================================
  // Saturating counts
  // ==========================================================================
  `include "smb_count_sat.vh"

  // ==========================================================================
  // Input views
  // ==========================================================================
  reg [ROW_BITS-1:0] row_of   [              0:CELLS-1];
  reg [IO_IDX_W-1:0] io_of    [              0:CELLS-1];
  reg [   CELLS-1:0] same_row [              0:CELLS-1];
  reg [   CELLS-1:0] same_io  [              0:CELLS-1];
  reg [ROW_BITS-1:0] cr_of    [         0:SPARE_ROWS-1];
  reg [IO_IDX_W-1:0] cc_of    [           0:SPARE_IO-1];
  reg [IO_IDX_W-1:0] s_of     [0:SPARE_ROWS*SPARE_IO-1];
  reg [   CNT_W-1:0] cr_count;
  reg [   CNT_W-1:0] cc_count;

  always @(*) begin : views
    integer s;

    for (s = 0; s < CELLS; s = s + 1) begin
      row_of[s]   = tab_row[s*ROW_BITS+:ROW_BITS];
      io_of[s]    = tab_io[s*IO_IDX_W+:IO_IDX_W];
      same_row[s] = row_same[s*CELLS+:CELLS];
      same_io[s]  = io_same[s*CELLS+:CELLS];
    end
    cr_count = 2'd0;
    for (s = 0; s < SPARE_ROWS; s = s + 1) begin
      cr_of[s] = cr_row[s*ROW_BITS+:ROW_BITS];
      cr_count = cr_count + {1'b0, cr_valid[s]};
    end
    cc_count = 2'd0;
    for (s = 0; s < SPARE_IO; s = s + 1) begin
      cc_of[s] = cc_io[s*IO_IDX_W+:IO_IDX_W];
      cc_count = cc_count + {1'b0, cc_valid[s]};
    end
    for (s = 0; s < SPARE_ROWS * SPARE_IO; s = s + 1) begin
      s_of[s] = srow_io[s*IO_IDX_W+:IO_IDX_W];
    end
  end

  // ==========================================================================
  // Candidate enumeration
  // ==========================================================================
  // Candidates are the empty set, then every single row, then every pair of
  // rows, each named by the first table slot that holds it.
  reg              running_reg;
  reg              enum_active_reg;
  reg [ CNT_W-1:0] enum_size_reg;
  reg [SLOT_W-1:0] enum_a_reg;
  reg [SLOT_W-1:0] enum_b_reg;

  reg              enum_active_next;
  reg [ CNT_W-1:0] enum_size_next;
  reg [SLOT_W-1:0] enum_a_next;
  reg [SLOT_W-1:0] enum_b_next;
  reg              issue;

  always @(*) begin : enumerate
    enum_active_next = enum_active_reg;
    enum_size_next   = enum_size_reg;
    enum_a_next      = enum_a_reg;
    enum_b_next      = enum_b_reg;

    if (enum_size_reg == 2'd0) begin
      enum_size_next = 2'd1;
      enum_a_next    = {SLOT_W{1'b0}};
    end else if (enum_size_reg == 2'd1) begin
      if (enum_a_reg != SLOT_LAST) begin
        enum_a_next = enum_a_reg + SLOT_ONE;
      end else if (SIZE_MAX > 2'd1) begin
        enum_size_next = 2'd2;
        enum_a_next    = {SLOT_W{1'b0}};
        enum_b_next    = SLOT_ONE;
      end else begin
        enum_active_next = 1'b0;
      end
    end else begin
      if (enum_b_reg != SLOT_LAST) begin
        enum_b_next = enum_b_reg + SLOT_ONE;
      end else if (enum_a_reg != SLOT_LAST - SLOT_ONE) begin
        enum_a_next = enum_a_reg + SLOT_ONE;
        enum_b_next = enum_a_reg + SLOT_TWO;
      end else begin
        enum_active_next = 1'b0;
      end
    end

    case (enum_size_reg)
      2'd0:    issue = enum_active_reg;
      2'd1:    issue = enum_active_reg & row_lead[enum_a_reg];
      default: issue = enum_active_reg & row_lead[enum_a_reg] & row_lead[enum_b_reg];
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      enum_active_reg <= 1'b0;
    end else if (start) begin
      enum_active_reg <= 1'b1;
    end else if (enum_active_reg) begin
      enum_active_reg <= enum_active_next;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      enum_size_reg <= 2'd0;
      enum_a_reg    <= {SLOT_W{1'b0}};
      enum_b_reg    <= {SLOT_W{1'b0}};
    end else if (enum_active_reg) begin
      enum_size_reg <= enum_size_next;
      enum_a_reg    <= enum_a_next;
      enum_b_reg    <= enum_b_next;
    end
  end

  // ==========================================================================
  // Evaluation 1 : cells left to the columns
  // ==========================================================================
  reg                e1_valid_reg;
  reg [   CNT_W-1:0] e1_size_reg;
  reg [ROW_BITS-1:0] e1_lo_reg;
  reg [ROW_BITS-1:0] e1_hi_reg;
  reg [   CELLS-1:0] e1_open_reg;

  reg [ROW_BITS-1:0] e1_lo_next;
  reg [ROW_BITS-1:0] e1_hi_next;
  reg [   CELLS-1:0] e1_open_next;

  always @(*) begin : eval_cover
    integer s;
    reg [ROW_BITS-1:0] row_a;
    reg [ROW_BITS-1:0] row_b;

    row_a = row_of[enum_a_reg];
    row_b = row_of[enum_b_reg];
    case (enum_size_reg)
      2'd0: begin
        e1_lo_next = {ROW_BITS{1'b0}};
        e1_hi_next = {ROW_BITS{1'b0}};
      end
      2'd1: begin
        e1_lo_next = row_a;
        e1_hi_next = {ROW_BITS{1'b0}};
      end
      default: begin
        e1_lo_next = (row_a < row_b) ? row_a : row_b;
        e1_hi_next = (row_a < row_b) ? row_b : row_a;
      end
    endcase

    for (s = 0; s < CELLS; s = s + 1) begin
      e1_open_next[s] = tab_valid[s] &
                        ~((enum_size_reg != 2'd0) & same_row[s][enum_a_reg]) &
                        ~((enum_size_reg == 2'd2) & same_row[s][enum_b_reg]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stop || start) begin
      e1_valid_reg <= 1'b0;
    end else begin
      e1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    e1_size_reg <= enum_size_reg;
    e1_lo_reg   <= e1_lo_next;
    e1_hi_reg   <= e1_hi_next;
    e1_open_reg <= e1_open_next;
  end

  // ==========================================================================
  // Evaluation 2 : column set Y and the rows to place
  // ==========================================================================
  reg                e2_valid_reg;
  reg                e2_ok_reg;
  reg [   CNT_W-1:0] e2_size_reg;
  reg [ROW_BITS-1:0] e2_lo_reg;
  reg [ROW_BITS-1:0] e2_hi_reg;
  reg [   CNT_W-1:0] e2_ycount_reg;
  reg [IO_IDX_W-1:0] e2_y0_reg;
  reg [IO_IDX_W-1:0] e2_y1_reg;
  reg [   CNT_W-1:0] e2_lcount_reg;
  reg [ROW_BITS-1:0] e2_l0_reg;
  reg [ROW_BITS-1:0] e2_l1_reg;

  reg                e2_ok_next;
  reg [   CNT_W-1:0] e2_ycount_next;
  reg [IO_IDX_W-1:0] e2_y0_next;
  reg [IO_IDX_W-1:0] e2_y1_next;
  reg [   CNT_W-1:0] e2_lcount_next;
  reg [ROW_BITS-1:0] e2_l0_next;
  reg [ROW_BITS-1:0] e2_l1_next;

  always @(*) begin : eval_columns
    integer                s;
    integer                t;
    reg     [   CELLS-1:0] col_lead;
    reg     [   CNT_W-1:0] col_count;
    reg     [         2:0] y_total;
    reg     [         2:0] l_total;
    reg     [IO_IDX_W-1:0] lead_first;
    reg     [IO_IDX_W-1:0] lead_last;
    reg     [ROW_BITS-1:0] place_a;
    reg     [ROW_BITS-1:0] place_b;

    for (s = 0; s < CELLS; s = s + 1) begin
      col_lead[s] = e1_open_reg[s];
      for (t = 0; t < s; t = t + 1) begin
        if (e1_open_reg[t] && same_io[s][t]) begin
          col_lead[s] = 1'b0;
        end
      end
    end
    col_count  = count_cells(col_lead);

    lead_first = io_of[0];
    lead_last  = io_of[0];
    for (s = CELLS - 1; s >= 0; s = s - 1) begin
      if (col_lead[s]) begin
        lead_first = io_of[s];
      end
    end
    for (s = 0; s < CELLS; s = s + 1) begin
      if (col_lead[s]) begin
        lead_last = io_of[s];
      end
    end

    // committed columns are never table columns, so the two sets are disjoint
    y_total        = {1'b0, cc_count} + {1'b0, col_count};
    e2_ycount_next = y_total[CNT_W-1:0];
    if (cc_count == 2'd0) begin
      e2_y0_next = lead_first;
      e2_y1_next = lead_last;
    end else if (cc_count == 2'd1) begin
      e2_y0_next = cc_of[0];
      e2_y1_next = lead_first;
    end else begin
      e2_y0_next = cc_of[0];
      e2_y1_next = cc_of[SPARE_IO-1];
    end

    l_total        = {1'b0, cr_count} + {1'b0, e1_size_reg};
    e2_lcount_next = l_total[CNT_W-1:0];
    if (cr_count == 2'd0) begin
      place_a = e1_lo_reg;
      place_b = e1_hi_reg;
    end else if (cr_count == 2'd1) begin
      place_a = cr_of[0];
      place_b = e1_lo_reg;
    end else begin
      place_a = cr_of[0];
      place_b = cr_of[SPARE_ROWS-1];
    end
    if (e2_lcount_next == 2'd2 && place_b < place_a) begin
      e2_l0_next = place_b;
      e2_l1_next = place_a;
    end else begin
      e2_l0_next = place_a;
      e2_l1_next = place_b;
    end

    e2_ok_next = (y_total <= {1'b0, good_count}) & (l_total <= ROWS_MAX);
  end

  always @(posedge clk) begin
    if (!rst_n || stop || start) begin
      e2_valid_reg <= 1'b0;
    end else begin
      e2_valid_reg <= e1_valid_reg;
    end
  end

  always @(posedge clk) begin
    e2_ok_reg     <= e2_ok_next;
    e2_size_reg   <= e1_size_reg;
    e2_lo_reg     <= e1_lo_reg;
    e2_hi_reg     <= e1_hi_reg;
    e2_ycount_reg <= e2_ycount_next;
    e2_y0_reg     <= e2_y0_next;
    e2_y1_reg     <= e2_y1_next;
    e2_lcount_reg <= e2_lcount_next;
    e2_l0_reg     <= e2_l0_next;
    e2_l1_reg     <= e2_l1_next;
  end

  // ==========================================================================
  // Evaluation 3 : row assignment, first spare row
  // ==========================================================================
  // Rows go in ascending order to the candidate spare rows in ascending
  // order. A spare row whose failing I/Os do not fit Y is skipped, and the
  // walk stops once every row is placed. The first spare row has a stage of
  // its own, because Y after it feeds the fit check of the next one.
  reg                           e3_valid_reg;
  reg                           e3_ok_reg;
  reg [              CNT_W-1:0] e3_size_reg;
  reg [           ROW_BITS-1:0] e3_lo_reg;
  reg [           ROW_BITS-1:0] e3_hi_reg;
  reg [              CNT_W-1:0] e3_lcount_reg;
  reg [           ROW_BITS-1:0] e3_l0_reg;
  reg [           ROW_BITS-1:0] e3_l1_reg;
  reg [              CNT_W-1:0] e3_placed_reg;
  reg [         SPARE_ROWS-1:0] e3_row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] e3_row_reg;
  reg [              CNT_W-1:0] e3_ycount_reg;
  reg [           IO_IDX_W-1:0] e3_y0_reg;
  reg [           IO_IDX_W-1:0] e3_y1_reg;

  reg [              CNT_W-1:0] e3_placed_next;
  reg [         SPARE_ROWS-1:0] e3_row_en_next;
  reg [SPARE_ROWS*ROW_BITS-1:0] e3_row_next;
  reg [              CNT_W-1:0] e3_ycount_next;
  reg [           IO_IDX_W-1:0] e3_y0_next;
  reg [           IO_IDX_W-1:0] e3_y1_next;

  always @(*) begin : eval_first_row
    integer j;
    reg [CNT_W-1:0] y_count;
    reg [IO_IDX_W-1:0] y_io[0:1];
    reg [1:0] add;
    reg [2:0] y_after;
    reg [IO_IDX_W-1:0] member;

    y_count        = e2_ycount_reg;
    y_io[0]        = e2_y0_reg;
    y_io[1]        = e2_y1_reg;
    e3_placed_next = 2'd0;
    e3_row_en_next = {SPARE_ROWS{1'b0}};
    e3_row_next    = {(SPARE_ROWS * ROW_BITS) {1'b0}};

    for (j = 0; j < 2; j = j + 1) begin
      member = s_of[j];
      add[j] = srow_valid[j] &
               ~((y_count != 2'd0) & (y_io[0] == member)) &
               ~((y_count == 2'd2) & (y_io[1] == member));
    end
    y_after = {1'b0, y_count} + {2'b0, add[0]} + {2'b0, add[1]};
    if (e2_ok_reg && e2_lcount_reg != 2'd0 && cand[0] && y_after <= {1'b0, good_count}) begin
      e3_row_en_next[0]         = 1'b1;
      e3_row_next[ROW_BITS-1:0] = e2_l0_reg;
      e3_placed_next            = 2'd1;
      // Y stays within the good columns, so at most two members
      if (add[0]) begin
        y_io[y_count[0]] = s_of[0];
        y_count          = y_count + 2'd1;
      end
      if (add[1]) begin
        y_io[y_count[0]] = s_of[1];
        y_count          = y_count + 2'd1;
      end
    end

    e3_ycount_next = y_count;
    e3_y0_next     = y_io[0];
    e3_y1_next     = y_io[1];
  end

  always @(posedge clk) begin
    if (!rst_n || stop || start) begin
      e3_valid_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_valid_reg;
    end
  end

  always @(posedge clk) begin
    e3_ok_reg     <= e2_ok_reg;
    e3_size_reg   <= e2_size_reg;
    e3_lo_reg     <= e2_lo_reg;
    e3_hi_reg     <= e2_hi_reg;
    e3_lcount_reg <= e2_lcount_reg;
    e3_l0_reg     <= e2_l0_reg;
    e3_l1_reg     <= e2_l1_reg;
    e3_placed_reg <= e3_placed_next;
    e3_row_en_reg <= e3_row_en_next;
    e3_row_reg    <= e3_row_next;
    e3_ycount_reg <= e3_ycount_next;
    e3_y0_reg     <= e3_y0_next;
    e3_y1_reg     <= e3_y1_next;
  end

  // ==========================================================================
  // Evaluation 4 : row assignment, other spare rows
  // ==========================================================================
  reg                           e4_valid_reg;
  reg                           e4_ok_reg;
  reg [              CNT_W-1:0] e4_size_reg;
  reg [           ROW_BITS-1:0] e4_lo_reg;
  reg [           ROW_BITS-1:0] e4_hi_reg;
  reg [         SPARE_ROWS-1:0] e4_row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] e4_row_reg;
  reg [              CNT_W-1:0] e4_ycount_reg;
  reg [           IO_IDX_W-1:0] e4_y0_reg;
  reg [           IO_IDX_W-1:0] e4_y1_reg;

  reg                           e4_ok_next;
  reg [         SPARE_ROWS-1:0] e4_row_en_next;
  reg [SPARE_ROWS*ROW_BITS-1:0] e4_row_next;
  reg [              CNT_W-1:0] e4_ycount_next;
  reg [           IO_IDX_W-1:0] e4_y0_next;
  reg [           IO_IDX_W-1:0] e4_y1_next;

  always @(*) begin : eval_other_rows
    integer k;
    integer j;
    reg [CNT_W-1:0] placed;
    reg [CNT_W-1:0] y_count;
    reg [IO_IDX_W-1:0] y_io[0:1];
    reg [1:0] add;
    reg [2:0] y_after;
    reg [IO_IDX_W-1:0] member;

    placed         = e3_placed_reg;
    y_count        = e3_ycount_reg;
    y_io[0]        = e3_y0_reg;
    y_io[1]        = e3_y1_reg;
    e4_row_en_next = e3_row_en_reg;
    e4_row_next    = e3_row_reg;

    for (k = 1; k < SPARE_ROWS; k = k + 1) begin
      for (j = 0; j < 2; j = j + 1) begin
        member = s_of[k*SPARE_IO+j];
        add[j] = srow_valid[k*SPARE_IO+j] &
                 ~((y_count != 2'd0) & (y_io[0] == member)) &
                 ~((y_count == 2'd2) & (y_io[1] == member));
      end
      y_after = {1'b0, y_count} + {2'b0, add[0]} + {2'b0, add[1]};
      if (e3_ok_reg && placed < e3_lcount_reg && cand[k] && y_after <= {1'b0, good_count}) begin
        e4_row_en_next[k]                 = 1'b1;
        e4_row_next[k*ROW_BITS+:ROW_BITS] = (placed == 2'd0) ? e3_l0_reg : e3_l1_reg;
        placed                            = placed + 2'd1;
        if (add[0]) begin
          y_io[y_count[0]] = s_of[k*SPARE_IO];
          y_count          = y_count + 2'd1;
        end
        if (add[1]) begin
          y_io[y_count[0]] = s_of[k*SPARE_IO+1];
          y_count          = y_count + 2'd1;
        end
      end
    end

    e4_ok_next     = e3_ok_reg & (placed == e3_lcount_reg);
    e4_ycount_next = y_count;
    e4_y0_next     = y_io[0];
    e4_y1_next     = y_io[1];
  end

  always @(posedge clk) begin
    if (!rst_n || stop || start) begin
      e4_valid_reg <= 1'b0;
    end else begin
      e4_valid_reg <= e3_valid_reg;
    end
  end

  always @(posedge clk) begin
    e4_ok_reg     <= e4_ok_next;
    e4_size_reg   <= e3_size_reg;
    e4_lo_reg     <= e3_lo_reg;
    e4_hi_reg     <= e3_hi_reg;
    e4_row_en_reg <= e4_row_en_next;
    e4_row_reg    <= e4_row_next;
    e4_ycount_reg <= e4_ycount_next;
    e4_y0_reg     <= e4_y0_next;
    e4_y1_reg     <= e4_y1_next;
  end

  // ==========================================================================
  // Evaluation 5 : columns and the best candidate
  // ==========================================================================
  reg                           best_valid_reg;
  reg [              CNT_W-1:0] best_size_reg;
  reg [           ROW_BITS-1:0] best_lo_reg;
  reg [           ROW_BITS-1:0] best_hi_reg;
  reg [         SPARE_ROWS-1:0] best_row_en_reg;
  reg [SPARE_ROWS*ROW_BITS-1:0] best_row_reg;
  reg [           SPARE_IO-1:0] best_col_en_reg;
  reg [  SPARE_IO*IO_IDX_W-1:0] best_col_reg;

  reg [           SPARE_IO-1:0] e5_col_en;
  reg [  SPARE_IO*IO_IDX_W-1:0] e5_col;
  reg                           e5_better;

  always @(*) begin : eval_best
    integer k;
    reg [CNT_W-1:0] taken;
    reg [IO_IDX_W-1:0] y_low;
    reg [IO_IDX_W-1:0] y_high;

    if (e4_ycount_reg == 2'd2 && e4_y1_reg < e4_y0_reg) begin
      y_low  = e4_y1_reg;
      y_high = e4_y0_reg;
    end else begin
      y_low  = e4_y0_reg;
      y_high = e4_y1_reg;
    end

    taken     = 2'd0;
    e5_col_en = {SPARE_IO{1'b0}};
    e5_col    = {(SPARE_IO * IO_IDX_W) {1'b0}};
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      if (good[k] && taken < e4_ycount_reg) begin
        e5_col_en[k]                 = 1'b1;
        e5_col[k*IO_IDX_W+:IO_IDX_W] = (taken == 2'd0) ? y_low : y_high;
        taken                        = taken + 2'd1;
      end
    end

    // fewest rows first, then the sorted rows in lexicographic order
    e5_better = e4_valid_reg & e4_ok_reg &
                (~best_valid_reg | (e4_size_reg < best_size_reg) |
                 ((e4_size_reg == best_size_reg) &
                  ((e4_lo_reg < best_lo_reg) |
                   ((e4_lo_reg == best_lo_reg) & (e4_hi_reg < best_hi_reg)))));
  end

  always @(posedge clk) begin
    if (!rst_n || start) begin
      best_valid_reg <= 1'b0;
    end else if (e5_better) begin
      best_valid_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (e5_better) begin
      best_size_reg   <= e4_size_reg;
      best_lo_reg     <= e4_lo_reg;
      best_hi_reg     <= e4_hi_reg;
      best_row_en_reg <= e4_row_en_reg;
      best_row_reg    <= e4_row_reg;
      best_col_en_reg <= e5_col_en;
      best_col_reg    <= e5_col;
    end
  end

  // ==========================================================================
  // Completion
  // ==========================================================================
  wire drained;

  assign drained = ~enum_active_reg & ~e1_valid_reg & ~e2_valid_reg & ~e3_valid_reg &
                   ~e4_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || stop) begin
      running_reg <= 1'b0;
    end else if (start) begin
      running_reg <= 1'b1;
    end else if (drained) begin
      running_reg <= 1'b0;
    end
  end

  // done is not gated by stop. The slice reads it only in its search state
  // after every stop condition has been checked, and the gate would put the
  // table's change path in front of the result registers.
  assign done       = running_reg & ~start & drained;
  assign found      = best_valid_reg;
  assign new_row_en = best_valid_reg ? best_row_en_reg : {SPARE_ROWS{1'b0}};
  assign new_row    = best_row_reg;
  assign new_col_en = best_valid_reg ? best_col_en_reg : {SPARE_IO{1'b0}};
  assign new_col    = best_col_reg;

endmodule
