// ============================================================================
// smb_margin_fail.v : sticky step-fail bits of every instance
// ============================================================================
`include "smb_defs.vh"

module smb_margin_fail #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input wire clk,
    input wire rst_n,

    // invoke accepted
    input wire clear,

    // fails in the dynamic fail cycle
    input wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_dyn_fail,
    input wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0] inst_ctrl_sel,

    // step of the failing read, controller c in slot c
    input wire [         NUM_CTRL*`SMB_STEP_W-1:0] tag_a_step,
    input wire [         NUM_CTRL*`SMB_STEP_W-1:0] tag_b_step,
    input wire [         NUM_CTRL*`SMB_STEP_W-1:0] tag_c_step,
    // step of the last signature compare of each ROM
    input wire [`SMB_SLOTS(NUM_D)*`SMB_STEP_W-1:0] sig_step,

    // instance i at 4i+3:4i, bit k for step k
    output wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_MARGIN_STEPS-1:0] step_fail
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI     = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam CW     = `SMB_CTRL_W;
  localparam SW     = `SMB_STEP_W;
  localparam STEPS  = `SMB_MARGIN_STEPS;
  localparam BASE_B = NUM_A;
  localparam BASE_C = NUM_A + NUM_B;
  localparam BASE_D = NUM_A + NUM_B + NUM_C;
  // a group names only a built controller, so its tags are picked by the
  // bits that address one
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;

  localparam [STEPS-1:0] STEP_ONE = 1;

  // ==========================================================================
  // Step of every instance's fail
  // ==========================================================================
  wire [NI*SW-1:0] inst_step;

  genvar i;
  generate
    for (i = 0; i < NUM_A; i = i + 1) begin : g_inst_a
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[i*CW+:SLOT_W];

      assign inst_step[i*SW+:SW] = tag_a_step[ctrl*SW+:SW];
    end

    for (i = 0; i < NUM_B; i = i + 1) begin : g_inst_b
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[(BASE_B+i)*CW+:SLOT_W];

      assign inst_step[(BASE_B+i)*SW+:SW] = tag_b_step[ctrl*SW+:SW];
    end

    for (i = 0; i < NUM_C; i = i + 1) begin : g_inst_c
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[(BASE_C+i)*CW+:SLOT_W];

      assign inst_step[(BASE_C+i)*SW+:SW] = tag_c_step[ctrl*SW+:SW];
    end

    for (i = 0; i < NUM_D; i = i + 1) begin : g_inst_d
      assign inst_step[(BASE_D+i)*SW+:SW] = sig_step[i*SW+:SW];
    end
  endgenerate

  // ==========================================================================
  // Sticky bits
  // ==========================================================================
  reg [NI*STEPS-1:0] fail_now;
  reg [NI*STEPS-1:0] step_fail_reg;

  always @(*) begin : fail_decode
    integer k;
    for (k = 0; k < NI; k = k + 1) begin
      fail_now[k*STEPS+:STEPS] = {STEPS{inst_dyn_fail[k]}} & (STEP_ONE << inst_step[k*SW+:SW]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      step_fail_reg <= {(NI * STEPS) {1'b0}};
    end else begin
      step_fail_reg <= step_fail_reg | fail_now;
    end
  end

  // A bit shows from the cycle of its fail pulse, as INST_FAIL does.
  assign step_fail = step_fail_reg | fail_now;

endmodule
