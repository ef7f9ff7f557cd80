// ============================================================================
// smb_rom_misr.v : signature register and compare of one ROM
// ============================================================================
`include "smb_defs.vh"

module smb_rom_misr #(
    parameter NUM_CTRL = `SMB_NUM_CTRL
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // run control
    input  wire                     test_sel,
    input  wire [  `SMB_CTRL_W-1:0] ctrl_sel,
    input  wire [     NUM_CTRL-1:0] lanes_end,
    // The port keeps the scheduler's name, which lint reports because abort
    // is also a C library function.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                     abort,
    /* verilator lint_on SYMRSVDWORD */
    input  wire                     clear_fail,
    // test reads at the collar
    input  wire                     rd_valid,
    input  wire [  `SMB_MISR_W-1:0] rd_data,
    // signature registers
    input  wire [  `SMB_MISR_W-1:0] exp_sig,
    output wire [  `SMB_MISR_W-1:0] sig,
    // fails
    output wire                     dyn_fail,
    output wire                     fail_sticky,
    output wire [  `SMB_MISR_W-1:0] fail_vec,
    output wire [     NUM_CTRL-1:0] final_busy
);

  localparam MISR_W = `SMB_MISR_W;
  localparam NC = NUM_CTRL;
  localparam SLOT_W = (NC > 1) ? $clog2(NC) : 1;
  localparam [MISR_W-1:0] POLY = `SMB_MISR_POLY;

  // ==========================================================================
  // Signature register
  // ==========================================================================
  reg [MISR_W-1:0] misr_reg;

  wire [MISR_W-1:0] misr_step = {misr_reg[MISR_W-2:0], 1'b0} ^
                                ({MISR_W{misr_reg[MISR_W-1]}} & POLY) ^ rd_data;

  // The register stays clear while the instance is out of test, so every
  // group starts from zero.
  always @(posedge clk) begin
    if (!rst_n || !test_sel) begin
      misr_reg <= {MISR_W{1'b0}};
    end else if (rd_valid) begin
      misr_reg <= misr_step;
    end
  end

  // ==========================================================================
  // Compare at the lanes' end
  // ==========================================================================
  // An abort in the lanes_end cycle wins, so an aborted group never compares.
  // A group names only a built controller, so the select keeps just the
  // bits that address one.
  wire [SLOT_W-1:0] slot = ctrl_sel[SLOT_W-1:0];
  wire              compare = lanes_end[slot] & test_sel & ~abort;
  wire [MISR_W-1:0] diff = misr_reg ^ exp_sig;

  reg  [MISR_W-1:0] sig_reg;
  reg  [MISR_W-1:0] diff_reg;
  reg               dyn_fail_reg;
  reg               fail_sticky_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_reg         <= {MISR_W{1'b0}};
      dyn_fail_reg    <= 1'b0;
      fail_sticky_reg <= 1'b0;
    end else begin
      if (compare) begin
        sig_reg <= misr_reg;
      end
      dyn_fail_reg    <= compare & (|diff);
      fail_sticky_reg <= (compare & (|diff)) | (fail_sticky_reg & ~clear_fail);
    end
  end

  always @(posedge clk) begin
    if (compare) begin
      diff_reg <= diff;
    end
  end

  // ==========================================================================
  // Done wait
  // ==========================================================================
  // The compare takes only the lanes_end cycle, well inside the fixed done
  // delay, so this never holds done back.
  wire [NC-1:0] ctrl_onehot = {{(NC - 1) {1'b0}}, 1'b1} << ctrl_sel;

  assign sig         = sig_reg;
  assign dyn_fail    = dyn_fail_reg;
  assign fail_sticky = fail_sticky_reg;
  assign fail_vec    = diff_reg;
  assign final_busy  = {NC{compare}} & ctrl_onehot;

endmodule
