// ============================================================================
// smb_rom_misr.v : signature register and compare of one ROM
// ============================================================================
`include "smb_defs.vh"

module smb_rom_misr #(
    parameter NUM_CTRL = `SMB_NUM_CTRL
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // run control
    input  wire                   test_sel,
    input  wire [`SMB_CTRL_W-1:0] ctrl_sel,
    input  wire [   NUM_CTRL-1:0] lanes_end,
    // The port keeps the scheduler's name, which lint reports because abort
    // is also a C library function.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                   abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                   clear_fail,
    // test reads at the collar
    input  wire                   rd_valid,
    input  wire [`SMB_MISR_W-1:0] rd_data,
    input  wire                   step_end,
    input  wire [`SMB_STEP_W-1:0] step,
    input  wire                   sweep,
    // signature registers
    input  wire [`SMB_MISR_W-1:0] exp_sig,
    output wire [`SMB_MISR_W-1:0] sig,
    output wire [`SMB_STEP_W-1:0] sig_step,
    // fails
    output wire                   dyn_fail,
    output wire                   fail_sticky,
    output wire [`SMB_MISR_W-1:0] fail_vec,
    output wire [   NUM_CTRL-1:0] final_busy
);

  localparam MISR_W = `SMB_MISR_W;
  localparam NC = NUM_CTRL;
  localparam SLOT_W = (NC > 1) ? $clog2(NC) : 1;
  localparam [MISR_W-1:0] POLY = `SMB_MISR_POLY;

  // ==========================================================================
  // Step end
  // ==========================================================================
  // In a sweep the signature of a step is parked in diff_reg when its END
  // passes the read stream, and the MISR restarts for the next step, whose
  // first read can follow at once. The compare comes two cycles later, in
  // cycle x + 3 of an END at the pins in cycle x, as at the lanes' end. An
  // abort in between drops it. Two ENDs fewer than three cycles apart would
  // overwrite the parked signature, which only a step without an element
  // (PAUSE and END alone) can do.
  wire                   live = test_sel & ~abort;
  wire                   step_start = sweep & step_end & live;

  reg  [            1:0] pending_reg;
  reg  [`SMB_STEP_W-1:0] pending_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 2'b00;
    end else begin
      pending_reg <= {pending_reg[0], step_start} & {2{live}};
    end
  end

  always @(posedge clk) begin
    if (step_start) begin
      pending_step_reg <= step;
    end
  end

  // ==========================================================================
  // Signature register
  // ==========================================================================
  reg [MISR_W-1:0] misr_reg;

  wire [MISR_W-1:0] misr_step = {misr_reg[MISR_W-2:0], 1'b0} ^
                                ({MISR_W{misr_reg[MISR_W-1]}} & POLY) ^ rd_data;

  // The register stays clear while the instance is out of test, so every
  // group starts from zero. A step end carries no read.
  always @(posedge clk) begin
    if (!rst_n || !test_sel || step_start) begin
      misr_reg <= {MISR_W{1'b0}};
    end else if (rd_valid) begin
      misr_reg <= misr_step;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  // Without a sweep the compare waits for the lanes' end, and an abort in
  // the lanes_end cycle wins, so an aborted group never compares. A group
  // names only a built controller, so the select keeps just the bits that
  // address one.
  wire [     SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];
  wire                   end_compare = ~sweep & lanes_end[slot] & live;
  wire                   step_compare = pending_reg[1] & live;
  wire                   compare = end_compare | step_compare;

  reg  [     MISR_W-1:0] sig_reg;
  reg  [     MISR_W-1:0] diff_reg;
  reg                    dyn_fail_reg;
  reg                    fail_sticky_reg;
  reg  [`SMB_STEP_W-1:0] sig_step_reg;

  wire [     MISR_W-1:0] compared = sweep ? diff_reg : misr_reg;
  wire [     MISR_W-1:0] diff = compared ^ exp_sig;

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_reg         <= {MISR_W{1'b0}};
      sig_step_reg    <= {`SMB_STEP_W{1'b0}};
      dyn_fail_reg    <= 1'b0;
      fail_sticky_reg <= 1'b0;
    end else begin
      if (compare) begin
        sig_reg      <= compared;
        sig_step_reg <= sweep ? pending_step_reg : {`SMB_STEP_W{1'b0}};
      end
      dyn_fail_reg    <= compare & (|diff);
      fail_sticky_reg <= (compare & (|diff)) | (fail_sticky_reg & ~clear_fail);
    end
  end

  // fail_vec is read only with dyn_fail, so it can hold the step's signature
  // until the compare.
  always @(posedge clk) begin
    if (step_start) begin
      diff_reg <= misr_reg;
    end else if (compare) begin
      diff_reg <= diff;
    end
  end

  // ==========================================================================
  // Done wait
  // ==========================================================================
  // The compare takes only the lanes_end cycle, well inside the fixed done
  // delay, so this never holds done back. The step compare of a sweep comes
  // three cycles after the lane's END, inside the same delay.
  wire [NC-1:0] ctrl_onehot = {{(NC - 1) {1'b0}}, 1'b1} << ctrl_sel;

  assign sig         = sig_reg;
  assign sig_step    = sig_step_reg;
  assign dyn_fail    = dyn_fail_reg;
  assign fail_sticky = fail_sticky_reg;
  assign fail_vec    = diff_reg;
  assign final_busy  = {NC{compare}} & ctrl_onehot;

endmodule
