// ============================================================================
// smb_ram_1r1w.v : one-read one-write array on ASAP7 register files
// ============================================================================
module smb_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    parameter DATA_W = 32
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam USE_32X46 = (DEPTH == 32) && (ADDR_W == 5);
  localparam USE_64X64 = (DEPTH == 64) && (ADDR_W == 6);
  localparam MACRO_W   = USE_32X46 ? 46 : 64;
  localparam MACROS    = (DATA_W + MACRO_W - 1) / MACRO_W;
  localparam PADDED_W  = MACROS * MACRO_W;

  generate
    if (USE_32X46 || USE_64X64) begin : g_macro

      // ======================================================================
      // Register file macros
      // ======================================================================
      // The Liberty views launch rdata_out from rclk, so the read is
      // registered in the macro. ren_in is only a synchronous input with
      // setup and hold to rclk, and the views give the output no function
      // after an edge with ren_in low (the platform simulation model drives
      // X). The word of the last enabled read is therefore held here. The
      // views do not define a read and a write of one word at the same edge
      // either. This body assumes the macro returns the old word, as the
      // platform model does with wclk and rclk on one clock.
      wire [PADDED_W-1:0] padded_wr_data;
      wire [PADDED_W-1:0] padded_rd_data;

      assign padded_wr_data = {{(PADDED_W - DATA_W) {1'b0}}, wr_data};

      genvar macro;
      for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_slice
        if (USE_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rdata_out(padded_rd_data[macro*MACRO_W+:MACRO_W]),
              .raddr_in (rd_addr),
              .ren_in   (rd_en),
              .wdata_in (padded_wr_data[macro*MACRO_W+:MACRO_W]),
              .waddr_in (wr_addr),
              .wen_in   (wr_en),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end else begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rdata_out(padded_rd_data[macro*MACRO_W+:MACRO_W]),
              .raddr_in (rd_addr),
              .ren_in   (rd_en),
              .wdata_in (padded_wr_data[macro*MACRO_W+:MACRO_W]),
              .waddr_in (wr_addr),
              .wen_in   (wr_en),
              .wmask_in ({MACRO_W{1'b1}}),
              .rclk     (clk),
              .wclk     (clk)
          );
        end
      end

      // ======================================================================
      // Read hold
      // ======================================================================
      // The module has no reset. rd_fresh_reg is known from the first edge
      // on, and rd_data is undefined until the first read, as in the RTL.
      reg              rd_fresh_reg;
      reg [DATA_W-1:0] rd_hold_reg;

      always @(posedge clk) begin
        rd_fresh_reg <= rd_en;
      end

      always @(posedge clk) begin
        if (rd_fresh_reg) begin
          rd_hold_reg <= padded_rd_data[DATA_W-1:0];
        end
      end

      assign rd_data = rd_fresh_reg ? padded_rd_data[DATA_W-1:0] : rd_hold_reg;

    end else begin : g_flops

      // ======================================================================
      // Flop array
      // ======================================================================
      reg [DATA_W-1:0] mem_array   [0:DEPTH-1];
      reg [DATA_W-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem_array[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem_array[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end
  endgenerate

endmodule
