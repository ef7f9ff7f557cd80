// ============================================================================
// ra_slice_table_formal.sv : formal properties of the RA table pair matrices
// ============================================================================

module ra_slice_table_formal #(
    parameter CELLS    = 10,
    parameter ROW_BITS = 10,
    parameter IO_IDX_W = 7
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      cell_two,
    input wire [      IO_IDX_W-1:0] cell_io_lo,
    input wire [      IO_IDX_W-1:0] cell_io_hi,
    input wire [         CELLS-1:0] tab_valid,
    input wire [CELLS*ROW_BITS-1:0] tab_row,
    input wire [CELLS*IO_IDX_W-1:0] tab_io,
    input wire [   CELLS*CELLS-1:0] row_same,
    input wire [   CELLS*CELLS-1:0] io_same
);

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The slice proves that a read with two failing I/Os names two different
  // ones (a_two_io_apart in ra_slice.sby).
  reg init_reg = 1'b1;

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) begin
      assume (!rst_n);
    end
    assume (!cell_two || cell_io_lo != cell_io_hi);
  end

  // ==========================================================================
  // Pair matrices
  // ==========================================================================
  // For every pair of valid slots the matrices must equal a compare of the
  // two stored entries.
  reg pairs_broken;

  always @(*) begin : pair_check
    integer s;
    integer t;
    reg row_match;
    reg io_match;

    pairs_broken = 1'b0;
    for (s = 0; s < CELLS; s = s + 1) begin
      for (t = 0; t < CELLS; t = t + 1) begin
        row_match = tab_row[s*ROW_BITS+:ROW_BITS] == tab_row[t*ROW_BITS+:ROW_BITS];
        io_match  = tab_io[s*IO_IDX_W+:IO_IDX_W] == tab_io[t*IO_IDX_W+:IO_IDX_W];
        if (tab_valid[s] && tab_valid[t] &&
            (row_same[s*CELLS+t] != row_match || io_same[s*CELLS+t] != io_match)) begin
          pairs_broken = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    if (!init_reg) begin
      a_pairs_match : assert (!pairs_broken);
    end
  end

endmodule

bind smb_ra_table ra_slice_table_formal #(
    .CELLS   (CELLS),
    .ROW_BITS(ROW_BITS),
    .IO_IDX_W(IO_IDX_W)
) u_ra_slice_table_formal (
    .clk       (clk),
    .rst_n     (rst_n),
    .cell_two  (cell_two),
    .cell_io_lo(cell_io_lo),
    .cell_io_hi(cell_io_hi),
    .tab_valid (tab_valid),
    .tab_row   (tab_row),
    .tab_io    (tab_io),
    .row_same  (row_same),
    .io_same   (io_same)
);
