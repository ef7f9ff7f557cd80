// ============================================================================
// smb_fail_tree.v : pipelined fail selection for the diagnostic log
// ============================================================================
`include "smb_defs.vh"

module smb_fail_tree #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    // eligible instances, all in count mode, the diagnosis instance otherwise
    input  wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] elig_mask,
    // fails in the dynamic fail cycle
    input  wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] fail,
    input  wire [                 NUM_A*`SMB_A_MACRO_W-1:0] fail_vec_a,
    input  wire [                 NUM_B*`SMB_B_MACRO_W-1:0] fail_vec_b,
    input  wire [       `SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] fail_vec_c,
    input  wire [       `SMB_SLOTS(NUM_D)*`SMB_D_DATA_W-1:0] fail_vec_d,
    input  wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0] inst_ctrl_sel,
    // lane tags, controller c in slot c
    input  wire [                 NUM_CTRL*`SMB_STEP_W-1:0] tag_a_step,
    input  wire [                             NUM_CTRL-1:0] tag_a_pass,
    input  wire [               NUM_CTRL*`SMB_BG_IDX_W-1:0] tag_a_bg,
    input  wire [              NUM_CTRL*`SMB_UC_ADDR_W-1:0] tag_a_instr,
    input  wire [               NUM_CTRL*`SMB_OP_IDX_W-1:0] tag_a_op,
    input  wire [               NUM_CTRL*`SMB_A_ADDR_W-1:0] tag_a_addr,
    input  wire [                 NUM_CTRL*`SMB_STEP_W-1:0] tag_b_step,
    input  wire [                             NUM_CTRL-1:0] tag_b_pass,
    input  wire [               NUM_CTRL*`SMB_BG_IDX_W-1:0] tag_b_bg,
    input  wire [              NUM_CTRL*`SMB_UC_ADDR_W-1:0] tag_b_instr,
    input  wire [               NUM_CTRL*`SMB_OP_IDX_W-1:0] tag_b_op,
    input  wire [               NUM_CTRL*`SMB_B_ADDR_W-1:0] tag_b_addr,
    input  wire [                 NUM_CTRL*`SMB_STEP_W-1:0] tag_c_step,
    input  wire [                             NUM_CTRL-1:0] tag_c_pass,
    input  wire [               NUM_CTRL*`SMB_BG_IDX_W-1:0] tag_c_bg,
    input  wire [              NUM_CTRL*`SMB_UC_ADDR_W-1:0] tag_c_instr,
    input  wire [               NUM_CTRL*`SMB_OP_IDX_W-1:0] tag_c_op,
    input  wire [               NUM_CTRL*`SMB_C_ADDR_W-1:0] tag_c_addr,
    // step of the last signature compare of each ROM
    input  wire [        `SMB_SLOTS(NUM_D)*`SMB_STEP_W-1:0] sig_step,
    // selected record and the fail count of its cycle
    output wire                                             rec_valid,
    output wire [                          `SMB_INST_W-1:0] rec_inst,
    output wire [                          `SMB_CTRL_W-1:0] rec_ctrl,
    output wire [                          `SMB_STEP_W-1:0] rec_step,
    output wire                                             rec_pass,
    output wire [                        `SMB_BG_IDX_W-1:0] rec_bg,
    output wire [                       `SMB_UC_ADDR_W-1:0] rec_instr,
    output wire [                        `SMB_OP_IDX_W-1:0] rec_op,
    output wire [                      `SMB_ADDR_MAX_W-1:0] rec_addr,
    output wire [                      `SMB_FAIL_VEC_W-1:0] rec_bits,
    output wire [                     `SMB_LOG_COUNT_W-1:0] fail_total,
    // a fail of an earlier cycle is still in a stage
    output wire                                             busy
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam CW = `SMB_CTRL_W;
  // a group names only a built controller, so its tags are picked by the
  // bits that address one
  localparam SLOT_W = (NUM_CTRL > 1) ? $clog2(NUM_CTRL) : 1;
  localparam BASE_B = NUM_A;
  localparam BASE_C = NUM_A + NUM_B;
  localparam BASE_D = NUM_A + NUM_B + NUM_C;

  localparam VEC_W = `SMB_FAIL_VEC_W;
  localparam STEP_W = `SMB_STEP_W;
  localparam BG_W = `SMB_BG_IDX_W;
  localparam INSTR_W = `SMB_UC_ADDR_W;
  localparam OP_W = `SMB_OP_IDX_W;
  localparam ADDR_W = `SMB_ADDR_MAX_W;
  localparam AW_A = `SMB_A_ADDR_W;
  localparam AW_B = `SMB_B_ADDR_W;
  localparam AW_C = `SMB_C_ADDR_W;
  localparam MW_A = `SMB_A_MACRO_W;
  localparam MW_B = `SMB_B_MACRO_W;
  localparam DW_C = `SMB_C_DATA_W;
  localparam DW_D = `SMB_D_DATA_W;

  // tag word {step, addr, op, instr, bg, pass}
  localparam TAG_W = STEP_W + ADDR_W + OP_W + INSTR_W + BG_W + 1;
  localparam SIG_TAG_W = TAG_W - STEP_W;

  // Stage 1 picks within groups of eight instances, stage 2 among groups
  localparam GS = 8;
  localparam LOCAL_W = 3;
  localparam NG = (NI + GS - 1) / GS;
  localparam GCOUNT_W = LOCAL_W + 1;
  localparam TOTAL_W = `SMB_LOG_COUNT_W;
  localparam INST_W = `SMB_INST_W;

  // fixed tag of a ROM signature record, below the step of its compare
  localparam [SIG_TAG_W-1:0] SIG_TAG = {
    {(ADDR_W - `SMB_D_ADDR_W) {1'b0}},
    `SMB_SIG_TAG_ADDR,
    `SMB_SIG_TAG_OP,
    `SMB_SIG_TAG_INSTR,
    {BG_W{1'b0}},
    `SMB_PASS_MAIN
  };

  // ==========================================================================
  // Per-instance vector and tag
  // ==========================================================================
  wire [NI*VEC_W-1:0] inst_vec;
  wire [NI*TAG_W-1:0] inst_tag;

  genvar i;
  generate
    for (i = 0; i < NUM_A; i = i + 1) begin : g_inst_a
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[i*CW+:SLOT_W];

      assign inst_vec[i*VEC_W+:VEC_W] = {{(VEC_W - MW_A) {1'b0}}, fail_vec_a[i*MW_A+:MW_A]};
      assign inst_tag[i*TAG_W+:TAG_W] = {
        tag_a_step[ctrl*STEP_W+:STEP_W],
        {(ADDR_W - AW_A) {1'b0}},
        tag_a_addr[ctrl*AW_A+:AW_A],
        tag_a_op[ctrl*OP_W+:OP_W],
        tag_a_instr[ctrl*INSTR_W+:INSTR_W],
        tag_a_bg[ctrl*BG_W+:BG_W],
        tag_a_pass[ctrl]
      };
    end

    for (i = 0; i < NUM_B; i = i + 1) begin : g_inst_b
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[(BASE_B+i)*CW+:SLOT_W];

      assign inst_vec[(BASE_B+i)*VEC_W+:VEC_W] = {
        {(VEC_W - MW_B) {1'b0}}, fail_vec_b[i*MW_B+:MW_B]
      };
      assign inst_tag[(BASE_B+i)*TAG_W+:TAG_W] = {
        tag_b_step[ctrl*STEP_W+:STEP_W],
        {(ADDR_W - AW_B) {1'b0}},
        tag_b_addr[ctrl*AW_B+:AW_B],
        tag_b_op[ctrl*OP_W+:OP_W],
        tag_b_instr[ctrl*INSTR_W+:INSTR_W],
        tag_b_bg[ctrl*BG_W+:BG_W],
        tag_b_pass[ctrl]
      };
    end

    for (i = 0; i < NUM_C; i = i + 1) begin : g_inst_c
      wire [SLOT_W-1:0] ctrl = inst_ctrl_sel[(BASE_C+i)*CW+:SLOT_W];

      assign inst_vec[(BASE_C+i)*VEC_W+:VEC_W] = {
        {(VEC_W - DW_C) {1'b0}}, fail_vec_c[i*DW_C+:DW_C]
      };
      assign inst_tag[(BASE_C+i)*TAG_W+:TAG_W] = {
        tag_c_step[ctrl*STEP_W+:STEP_W],
        {(ADDR_W - AW_C) {1'b0}},
        tag_c_addr[ctrl*AW_C+:AW_C],
        tag_c_op[ctrl*OP_W+:OP_W],
        tag_c_instr[ctrl*INSTR_W+:INSTR_W],
        tag_c_bg[ctrl*BG_W+:BG_W],
        tag_c_pass[ctrl]
      };
    end

    for (i = 0; i < NUM_D; i = i + 1) begin : g_inst_d
      assign inst_vec[(BASE_D+i)*VEC_W+:VEC_W] = {
        {(VEC_W - DW_D) {1'b0}}, fail_vec_d[i*DW_D+:DW_D]
      };
      assign inst_tag[(BASE_D+i)*TAG_W+:TAG_W] = {sig_step[i*STEP_W+:STEP_W], SIG_TAG};
    end
  endgenerate

  // ==========================================================================
  // Stage 1 : first eligible fail and fail count of each group
  // ==========================================================================
  reg [         NG-1:0] grp_valid_reg;
  reg [ NG*LOCAL_W-1:0] grp_idx_reg;
  reg [      NG*CW-1:0] grp_ctrl_reg;
  reg [   NG*TAG_W-1:0] grp_tag_reg;
  reg [   NG*VEC_W-1:0] grp_vec_reg;
  reg [NG*GCOUNT_W-1:0] grp_count_reg;

  genvar g;
  generate
    for (g = 0; g < NG; g = g + 1) begin : g_group
      localparam FIRST = g * GS;
      localparam SIZE = (NI - FIRST < GS) ? (NI - FIRST) : GS;

      wire [    SIZE-1:0] cand = fail[FIRST+:SIZE] & elig_mask[FIRST+:SIZE];
      reg  [    SIZE-1:0] pick;
      reg  [ LOCAL_W-1:0] pick_idx;
      reg  [      CW-1:0] pick_ctrl;
      reg  [   TAG_W-1:0] pick_tag;
      reg  [   VEC_W-1:0] pick_vec;
      reg  [GCOUNT_W-1:0] count;

      // lowest eligible member
      always @(*) begin : group_pick
        integer k;
        reg seen;
        seen = 1'b0;
        for (k = 0; k < SIZE; k = k + 1) begin
          pick[k] = cand[k] & ~seen;
          seen    = seen | cand[k];
        end
      end

      // one-hot select
      always @(*) begin : group_mux
        integer k;
        pick_idx  = {LOCAL_W{1'b0}};
        pick_ctrl = {CW{1'b0}};
        pick_tag  = {TAG_W{1'b0}};
        pick_vec  = {VEC_W{1'b0}};
        for (k = 0; k < SIZE; k = k + 1) begin
          pick_idx  = pick_idx | ({LOCAL_W{pick[k]}} & k[LOCAL_W-1:0]);
          pick_ctrl = pick_ctrl | ({CW{pick[k]}} & inst_ctrl_sel[(FIRST+k)*CW+:CW]);
          pick_tag  = pick_tag | ({TAG_W{pick[k]}} & inst_tag[(FIRST+k)*TAG_W+:TAG_W]);
          pick_vec  = pick_vec | ({VEC_W{pick[k]}} & inst_vec[(FIRST+k)*VEC_W+:VEC_W]);
        end
      end

      // every fail of the group, eligible or not
      always @(*) begin : group_count
        integer k;
        count = {GCOUNT_W{1'b0}};
        for (k = 0; k < SIZE; k = k + 1) begin
          count = count + {{(GCOUNT_W - 1) {1'b0}}, fail[FIRST+k]};
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          grp_valid_reg[g]                    <= 1'b0;
          grp_count_reg[g*GCOUNT_W+:GCOUNT_W] <= {GCOUNT_W{1'b0}};
        end else begin
          grp_valid_reg[g]                    <= |cand;
          grp_count_reg[g*GCOUNT_W+:GCOUNT_W] <= count;
        end
      end

      always @(posedge clk) begin
        grp_idx_reg[g*LOCAL_W+:LOCAL_W] <= pick_idx;
        grp_ctrl_reg[g*CW+:CW]          <= pick_ctrl;
        grp_tag_reg[g*TAG_W+:TAG_W]     <= pick_tag;
        grp_vec_reg[g*VEC_W+:VEC_W]     <= pick_vec;
      end
    end
  endgenerate

  // ==========================================================================
  // Stage 2 : first group with an eligible fail, total fail count
  // ==========================================================================
  reg [     NG-1:0] grp_pick;
  reg [ INST_W-1:0] sel_inst;
  reg [     CW-1:0] sel_ctrl;
  reg [  TAG_W-1:0] sel_tag;
  reg [  VEC_W-1:0] sel_vec;
  reg [TOTAL_W-1:0] sel_total;

  always @(*) begin : final_pick
    integer k;
    reg seen;
    seen = 1'b0;
    for (k = 0; k < NG; k = k + 1) begin
      grp_pick[k] = grp_valid_reg[k] & ~seen;
      seen        = seen | grp_valid_reg[k];
    end
  end

  always @(*) begin : final_mux
    integer k;
    reg [INST_W-1:0] base;
    sel_inst = {INST_W{1'b0}};
    sel_ctrl = {CW{1'b0}};
    sel_tag  = {TAG_W{1'b0}};
    sel_vec  = {VEC_W{1'b0}};
    for (k = 0; k < NG; k = k + 1) begin
      base = k[INST_W-1:0] << LOCAL_W;
      sel_inst = sel_inst |
                 ({INST_W{grp_pick[k]}} &
                  (base | {{(INST_W - LOCAL_W) {1'b0}}, grp_idx_reg[k*LOCAL_W+:LOCAL_W]}));
      sel_ctrl = sel_ctrl | ({CW{grp_pick[k]}} & grp_ctrl_reg[k*CW+:CW]);
      sel_tag = sel_tag | ({TAG_W{grp_pick[k]}} & grp_tag_reg[k*TAG_W+:TAG_W]);
      sel_vec = sel_vec | ({VEC_W{grp_pick[k]}} & grp_vec_reg[k*VEC_W+:VEC_W]);
    end
  end

  always @(*) begin : final_count
    integer k;
    sel_total = {TOTAL_W{1'b0}};
    for (k = 0; k < NG; k = k + 1) begin
      sel_total = sel_total + {{(TOTAL_W - GCOUNT_W) {1'b0}}, grp_count_reg[k*GCOUNT_W+:GCOUNT_W]};
    end
  end

  reg               rec_valid_reg;
  reg [ INST_W-1:0] rec_inst_reg;
  reg [     CW-1:0] rec_ctrl_reg;
  reg [  TAG_W-1:0] rec_tag_reg;
  reg [  VEC_W-1:0] rec_vec_reg;
  reg [TOTAL_W-1:0] rec_total_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
      rec_total_reg <= {TOTAL_W{1'b0}};
    end else begin
      rec_valid_reg <= |grp_valid_reg;
      rec_total_reg <= sel_total;
    end
  end

  always @(posedge clk) begin
    rec_inst_reg <= sel_inst;
    rec_ctrl_reg <= sel_ctrl;
    rec_tag_reg  <= sel_tag;
    rec_vec_reg  <= sel_vec;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign rec_valid = rec_valid_reg;
  assign rec_inst = rec_inst_reg;
  assign rec_ctrl = rec_ctrl_reg;
  assign {rec_step, rec_addr, rec_op, rec_instr, rec_bg, rec_pass} = rec_tag_reg;
  assign rec_bits = rec_vec_reg;
  assign fail_total = rec_total_reg;
  assign busy = (|grp_count_reg) | (|rec_total_reg);

endmodule
