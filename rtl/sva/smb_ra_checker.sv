// ============================================================================
// smb_ra_checker.sv : bound assertions for the redundancy analysis slice
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_ra_checker #(
    parameter DATA_W     = 72,
    parameter CELLS      = 10,
    parameter ROW_BITS   = 10,
    parameter IO_IDX_W   = 7,
    parameter SPARE_ROWS = 2,
    parameter SPARE_IO   = 2
) (
    input wire                           clk,
    input wire                           rst_n,
    input wire                           clear,
    input wire                           group_end,
    input wire                           group_abort,
    input wire                           busy,
    input wire [                    1:0] res_state,
    input wire [         SPARE_ROWS-1:0] new_row_en,
    input wire [SPARE_ROWS*ROW_BITS-1:0] new_row,
    input wire [           SPARE_IO-1:0] new_col_en,
    input wire [  SPARE_IO*IO_IDX_W-1:0] new_col,
    input wire [         SPARE_ROWS-1:0] row_bad,
    input wire [           SPARE_IO-1:0] col_bad,
    input wire                           fail_valid,
    input wire                           fail_main,
    input wire [           ROW_BITS-1:0] fail_row,
    input wire [             DATA_W-1:0] fail_data,
    input wire [         SPARE_ROWS-1:0] used_row,
    input wire [SPARE_ROWS*ROW_BITS-1:0] used_row_val,
    input wire [           SPARE_IO-1:0] used_col,
    input wire [  SPARE_IO*IO_IDX_W-1:0] used_col_val,
    input wire                           unrep,
    input wire [              CELLS-1:0] tab_valid,
    input wire [     CELLS*ROW_BITS-1:0] tab_row,
    input wire [     CELLS*IO_IDX_W-1:0] tab_io,
    input wire [        CELLS*CELLS-1:0] row_same,
    input wire [        CELLS*CELLS-1:0] io_same,
    input wire [         SPARE_ROWS-1:0] cr_valid,
    input wire [SPARE_ROWS*ROW_BITS-1:0] cr_row,
    input wire [           SPARE_IO-1:0] cc_valid,
    input wire [  SPARE_IO*IO_IDX_W-1:0] cc_io,
    input wire [SPARE_ROWS*SPARE_IO-1:0] set_valid
);

  localparam               COUNT_W   = 8;
  localparam [COUNT_W-1:0] FINAL_MAX = `SMB_RA_FINAL_MAX;

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Final allocation time
  // ==========================================================================
  reg [COUNT_W-1:0] since_end_reg;

  always @(posedge clk) begin
    if (!rst_n || clear || group_end) begin
      since_end_reg <= {COUNT_W{1'b0}};
    end else if (since_end_reg != {COUNT_W{1'b1}}) begin
      since_end_reg <= since_end_reg + 1'b1;
    end
  end

  // since_end_reg counts from 0 in the cycle after group_end
  a_busy_bound :
  assert property (disable iff (!rst_n) busy |-> since_end_reg < FINAL_MAX - 1'b1);

  a_busy_rises_after_end :
  assert property (disable iff (!rst_n) (!busy ##1 busy) |-> $past(group_end));

  a_abort_incomplete :
  assert property (disable iff (!rst_n) (group_abort && !clear) |=>
                   (res_state == `SMB_RA_INCOMPLETE) && !busy && new_row_en == '0 &&
                   new_col_en == '0);

  a_clear_clean :
  assert property (disable iff (!rst_n) clear |=>
                   (res_state == `SMB_RA_CLEAN) && !busy && new_row_en == '0 && new_col_en == '0);

  // ==========================================================================
  // Result
  // ==========================================================================
  // The spares are checked when the result is written, because a later run
  // may find a chosen spare faulty before the next final allocation.
  a_new_row_on_candidate :
  assert property (disable iff (!rst_n) $fell(busy) |-> (new_row_en & (row_bad | used_row)) == '0);

  a_new_col_on_good :
  assert property (disable iff (!rst_n) $fell(busy) |-> (new_col_en & (col_bad | used_col)) == '0);

  a_lines_only_when_repaired :
  assert property (disable iff (!rst_n)
                   (res_state == `SMB_RA_REPAIRED) == ((new_row_en != '0) || (new_col_en != '0)));

  a_result_stable :
  assert property (disable iff (!rst_n) (!busy && !clear && !group_end && !group_abort) |=> $stable(
      res_state
  ) && $stable(
      new_row_en
  ) && $stable(
      new_col_en
  ) && $stable(
      new_row & row_mask(new_row_en)
  ) && $stable(
      new_col & col_mask(new_col_en)
  ));

  function automatic [SPARE_ROWS*ROW_BITS-1:0] row_mask(input [SPARE_ROWS-1:0] en);
    for (int k = 0; k < SPARE_ROWS; k++) begin
      row_mask[k*ROW_BITS+:ROW_BITS] = {ROW_BITS{en[k]}};
    end
  endfunction

  function automatic [SPARE_IO*IO_IDX_W-1:0] col_mask(input [SPARE_IO-1:0] en);
    for (int k = 0; k < SPARE_IO; k++) begin
      col_mask[k*IO_IDX_W+:IO_IDX_W] = {IO_IDX_W{en[k]}};
    end
  endfunction

  // ==========================================================================
  // Fails in used lines
  // ==========================================================================
  logic used_line_hit;
  reg   used_line_seen_reg;

  always_comb begin
    used_line_hit = 1'b0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (used_row[k] && used_row_val[k*ROW_BITS+:ROW_BITS] == fail_row && fail_data != '0) begin
        used_line_hit = 1'b1;
      end
    end
    for (int k = 0; k < SPARE_IO; k++) begin
      for (int i = 0; i < DATA_W; i++) begin
        if (used_col[k] && used_col_val[k*IO_IDX_W+:IO_IDX_W] == i[IO_IDX_W-1:0] && fail_data[i]) begin
          used_line_hit = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      used_line_seen_reg <= 1'b0;
    end else if (fail_valid && fail_main && used_line_hit) begin
      used_line_seen_reg <= 1'b1;
    end
  end

  // unrep rises two cycles after the read unless a clear drops it
  a_used_line_unrep :
  assert property (disable iff (!rst_n) (!clear && fail_valid && fail_main && used_line_hit) ##1 !clear
                   |=> unrep);

  a_used_line_result :
  assert property (disable iff (!rst_n) ($fell(busy) && used_line_seen_reg) |->
                   (res_state == `SMB_RA_UNREPAIRABLE) || (res_state == `SMB_RA_INCOMPLETE));

  // ==========================================================================
  // Fail table
  // ==========================================================================
  // Every cell is held once and never in a committed row or column, and
  // committed lines are distinct.
  logic table_broken;

  always_comb begin
    table_broken = 1'b0;
    for (int s = 0; s < CELLS; s++) begin
      if (tab_valid[s]) begin
        for (int t = s + 1; t < CELLS; t++) begin
          if (tab_valid[t] && tab_row[s*ROW_BITS+:ROW_BITS] == tab_row[t*ROW_BITS+:ROW_BITS] &&
              tab_io[s*IO_IDX_W+:IO_IDX_W] == tab_io[t*IO_IDX_W+:IO_IDX_W]) begin
            table_broken = 1'b1;
          end
        end
        for (int k = 0; k < SPARE_ROWS; k++) begin
          if (cr_valid[k] && cr_row[k*ROW_BITS+:ROW_BITS] == tab_row[s*ROW_BITS+:ROW_BITS]) begin
            table_broken = 1'b1;
          end
        end
        for (int k = 0; k < SPARE_IO; k++) begin
          if (cc_valid[k] && cc_io[k*IO_IDX_W+:IO_IDX_W] == tab_io[s*IO_IDX_W+:IO_IDX_W]) begin
            table_broken = 1'b1;
          end
        end
      end
    end
    for (int k = 0; k < SPARE_ROWS; k++) begin
      for (int j = k + 1; j < SPARE_ROWS; j++) begin
        if (cr_valid[k] && cr_valid[j] &&
            cr_row[k*ROW_BITS+:ROW_BITS] == cr_row[j*ROW_BITS+:ROW_BITS]) begin
          table_broken = 1'b1;
        end
      end
    end
    for (int k = 0; k < SPARE_IO; k++) begin
      for (int j = k + 1; j < SPARE_IO; j++) begin
        if (cc_valid[k] && cc_valid[j] &&
            cc_io[k*IO_IDX_W+:IO_IDX_W] == cc_io[j*IO_IDX_W+:IO_IDX_W]) begin
          table_broken = 1'b1;
        end
      end
    end
  end

  a_table_consistent :
  assert property (disable iff (!rst_n) !unrep |-> !table_broken);

  // The row and I/O matrices are written at insertion, and must equal a
  // compare of the stored entries for every pair of valid slots.
  logic pairs_broken;

  always_comb begin
    logic row_match;
    logic io_match;

    pairs_broken = 1'b0;
    for (int s = 0; s < CELLS; s++) begin
      for (int t = 0; t < CELLS; t++) begin
        row_match = tab_row[s*ROW_BITS+:ROW_BITS] == tab_row[t*ROW_BITS+:ROW_BITS];
        io_match  = tab_io[s*IO_IDX_W+:IO_IDX_W] == tab_io[t*IO_IDX_W+:IO_IDX_W];
        if (tab_valid[s] && tab_valid[t] &&
            (row_same[s*CELLS+t] != row_match || io_same[s*CELLS+t] != io_match)) begin
          pairs_broken = 1'b1;
        end
      end
    end
  end

  a_pairs_match :
  assert property (disable iff (!rst_n) !pairs_broken);

  // An allocation with new lines needs a cell or a committed line behind it.
  a_repair_needs_work :
  assert property (disable iff (!rst_n) ($fell(
      busy
  ) && res_state == `SMB_RA_REPAIRED) |-> (tab_valid != '0) || (cr_valid != '0) ||
      (cc_valid != '0));

  // ==========================================================================
  // Spare row I/O sets
  // ==========================================================================
  // The coverage waiver of the high I/O select in the empty-set update rests
  // on entry 1 of S(k) being filled only after entry 0.
  function automatic logic sets_in_order(input [SPARE_ROWS*SPARE_IO-1:0] valid);
    sets_in_order = 1'b1;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (valid[k*SPARE_IO+1] && !valid[k*SPARE_IO]) sets_in_order = 1'b0;
    end
  endfunction

  a_set_filled_in_order :
  assert property (disable iff (!rst_n) sets_in_order(set_valid));

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_must_repair_row :
  cover property (rst_n && cr_valid != '0);

  c_must_repair_column :
  cover property (rst_n && cc_valid != '0);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_ra_slice smb_ra_checker #(
    .DATA_W    (DATA_W),
    .CELLS     (CELLS),
    .ROW_BITS  (ROW_BITS),
    .IO_IDX_W  (IO_IDX_W),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_IO  (SPARE_IO)
) u_ra_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .group_end   (group_end),
    .group_abort (abort),
    .busy        (busy_reg),
    .res_state   (res_state_reg),
    .new_row_en  (res_row_en_reg),
    .new_row     (res_row_reg),
    .new_col_en  (res_col_en_reg),
    .new_col     (res_col_reg),
    .row_bad     (row_bad),
    .col_bad     (col_bad),
    .fail_valid  (fail_valid),
    .fail_main   (in_main),
    .fail_row    (in_row),
    .fail_data   (in_data),
    .used_row    (used_row_reg),
    .used_row_val(used_row_val_reg),
    .used_col    (used_col_reg),
    .used_col_val(used_col_val_reg),
    .unrep       (unrep_reg),
    .tab_valid   (tab_valid),
    .tab_row     (tab_row),
    .tab_io      (tab_io),
    .row_same    (row_same),
    .io_same     (io_same),
    .cr_valid    (cr_valid),
    .cr_row      (cr_row),
    .cc_valid    (cc_valid),
    .cc_io       (cc_io),
    .set_valid   (set_valid_reg)
);
