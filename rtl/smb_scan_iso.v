// ============================================================================
// smb_scan_iso.v : scan isolation of a writable collar
// ============================================================================
`include "smb_defs.vh"

module smb_scan_iso #(
    parameter DATA_W = 72
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              test_sel,
    input  wire              scan_mode,
    input  wire [       1:0] scan_iso_mode,
    // functional write at the collar inputs
    input  wire              func_wr,
    input  wire [DATA_W-1:0] func_wmask,
    input  wire [DATA_W-1:0] func_wdata,
    // macro input register
    input  wire              reg_func_rd,
    input  wire [DATA_W-1:0] reg_wdata,
    // read data
    input  wire [DATA_W-1:0] mem_rdata,
    output wire [DATA_W-1:0] func_rdata
);

  // ==========================================================================
  // Fake word
  // ==========================================================================
  // A functional write and read loaded together return the new fake word,
  // because the word has no address to hold the old value apart.
  reg  [DATA_W-1:0] fake_word_reg;
  reg  [DATA_W-1:0] fake_rdata_reg;

  wire              fake_write = scan_mode & ~test_sel & func_wr;
  wire              fake_read = scan_mode & reg_func_rd;

  always @(posedge clk) begin
    if (!rst_n) begin
      fake_word_reg <= {DATA_W{1'b0}};
    end else if (fake_write) begin
      fake_word_reg <= (fake_word_reg & ~func_wmask) | (func_wdata & func_wmask);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fake_rdata_reg <= {DATA_W{1'b0}};
    end else if (fake_read) begin
      fake_rdata_reg <= fake_word_reg;
    end
  end

  // ==========================================================================
  // Read data select
  // ==========================================================================
  reg [DATA_W-1:0] rdata_select;

  always @(*) begin
    if (!scan_mode) begin
      rdata_select = mem_rdata;
    end else begin
      case (scan_iso_mode)
        `SMB_ISO_TRANSPARENT: rdata_select = reg_wdata;
        `SMB_ISO_FAKE_WORD:   rdata_select = fake_rdata_reg;
        default:              rdata_select = {DATA_W{1'b0}};
      endcase
    end
  end

  assign func_rdata = rdata_select;

endmodule
