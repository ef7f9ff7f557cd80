// ============================================================================
// smb_lane_select.v : controller lane select and data expansion
// ============================================================================
`include "smb_defs.vh"

module smb_lane_select #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter ADDR_W   = 13,
    parameter WIDTH    = 74
) (
    input  wire [         `SMB_CTRL_W-1:0] ctrl_sel,
    // lane buses of the controllers
    input  wire [            NUM_CTRL-1:0] s_lane_valid,
    input  wire [            NUM_CTRL-1:0] s_lane_we,
    input  wire [            NUM_CTRL-1:0] s_lane_spare,
    input  wire [     NUM_CTRL*ADDR_W-1:0] s_lane_addr,
    input  wire [            NUM_CTRL-1:0] s_lane_lfsr_sel,
    input  wire [            NUM_CTRL-1:0] s_lane_x_even,
    input  wire [            NUM_CTRL-1:0] s_lane_x_odd,
    input  wire [NUM_CTRL*`SMB_LFSR_W-1:0] s_lane_lfsr,
    input  wire [            NUM_CTRL-1:0] s_lane_tp,
    input  wire [            NUM_CTRL-1:0] s_lane_sig_load,
    input  wire [            NUM_CTRL-1:0] s_lane_sig_check,
    // selected operation
    output wire                            lane_valid,
    output wire                            lane_we,
    output wire                            lane_spare,
    output wire [              ADDR_W-1:0] lane_addr,
    output wire [               WIDTH-1:0] lane_data,
    output wire                            lane_tp,
    output wire                            lane_sig_load,
    output wire                            lane_sig_check
);

  // ==========================================================================
  // Controller slot
  // ==========================================================================
  // A group names only a built controller, so the select keeps just the
  // bits that address one.
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  wire [     SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];

  // ==========================================================================
  // Select
  // ==========================================================================
  wire                   lane_lfsr_sel;
  wire                   lane_x_even;
  wire                   lane_x_odd;
  wire [`SMB_LFSR_W-1:0] lane_lfsr;

  assign lane_valid     = s_lane_valid[slot];
  assign lane_we        = s_lane_we[slot];
  assign lane_spare     = s_lane_spare[slot];
  assign lane_addr      = s_lane_addr[slot*ADDR_W+:ADDR_W];
  assign lane_lfsr_sel  = s_lane_lfsr_sel[slot];
  assign lane_x_even    = s_lane_x_even[slot];
  assign lane_x_odd     = s_lane_x_odd[slot];
  assign lane_lfsr      = s_lane_lfsr[slot*`SMB_LFSR_W+:`SMB_LFSR_W];

  assign lane_tp        = s_lane_tp[slot];
  assign lane_sig_load  = s_lane_sig_load[slot];
  assign lane_sig_check = s_lane_sig_check[slot];

  // ==========================================================================
  // Expand
  // ==========================================================================
  smb_data_expand #(
      .WIDTH(WIDTH)
  ) u_expand (
      .lfsr_sel(lane_lfsr_sel),
      .x_even  (lane_x_even),
      .x_odd   (lane_x_odd),
      .lfsr    (lane_lfsr),
      .data    (lane_data)
  );

endmodule
