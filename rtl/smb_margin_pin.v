// ============================================================================
// smb_margin_pin.v : margin pin register, ownership and gap of a collar
// ============================================================================
`include "smb_defs.vh"

module smb_margin_pin #(
    parameter NUM_CTRL = `SMB_NUM_CTRL
) (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              test_sel,
    // A group names only a built controller, so the select reads just the
    // bits that address one.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `SMB_CTRL_W-1:0] ctrl_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    // margin markers of the lane buses
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_set,
    input  wire [              NUM_CTRL-1:0] s_lane_mgn_exit,
    input  wire [NUM_CTRL*`SMB_MARGIN_W-1:0] s_lane_mgn_value,
    input  wire [        `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    // functional margin and the operation the macro input register loads
    input  wire [         `SMB_MARGIN_W-1:0] s_func_margin,
    input  wire                              op_next,
    // margin pins
    output wire [         `SMB_MARGIN_W-1:0] m_mem_margin,
    output wire                              mgn_busy
);

  localparam MW = `SMB_MARGIN_W;
  localparam GW = `SMB_MGN_GAP_W;
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;
  localparam [GW-1:0] COUNT_MAX = {GW{1'b1}};

  // ==========================================================================
  // Lane select
  // ==========================================================================
  wire [SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];
  wire              lane_set = s_lane_mgn_set[slot];
  wire              lane_exit = s_lane_mgn_exit[slot];
  wire [    MW-1:0] lane_value = s_lane_mgn_value[slot*MW+:MW];

  // ==========================================================================
  // Ownership
  // ==========================================================================
  // own_reg covers the whole time from the first set to the hand-back, and
  // gap_reg the exit gap at its end, where the pins hold the functional
  // value of the exit change.
  reg               own_reg;
  reg               gap_reg;
  reg  [    GW-1:0] count_reg;
  reg  [    MW-1:0] margin_reg;

  wire              driving = own_reg & ~gap_reg;
  wire              set_take = test_sel & lane_set;
  wire              exit_take = test_sel & lane_exit & driving;

  // The collar sees an abort only as test_sel falling. The slot it loads in
  // that cycle is idle, so the pins return in the next cycle.
  wire              abort_back = ~test_sel & driving;
  wire              back = exit_take | abort_back;
  wire              change = set_take | back;

  // idle cycles at the pins since the last change, the change cycle included
  wire [    GW-1:0] idle_next = {{(GW - 1) {1'b0}}, ~op_next};
  wire              count_full = count_reg == COUNT_MAX;
  wire [    GW-1:0] count_step = count_full ? COUNT_MAX : count_reg + idle_next;
  wire [    GW-1:0] count_next = change ? idle_next : count_step;

  wire              gap_next = (back | gap_reg) & own_reg & ~set_take;
  wire              release_now = gap_next & (count_next >= cfg_margin_gap);

  always @(posedge clk) begin
    if (!rst_n) begin
      own_reg   <= 1'b0;
      gap_reg   <= 1'b0;
      count_reg <= {GW{1'b0}};
    end else begin
      own_reg   <= set_take | (own_reg & ~release_now);
      gap_reg   <= gap_next & ~release_now;
      count_reg <= count_next;
    end
  end

  // ==========================================================================
  // Margin pin register
  // ==========================================================================
  // Out of ownership and in reset the register takes the functional input,
  // as every other macro input does.
  reg [MW-1:0] margin_next;

  always @(*) begin
    if (!rst_n) begin
      margin_next = s_func_margin;
    end else if (set_take) begin
      margin_next = lane_value;
    end else if (own_reg & ~back) begin
      margin_next = margin_reg;
    end else begin
      margin_next = s_func_margin;
    end
  end

  always @(posedge clk) begin
    margin_reg <= margin_next;
  end

  assign m_mem_margin = margin_reg;
  assign mgn_busy     = own_reg;

endmodule
