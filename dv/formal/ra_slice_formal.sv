// ============================================================================
// ra_slice_formal.sv : formal properties of the RA slice
// ============================================================================

module ra_slice_formal #(
    parameter CELLS      = 10,
    parameter IO_IDX_W   = 7,
    parameter SPARE_ROWS = 2,
    parameter SPARE_IO   = 2
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire [                    1:0] state,
    input wire                           unrep,
    input wire [              CELLS-1:0] tab_valid,
    input wire [         SPARE_ROWS-1:0] cr_valid,
    input wire [           SPARE_IO-1:0] cc_valid,
    input wire                           s1_valid,
    input wire                           s1_cells,
    input wire                           s1_used,
    input wire [                    1:0] s1_count,
    input wire [           IO_IDX_W-1:0] s1_io_lo,
    input wire [           IO_IDX_W-1:0] s1_io_hi,
    input wire [           SPARE_IO-1:0] used_col,
    input wire [           SPARE_IO-1:0] bad_col,
    input wire [           SPARE_IO-1:0] good,
    input wire [                    1:0] good_count,
    input wire [SPARE_ROWS*SPARE_IO-1:0] set_valid,
    input wire                           running,
    input wire                           enum_active,
    input wire                           e1_valid,
    input wire                           e2_valid,
    input wire                           e3_valid,
    input wire                           e4_valid,
    input wire                           best_valid,
    input wire [         SPARE_ROWS-1:0] best_row_en,
    input wire [           SPARE_IO-1:0] best_col_en,
    input wire                           final_done,
    input wire                           final_found,
    input wire [         SPARE_ROWS-1:0] final_row_en,
    input wire [           SPARE_IO-1:0] final_col_en
);

  localparam [1:0] ST_SETTLE = 2'd1;
  localparam [1:0] ST_SEARCH = 2'd2;

  wire lines = (|tab_valid) | (|cr_valid) | (|cc_valid);

  reg [1:0] good_bits;

  always @(*) begin : good_sum
    integer k;
    good_bits = 2'd0;
    for (k = 0; k < SPARE_IO; k = k + 1) begin
      good_bits = good_bits + {1'b0, good[k]};
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Search result
  // ==========================================================================
  // The h_ assertions carry the induction. A slice settles or searches only
  // with table cells, committed lines, the unrepairable flag or a main-pass
  // fail in stage 1, and the cells and committed lines never all go before a
  // clear, so every candidate the search evaluates places a row or a column.
  always @(*) begin
    if (!init_reg) begin
      h_state_range : assert (state != 2'd3);
      h_settle_work : assert (state != ST_SETTLE || lines || unrep ||
                              (s1_valid && (s1_cells || s1_used)));
      h_search_running : assert (state != ST_SEARCH || running);
      h_running_search : assert (!running || (state == ST_SEARCH && lines));
      h_pipe_running : assert (!(enum_active || e1_valid || e2_valid || e3_valid || e4_valid) ||
                               running);
      h_good : assert (good == (~used_col & ~bad_col) && good_count == good_bits);
      h_best_lines : assert (!best_valid || (|best_row_en) || (|best_col_en));
      a_search_found_lines : assert (!(state == ST_SEARCH && final_done && final_found) ||
                                     (|final_row_en) || (|final_col_en));
    end
  end

  // ==========================================================================
  // Stage 1 encoding
  // ==========================================================================
  // A read with exactly two failing I/Os names two different ones. The table
  // relies on it when it inserts both cells (ra_slice_table.sby).
  always @(*) begin
    if (!init_reg) begin
      a_two_io_apart : assert (s1_count != 2'd2 || s1_io_lo != s1_io_hi);
    end
  end

  // ==========================================================================
  // Spare row I/O sets
  // ==========================================================================
  // Entry 1 of S(k) is filled only after entry 0. The coverage waiver of the
  // high I/O select in the empty-set update of smb_ra_slice.v rests on this.
  reg set_order;

  always @(*) begin : set_fill
    integer k;
    set_order = 1'b1;
    for (k = 0; k < SPARE_ROWS; k = k + 1) begin
      if (set_valid[k*SPARE_IO+1] && !set_valid[k*SPARE_IO]) begin
        set_order = 1'b0;
      end
    end
  end

  always @(*) begin
    if (!init_reg) begin
      a_set_filled_in_order : assert (set_order);
    end
  end

endmodule

bind smb_ra_slice ra_slice_formal #(
    .CELLS     (CELLS),
    .IO_IDX_W  (IO_IDX_W),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_IO  (SPARE_IO)
) u_ra_slice_formal (
    .clk         (clk),
    .rst_n       (rst_n),
    .state       (state_reg),
    .unrep       (unrep_reg),
    .tab_valid   (tab_valid),
    .cr_valid    (cr_valid),
    .cc_valid    (cc_valid),
    .s1_valid    (s1_valid_reg),
    .s1_cells    (s1_cells_reg),
    .s1_used     (s1_used_reg),
    .s1_count    (s1_count_reg),
    .s1_io_lo    (s1_io_lo_reg),
    .s1_io_hi    (s1_io_hi_reg),
    .used_col    (used_col_reg),
    .bad_col     (bad_col_reg),
    .good        (good_reg),
    .good_count  (good_count_reg),
    .set_valid   (set_valid_reg),
    .running     (u_final.running_reg),
    .enum_active (u_final.enum_active_reg),
    .e1_valid    (u_final.e1_valid_reg),
    .e2_valid    (u_final.e2_valid_reg),
    .e3_valid    (u_final.e3_valid_reg),
    .e4_valid    (u_final.e4_valid_reg),
    .best_valid  (u_final.best_valid_reg),
    .best_row_en (u_final.best_row_en_reg),
    .best_col_en (u_final.best_col_en_reg),
    .final_done  (final_done),
    .final_found (final_found),
    .final_row_en(final_row_en),
    .final_col_en(final_col_en)
);
