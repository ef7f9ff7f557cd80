// ============================================================================
// smb_tp_rules.v : transparent program rules of the prediction pass
// ============================================================================
`include "smb_defs.vh"

module smb_tp_rules (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     init,
    input  wire                                     load,
    // instruction at the head of the queue
    input  wire                                     pred,
    input  wire                                     elem,
    input  wire                                     loop,
    input  wire                                     last,
    input  wire                                     taken,
    input  wire [`SMB_UC_NOPS_HI-`SMB_UC_NOPS_LO:0] nops,
    input  wire [  `SMB_UC_OPS_HI-`SMB_UC_OPS_LO:0] ops,
    output wire                                     broken
);

  localparam MO = `SMB_MAX_OPS;
  localparam [MO-1:0] OPS_ALL = {MO{1'b1}};

  // --------------------------------------------------------------------------
  // Word state
  // --------------------------------------------------------------------------
  // Zero while every word holds its own content, one while it holds the
  // content XOR the pattern. It follows the instructions in load order.
  reg state_reg;

  wire [MO-1:0] used = ~({OPS_ALL[MO-2:0], 1'b0} << nops);

  // --------------------------------------------------------------------------
  // Element walk
  // --------------------------------------------------------------------------
  // R1: op 0 is a read. R2: every read expects the state left by the last
  // write before it, or the state at the element start.
  reg elem_ok;
  reg elem_state;

  integer op;

  always @* begin
    elem_ok    = ~ops[`SMB_OP_WRITE_BIT];
    elem_state = state_reg;
    for (op = 0; op < MO; op = op + 1) begin
      if (used[op]) begin
        if (ops[2*op+`SMB_OP_WRITE_BIT]) begin
          elem_state = ops[2*op+`SMB_OP_INVERT_BIT];
        end else if (ops[2*op+`SMB_OP_INVERT_BIT] != elem_state) begin
          elem_ok = 1'b0;
        end
      end
    end
  end

  // R3: the state is back to zero at every LOOP and at END
  assign broken = pred & ((elem & ~elem_ok) | ((loop | last) & state_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= 1'b0;
    end else if (init) begin
      state_reg <= 1'b0;
    end else if (load) begin
      if (elem) begin
        state_reg <= elem_state;
      end else if (loop & taken) begin
        state_reg <= 1'b0;
      end
    end
  end

endmodule
