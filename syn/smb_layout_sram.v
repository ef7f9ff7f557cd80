// ============================================================================
// smb_layout_sram.v : fakeram7 macros under one SRAM collar
// ============================================================================
module smb_layout_sram #(
    parameter ADDR_W     = 7,
    parameter COL_BITS   = 3,
    parameter SPARE_ROWS = 2,
    parameter MACRO_W    = 34
) (
    input  wire               clk,
    input  wire               ce,
    input  wire               we,
    input  wire               spare,
    input  wire [ ADDR_W-1:0] addr,
    input  wire [MACRO_W-1:0] wdata,
    output wire [MACRO_W-1:0] rdata
);

  localparam RAM_W      = 34;
  localparam RAM_ADDR_W = 8;
  localparam RAMS       = (MACRO_W + RAM_W - 1) / RAM_W;
  localparam PADDED_W   = RAMS * RAM_W;

  // ==========================================================================
  // Word address
  // ==========================================================================
  // The spare rows are the macro words above the logical depth, one row of
  // columns after the other. With two spare rows, addr[COL_BITS] picks the
  // row, so the offset is simply the low COL_BITS+1 address bits.
  localparam SPARE_ROW_W = (SPARE_ROWS > 1) ? 1 : 0;
  localparam OFFSET_W    = COL_BITS + SPARE_ROW_W;

  localparam [RAM_ADDR_W-1:0] SPARE_BASE = 1 << ADDR_W;

  wire [RAM_ADDR_W-1:0] main_word;
  wire [RAM_ADDR_W-1:0] spare_word;
  wire [RAM_ADDR_W-1:0] ram_addr;

  assign main_word  = {{(RAM_ADDR_W - ADDR_W) {1'b0}}, addr};
  assign spare_word = SPARE_BASE | {{(RAM_ADDR_W - OFFSET_W) {1'b0}}, addr[OFFSET_W-1:0]};
  assign ram_addr   = spare ? spare_word : main_word;

  // ==========================================================================
  // Macros
  // ==========================================================================
  // Bits above MACRO_W of the last macro are written low and never read.
  wire [PADDED_W-1:0] padded_wdata;
  wire [PADDED_W-1:0] padded_rdata;

  generate
    if (PADDED_W > MACRO_W) begin : g_pad
      assign padded_wdata = {{(PADDED_W - MACRO_W) {1'b0}}, wdata};
    end else begin : g_exact
      assign padded_wdata = wdata;
    end
  endgenerate

  genvar ram;
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      fakeram7_256x34 u_ram (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(ram_addr),
          .wd_in  (padded_wdata[ram*RAM_W+:RAM_W]),
          .rd_out (padded_rdata[ram*RAM_W+:RAM_W])
      );
    end
  endgenerate

  assign rdata = padded_rdata[MACRO_W-1:0];

endmodule
