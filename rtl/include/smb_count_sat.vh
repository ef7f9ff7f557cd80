// ============================================================================
// smb_count_sat.vh : saturating population counts inside a module
// ============================================================================
// Included inside a module body that defines CNT_W (2) and CELLS (16 at most).

  // population count of up to 16 bits as the flags {three or more, two or
  // more, one or more}, built as a tree of the same flags per node
  function automatic [2:0] count_flags;
    input [15:0] bits;
    reg [47:0] level;
    reg [2:0] low;
    reg [2:0] high;
    integer l;
    integer i;
    integer n;
    begin
      for (i = 0; i < 16; i = i + 1) begin
        level[3*i+:3] = {2'b00, bits[i]};
      end
      n = 16;
      for (l = 0; l < 4; l = l + 1) begin
        n = n >> 1;
        for (i = 0; i < n; i = i + 1) begin
          low = level[3*2*i+:3];
          high = level[3*(2*i+1)+:3];
          level[3*i+:3] = {
            low[2] | high[2] | (low[1] & high[0]) | (low[0] & high[1]),
            low[1] | high[1] | (low[0] & high[0]),
            low[0] | high[0]
          };
        end
      end
      count_flags = level[2:0];
    end
  endfunction

  // population count of up to 16 bits saturated at 3
  function automatic [CNT_W-1:0] count_sat;
    input [15:0] bits;
    reg [2:0] flags;
    begin
      flags     = count_flags(bits);
      count_sat = {flags[1], (flags[0] & ~flags[1]) | flags[2]};
    end
  endfunction

  function automatic [CNT_W-1:0] count_cells;
    input [CELLS-1:0] bits;
    reg [15:0] padded;
    begin
      padded            = 16'd0;
      padded[CELLS-1:0] = bits;
      count_cells       = count_sat(padded);
    end
  endfunction
