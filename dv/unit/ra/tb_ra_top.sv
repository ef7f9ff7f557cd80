// ============================================================================
// tb_ra_top.sv : one RA slice of shapes A and B for the unit bench
// ============================================================================
`include "smb_defs.vh"

// Rows sit in 16-bit and I/O indices in 8-bit fields on the ports, so both
// slices share one layout in the bench.
module tb_ra_top (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         a_clear,
    input  wire         a_group_end,
    input  wire         a_abort,
    input  wire [1:0]   a_rep_row_en,
    input  wire [31:0]  a_rep_row,
    input  wire [1:0]   a_rep_col_en,
    input  wire [15:0]  a_rep_col,
    input  wire         a_fail_valid,
    input  wire [191:0] a_fail_vec,
    input  wire         a_fail_pass,
    input  wire [15:0]  a_fail_addr,
    output wire         a_busy,
    output wire [1:0]   a_result_state,
    output wire [1:0]   a_result_row_en,
    output wire [31:0]  a_result_row,
    output wire [1:0]   a_result_col_en,
    output wire [15:0]  a_result_col,
    output wire [1:0]   a_row_bad,
    output wire [1:0]   a_col_bad,
    input  wire         b_clear,
    input  wire         b_group_end,
    input  wire         b_abort,
    input  wire [1:0]   b_rep_row_en,
    input  wire [31:0]  b_rep_row,
    input  wire [1:0]   b_rep_col_en,
    input  wire [15:0]  b_rep_col,
    input  wire         b_fail_valid,
    input  wire [191:0] b_fail_vec,
    input  wire         b_fail_pass,
    input  wire [15:0]  b_fail_addr,
    output wire         b_busy,
    output wire [1:0]   b_result_state,
    output wire [1:0]   b_result_row_en,
    output wire [31:0]  b_result_row,
    output wire [1:0]   b_result_col_en,
    output wire [15:0]  b_result_col,
    output wire [1:0]   b_row_bad,
    output wire [1:0]   b_col_bad
);
    genvar k;

    // shape A
    wire [`SMB_A_SPARE_ROWS*`SMB_A_ROW_BITS-1:0] a_rep_row_bus;
    wire [`SMB_A_SPARE_IO*`SMB_A_IO_IDX_W-1:0]   a_rep_col_bus;
    wire [`SMB_A_SPARE_ROWS*`SMB_A_ROW_BITS-1:0] a_result_row_bus;
    wire [`SMB_A_SPARE_IO*`SMB_A_IO_IDX_W-1:0]   a_result_col_bus;
    wire [`SMB_A_SPARE_ROWS-1:0]                  a_result_row_en_bus;
    wire [`SMB_A_SPARE_ROWS-1:0]                  a_row_bad_bus;

    for (k = 0; k < `SMB_A_SPARE_ROWS; k = k + 1) begin : g_a_row
        assign a_rep_row_bus[k*`SMB_A_ROW_BITS +: `SMB_A_ROW_BITS] = a_rep_row[16*k +: `SMB_A_ROW_BITS];
        assign a_result_row[16*k +: 16] = {{(16-`SMB_A_ROW_BITS){1'b0}}, a_result_row_bus[k*`SMB_A_ROW_BITS +: `SMB_A_ROW_BITS]};
    end
    for (k = `SMB_A_SPARE_ROWS; k < 2; k = k + 1) begin : g_a_row_none
        assign a_result_row[16*k +: 16] = 16'd0;
    end
    for (k = 0; k < `SMB_A_SPARE_IO; k = k + 1) begin : g_a_col
        assign a_rep_col_bus[k*`SMB_A_IO_IDX_W +: `SMB_A_IO_IDX_W] = a_rep_col[8*k +: `SMB_A_IO_IDX_W];
        assign a_result_col[8*k +: 8] = {{(8-`SMB_A_IO_IDX_W){1'b0}}, a_result_col_bus[k*`SMB_A_IO_IDX_W +: `SMB_A_IO_IDX_W]};
    end
    assign a_result_row_en = 2'(a_result_row_en_bus);
    assign a_row_bad       = 2'(a_row_bad_bus);

    smb_ra_slice #(
        .DATA_W     (`SMB_A_DATA_W),
        .SPARE_IO   (`SMB_A_SPARE_IO),
        .SPARE_ROWS (`SMB_A_SPARE_ROWS),
        .ADDR_W     (`SMB_A_ADDR_W),
        .ROW_BITS   (`SMB_A_ROW_BITS),
        .COL_BITS   (`SMB_A_COL_BITS),
        .IO_IDX_W   (`SMB_A_IO_IDX_W),
        .MACRO_W    (`SMB_A_MACRO_W),
        .CELLS      (`SMB_A_RA_CELLS)
    ) u_slice_a (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (a_clear),
        .group_end     (a_group_end),
        .abort         (a_abort),
        .rep_row_en    (a_rep_row_en[`SMB_A_SPARE_ROWS-1:0]),
        .rep_row       (a_rep_row_bus),
        .rep_col_en    (a_rep_col_en),
        .rep_col       (a_rep_col_bus),
        .fail_valid    (a_fail_valid),
        .fail_vec      (a_fail_vec[`SMB_A_MACRO_W-1:0]),
        .fail_pass     (a_fail_pass),
        .fail_addr     (a_fail_addr[`SMB_A_ADDR_W-1:0]),
        .busy          (a_busy),
        .result_state  (a_result_state),
        .result_row_en (a_result_row_en_bus),
        .result_row    (a_result_row_bus),
        .result_col_en (a_result_col_en),
        .result_col    (a_result_col_bus),
        .row_bad       (a_row_bad_bus),
        .col_bad       (a_col_bad)
    );

    // shape B
    wire [`SMB_B_SPARE_ROWS*`SMB_B_ROW_BITS-1:0] b_rep_row_bus;
    wire [`SMB_B_SPARE_IO*`SMB_B_IO_IDX_W-1:0]   b_rep_col_bus;
    wire [`SMB_B_SPARE_ROWS*`SMB_B_ROW_BITS-1:0] b_result_row_bus;
    wire [`SMB_B_SPARE_IO*`SMB_B_IO_IDX_W-1:0]   b_result_col_bus;
    wire [`SMB_B_SPARE_ROWS-1:0]                  b_result_row_en_bus;
    wire [`SMB_B_SPARE_ROWS-1:0]                  b_row_bad_bus;

    for (k = 0; k < `SMB_B_SPARE_ROWS; k = k + 1) begin : g_b_row
        assign b_rep_row_bus[k*`SMB_B_ROW_BITS +: `SMB_B_ROW_BITS] = b_rep_row[16*k +: `SMB_B_ROW_BITS];
        assign b_result_row[16*k +: 16] = {{(16-`SMB_B_ROW_BITS){1'b0}}, b_result_row_bus[k*`SMB_B_ROW_BITS +: `SMB_B_ROW_BITS]};
    end
    for (k = `SMB_B_SPARE_ROWS; k < 2; k = k + 1) begin : g_b_row_none
        assign b_result_row[16*k +: 16] = 16'd0;
    end
    for (k = 0; k < `SMB_B_SPARE_IO; k = k + 1) begin : g_b_col
        assign b_rep_col_bus[k*`SMB_B_IO_IDX_W +: `SMB_B_IO_IDX_W] = b_rep_col[8*k +: `SMB_B_IO_IDX_W];
        assign b_result_col[8*k +: 8] = {{(8-`SMB_B_IO_IDX_W){1'b0}}, b_result_col_bus[k*`SMB_B_IO_IDX_W +: `SMB_B_IO_IDX_W]};
    end
    assign b_result_row_en = 2'(b_result_row_en_bus);
    assign b_row_bad       = 2'(b_row_bad_bus);

    smb_ra_slice #(
        .DATA_W     (`SMB_B_DATA_W),
        .SPARE_IO   (`SMB_B_SPARE_IO),
        .SPARE_ROWS (`SMB_B_SPARE_ROWS),
        .ADDR_W     (`SMB_B_ADDR_W),
        .ROW_BITS   (`SMB_B_ROW_BITS),
        .COL_BITS   (`SMB_B_COL_BITS),
        .IO_IDX_W   (`SMB_B_IO_IDX_W),
        .MACRO_W    (`SMB_B_MACRO_W),
        .CELLS      (`SMB_B_RA_CELLS)
    ) u_slice_b (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (b_clear),
        .group_end     (b_group_end),
        .abort         (b_abort),
        .rep_row_en    (b_rep_row_en[`SMB_B_SPARE_ROWS-1:0]),
        .rep_row       (b_rep_row_bus),
        .rep_col_en    (b_rep_col_en),
        .rep_col       (b_rep_col_bus),
        .fail_valid    (b_fail_valid),
        .fail_vec      (b_fail_vec[`SMB_B_MACRO_W-1:0]),
        .fail_pass     (b_fail_pass),
        .fail_addr     (b_fail_addr[`SMB_B_ADDR_W-1:0]),
        .busy          (b_busy),
        .result_state  (b_result_state),
        .result_row_en (b_result_row_en_bus),
        .result_row    (b_result_row_bus),
        .result_col_en (b_result_col_en),
        .result_col    (b_result_col_bus),
        .row_bad       (b_row_bad_bus),
        .col_bad       (b_col_bad)
    );

endmodule
