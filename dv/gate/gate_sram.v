// ============================================================================
// gate_sram.v : single-port SRAM macro model with repair
// ============================================================================
module gate_sram #(
    parameter DATA_W     = 72,
    parameter SPARE_IO   = 2,
    parameter ADDR_W     = 13,
    parameter ROW_BITS   = 10,
    parameter COL_BITS   = 3,
    parameter SPARE_ROWS = 2,
    parameter IO_IDX_W   = 7
) (
    input  wire                           clk,
    input  wire                           ce,
    input  wire                           we,
    input  wire [    DATA_W+SPARE_IO-1:0] wmask,
    input  wire [             ADDR_W-1:0] addr,
    input  wire [    DATA_W+SPARE_IO-1:0] wdata,
    input  wire                           spare,
    output reg  [    DATA_W+SPARE_IO-1:0] rdata,
    input  wire [         SPARE_ROWS-1:0] rep_row_en,
    input  wire [SPARE_ROWS*ROW_BITS-1:0] rep_row,
    input  wire [           SPARE_IO-1:0] rep_col_en,
    input  wire [  SPARE_IO*IO_IDX_W-1:0] rep_col,
    // stuck-at cell of the main array, addressed by word and pin bit
    input  wire                           fault_enable,
    input  wire [             ADDR_W-1:0] fault_addr,
    input  wire [                    7:0] fault_bit,
    input  wire                           fault_value
);

  localparam MACRO_W     = DATA_W + SPARE_IO;
  localparam WORDS       = 1 << ADDR_W;
  localparam COLUMNS     = 1 << COL_BITS;
  localparam SPARE_WORDS = SPARE_ROWS * COLUMNS;

  // Bits DATA_W and up of every word are the spare I/O columns.
  reg [MACRO_W-1:0] main_array [0:WORDS-1];
  reg [MACRO_W-1:0] spare_array[0:SPARE_WORDS-1];

  // ==========================================================================
  // Pin sampling
  // ==========================================================================
  // The netlist has no delays, so its outputs change in the same time step
  // as the clock edge. The pins are taken half a cycle early to keep the
  // model out of that race.
  reg                           ce_pin;
  reg                           we_pin;
  reg [            MACRO_W-1:0] wmask_pin;
  reg [             ADDR_W-1:0] addr_pin;
  reg [            MACRO_W-1:0] wdata_pin;
  reg                           spare_pin;
  reg [         SPARE_ROWS-1:0] rep_row_en_pin;
  reg [SPARE_ROWS*ROW_BITS-1:0] rep_row_pin;
  reg [           SPARE_IO-1:0] rep_col_en_pin;
  reg [  SPARE_IO*IO_IDX_W-1:0] rep_col_pin;

  always @(negedge clk) begin
    ce_pin         <= ce;
    we_pin         <= we;
    wmask_pin      <= wmask;
    addr_pin       <= addr;
    wdata_pin      <= wdata;
    spare_pin      <= spare;
    rep_row_en_pin <= rep_row_en;
    rep_row_pin    <= rep_row;
    rep_col_en_pin <= rep_col_en;
    rep_col_pin    <= rep_col;
  end

  // ==========================================================================
  // Access
  // ==========================================================================
  reg                    in_spare;
  reg     [  ADDR_W-1:0] row;
  reg     [COL_BITS-1:0] column;
  integer                spare_index;
  integer                entry;
  integer                bit_index;
  integer                io;
  reg     [ MACRO_W-1:0] stored;
  reg     [ MACRO_W-1:0] pin_word;

  always @(posedge clk) begin
    if (ce_pin === 1'b1) begin

      // word select, spare access first, then row repair
      row         = addr_pin >> COL_BITS;
      column      = addr_pin[COL_BITS-1:0];
      in_spare    = 1'b0;
      spare_index = 0;
      if (spare_pin === 1'b1) begin
        in_spare    = 1'b1;
        spare_index = (SPARE_ROWS > 1) ? addr_pin[COL_BITS] * COLUMNS + column : column;
      end else begin
        for (entry = SPARE_ROWS - 1; entry >= 0; entry = entry - 1) begin
          if (rep_row_en_pin[entry] === 1'b1 &&
              rep_row_pin[entry*ROW_BITS+:ROW_BITS] == row[ROW_BITS-1:0]) begin
            in_spare    = 1'b1;
            spare_index = entry * COLUMNS + column;
          end
        end
      end

      if (in_spare) begin
        stored = spare_array[spare_index];
      end else begin
        stored = main_array[addr_pin];
        if (fault_enable === 1'b1 && addr_pin == fault_addr) begin
          stored[fault_bit] = fault_value;
        end
      end

      // write, with repaired I/Os stored in their spare columns
      if (we_pin === 1'b1) begin
        for (bit_index = 0; bit_index < MACRO_W; bit_index = bit_index + 1) begin
          if (wmask_pin[bit_index] !== 1'b0) begin
            stored[bit_index] = wmask_pin[bit_index] ? wdata_pin[bit_index] : 1'bx;
          end
        end
        for (entry = 0; entry < SPARE_IO; entry = entry + 1) begin
          io = rep_col_pin[entry*IO_IDX_W+:IO_IDX_W];
          if (rep_col_en_pin[entry] === 1'b1 && wmask_pin[io] === 1'b1) begin
            stored[DATA_W+entry] = wdata_pin[io];
          end
        end
        if (in_spare) begin
          spare_array[spare_index] = stored;
        end else begin
          main_array[addr_pin] = stored;
        end

        // read, with repaired I/Os taken from their spare columns
      end else if (we_pin === 1'b0) begin
        pin_word = stored;
        for (entry = 0; entry < SPARE_IO; entry = entry + 1) begin
          io = rep_col_pin[entry*IO_IDX_W+:IO_IDX_W];
          if (rep_col_en_pin[entry] === 1'b1) begin
            pin_word[io] = stored[DATA_W+entry];
          end
        end
        rdata <= pin_word;

      end else begin
        rdata <= {MACRO_W{1'bx}};
      end
    end else if (ce_pin !== 1'b0) begin
      rdata <= {MACRO_W{1'bx}};
    end
  end

endmodule
