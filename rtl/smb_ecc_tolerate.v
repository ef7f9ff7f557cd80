// ============================================================================
// smb_ecc_tolerate.v : tolerated-cell table of an SRAM collar
// ============================================================================
`include "smb_defs.vh"

module smb_ecc_tolerate #(
    parameter ADDR_W = 13,
    parameter WORDS  = 1
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                ra_clear,
    // stage 1 : read whose data is at the macro pins
    input  wire [                  ADDR_W-1:0] lookup_addr,
    // stage 2 : failing bits of the read before it
    input  wire                                enable,
    input  wire [                  ADDR_W-1:0] addr,
    input  wire [   WORDS*`SMB_ECC_WORD_W-1:0] failing,
    input  wire [   WORDS*`SMB_ECC_WORD_W-1:0] rest,
    input  wire [WORDS*`SMB_ECC_BIT_IDX_W-1:0] index,
    output reg  [   WORDS*`SMB_ECC_WORD_W-1:0] residual,
    output wire [    `SMB_ECC_TOL_COUNT_W-1:0] count
);

  localparam WORD_W = `SMB_ECC_WORD_W;
  localparam IDX_W = `SMB_ECC_BIT_IDX_W;
  localparam ENTRIES = `SMB_ECC_TOL_ENTRIES;
  localparam COUNT_W = `SMB_ECC_TOL_COUNT_W;
  localparam WORD_IDX_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  // ==========================================================================
  // Table
  // ==========================================================================
  // Entries fill from index 0 and are only ever emptied all at once, so the
  // count alone marks the valid ones.
  reg  [           COUNT_W-1:0] count_reg;
  reg  [    ENTRIES*ADDR_W-1:0] entry_addr_reg;
  reg  [ENTRIES*WORD_IDX_W-1:0] entry_word_reg;
  reg  [     ENTRIES*IDX_W-1:0] entry_bit_reg;

  reg  [           COUNT_W-1:0] count_next;
  reg  [    ENTRIES*ADDR_W-1:0] entry_addr_next;
  reg  [ENTRIES*WORD_IDX_W-1:0] entry_word_next;
  reg  [     ENTRIES*IDX_W-1:0] entry_bit_next;

  // ==========================================================================
  // Stage 1 : lookup by address
  // ==========================================================================
  // The entries that stage 2 adds in the same cycle are matched as well, so
  // a read sees every entry added by the read one cycle ahead of it. An entry
  // is only added where none matched, so one entry at most matches a read's
  // code word, and the bit index of the hit is registered in place of a mask.
  reg  [             WORDS-1:0] hit_reg;
  reg  [       WORDS*IDX_W-1:0] hit_bit_reg;
  reg  [             WORDS-1:0] hit_next;
  reg  [       WORDS*IDX_W-1:0] hit_bit_next;
  reg  [             WORDS-1:0] add;

  wire                          same_addr = (addr == lookup_addr);

  always @(*) begin : lookup
    integer w;
    integer k;
    for (w = 0; w < WORDS; w = w + 1) begin
      hit_next[w] = add[w] & same_addr;
      hit_bit_next[w*IDX_W+:IDX_W] = add[w] & same_addr ? index[w*IDX_W+:IDX_W] : {IDX_W{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (!ra_clear && (k[COUNT_W-1:0] < count_reg) &&
            (entry_addr_reg[k*ADDR_W+:ADDR_W] == lookup_addr) &&
            (entry_word_reg[k*WORD_IDX_W+:WORD_IDX_W] == w[WORD_IDX_W-1:0])) begin
          hit_next[w] = 1'b1;
          hit_bit_next[w*IDX_W+:IDX_W] = hit_bit_next[w*IDX_W+:IDX_W] |
              entry_bit_reg[k*IDX_W+:IDX_W];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg <= {WORDS{1'b0}};
    end else begin
      hit_reg <= hit_next;
    end
  end

  always @(posedge clk) begin
    hit_bit_reg <= hit_bit_next;
  end

  // ==========================================================================
  // Stage 2 : removal and new entries
  // ==========================================================================
  // Code word 0 is taken first, so it gets the last free entry.
  always @(*) begin : apply
    integer w;
    reg [COUNT_W-1:0] fill;
    reg [WORD_W-1:0] bits;
    reg [WORD_W-1:0] hit_mask;
    fill = count_reg;
    for (w = 0; w < WORDS; w = w + 1) begin
      bits     = failing[w*WORD_W+:WORD_W];
      hit_mask = {{(WORD_W - 1) {1'b0}}, 1'b1} << hit_bit_reg[w*IDX_W+:IDX_W];
      add[w]   = enable & ~hit_reg[w] & (|bits) & (fill < ENTRIES);
      fill     = fill + {{(COUNT_W - 1) {1'b0}}, add[w]};
      if (enable && hit_reg[w]) begin
        residual[w*WORD_W+:WORD_W] = bits & ~hit_mask;
      end else if (add[w]) begin
        residual[w*WORD_W+:WORD_W] = rest[w*WORD_W+:WORD_W];
      end else begin
        residual[w*WORD_W+:WORD_W] = bits;
      end
    end
  end

  // A clear drops the entries held so far and keeps those added with it.
  always @(*) begin : table_update
    integer w;
    integer k;
    reg [COUNT_W-1:0] fill;
    fill            = ra_clear ? {COUNT_W{1'b0}} : count_reg;
    entry_addr_next = entry_addr_reg;
    entry_word_next = entry_word_reg;
    entry_bit_next  = entry_bit_reg;
    for (w = 0; w < WORDS; w = w + 1) begin
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (add[w] && (fill == k[COUNT_W-1:0])) begin
          entry_addr_next[k*ADDR_W+:ADDR_W]         = addr;
          entry_word_next[k*WORD_IDX_W+:WORD_IDX_W] = w[WORD_IDX_W-1:0];
          entry_bit_next[k*IDX_W+:IDX_W]            = index[w*IDX_W+:IDX_W];
        end
      end
      fill = fill + {{(COUNT_W - 1) {1'b0}}, add[w]};
    end
    count_next = fill;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

  always @(posedge clk) begin
    entry_addr_reg <= entry_addr_next;
    entry_word_reg <= entry_word_next;
    entry_bit_reg  <= entry_bit_next;
  end

  assign count = count_reg;

endmodule
