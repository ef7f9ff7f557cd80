// ============================================================================
// smb_count_sat.vh : saturating population counts inside a module
// ============================================================================
// Included inside a module body that defines CNT_W (2) and CELLS (16 at most).

  // population count of up to 16 bits saturated at 3, as a tree of
  // thermometer flags (three or more, two or more, one or more) per node
  function automatic [CNT_W-1:0] count_sat;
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
      count_sat = {level[1], (level[0] & ~level[1]) | level[2]};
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
