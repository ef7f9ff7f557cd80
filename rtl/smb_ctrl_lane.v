// ============================================================================
// smb_ctrl_lane.v : one controller lane with its tag line
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_ctrl_lane #(
    parameter ADDR_W         = 13,
    parameter COL_BITS       = 3,
    parameter HAS_SPARE      = 1,
    parameter SPARE_ROW_BITS = 1,
    parameter BG_LIST_W      = 32,
    parameter TWO_PORT       = 0,
    parameter ECC_WORDS      = 0,
    // derived, check bits of the lane
    parameter CHK_W          = `SMB_ECC_CHECK_W * `SMB_SLOTS(ECC_WORDS)
) (
    input  wire                           clk,
    input  wire                           rst_n,
    // run control
    input  wire                           init,
    input  wire                           lane_en,
    input  wire                           transparent,
    input  wire                           ecc,
    input  wire                           ecc_corr,
    input  wire                           abort,
    input  wire                           defer,
    input  wire                           tag_drop,
    input  wire                           freeze,
    input  wire                           go,
    input  wire                           release_go,
    input  wire [        `SMB_PROG_W-1:0] prog,
    // configuration
    input  wire [        `SMB_BG_IDX_W:0] bg_count,
    input  wire [          BG_LIST_W-1:0] bg_list,
    input  wire [        `SMB_LFSR_W-1:0] lfsr_seed,
    input  wire [  `SMB_MARGIN_STEPS-1:0] margin_mask,
    input  wire [`SMB_MARGIN_TABLE_W-1:0] margin,
    input  wire [     `SMB_MGN_GAP_W-1:0] margin_gap,
    // COL_BITS (7:4) of the entry is read-only and equals the parameter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `SMB_TOPO_SCR_COL:0] topo,
    /* verilator lint_on UNUSEDSIGNAL */
    // instruction fetch
    output wire                           fetch_req,
    output wire [     `SMB_UC_ADDR_W-1:0] fetch_addr,
    input  wire                           fetch_grant,
    input  wire [          `SMB_UC_W-1:0] fetch_rdata,
    // lane bus
    output wire                           m_lane_valid,
    output wire                           m_lane_we,
    output wire                           m_lane_spare,
    output wire [             ADDR_W-1:0] m_lane_addr,
    output wire                           m_lane_lfsr_sel,
    output wire                           m_lane_x_even,
    output wire                           m_lane_x_odd,
    output wire [        `SMB_LFSR_W-1:0] m_lane_lfsr,
    output wire                           m_lane_tp,
    output wire                           m_lane_sig_load,
    output wire                           m_lane_sig_check,
    output wire                           m_lane_ecc,
    output wire                           m_lane_ecc_corr,
    output wire [              CHK_W-1:0] m_lane_chk,
    output wire                           m_lane_rd_en,
    output wire [             ADDR_W-1:0] m_lane_rd_addr,
    output wire                           m_lane_rd_x_even,
    output wire                           m_lane_rd_x_odd,
    output wire                           m_lane_mgn_set,
    output wire                           m_lane_mgn_exit,
    output wire                           m_lane_mgn_end,
    output wire [      `SMB_MARGIN_W-1:0] m_lane_mgn_value,
    output wire [        `SMB_STEP_W-1:0] m_lane_mgn_step,
    // tag at the dynamic fail cycle
    output wire                           m_tag_valid,
    output wire [        `SMB_STEP_W-1:0] m_tag_step,
    output wire                           m_tag_pass,
    output wire [      `SMB_BG_IDX_W-1:0] m_tag_bg,
    output wire [     `SMB_UC_ADDR_W-1:0] m_tag_instr,
    output wire [      `SMB_OP_IDX_W-1:0] m_tag_op,
    output wire [             ADDR_W-1:0] m_tag_addr,
    // state
    output wire                           in_test,
    output wire                           deferred,
    output wire                           rule_error,
    output wire                           waiting,
    output wire                           finished,
    output wire                           pin_end,
    output wire                           drained
);

  // --------------------------------------------------------------------------
  // Topology registers
  // --------------------------------------------------------------------------
  localparam ROW_BITS_W = `SMB_TOPO_ROW_BITS_HI - `SMB_TOPO_ROW_BITS_LO + 1;
  localparam [ADDR_W-1:0] ONES = {ADDR_W{1'b1}};

  reg  [ROW_BITS_W-1:0] row_bits_reg;
  reg                   twist_reg;
  reg                   mirror_reg;
  reg                   scr_row_reg;
  reg                   scr_col_reg;
  reg  [    ADDR_W-1:0] word_last_main_reg;

  wire [ROW_BITS_W-1:0] topo_rows = topo[`SMB_TOPO_ROW_BITS_HI:`SMB_TOPO_ROW_BITS_LO];
  wire [  ROW_BITS_W:0] main_bits = {1'b0, topo_rows} + COL_BITS;

  always @(posedge clk) begin
    if (init) begin
      row_bits_reg       <= topo_rows;
      twist_reg          <= topo[`SMB_TOPO_TWIST];
      mirror_reg         <= topo[`SMB_TOPO_MIRROR];
      scr_row_reg        <= topo[`SMB_TOPO_SCR_ROW];
      scr_col_reg        <= topo[`SMB_TOPO_SCR_COL];
      word_last_main_reg <= ~(ONES << main_bits);
    end
  end

  // --------------------------------------------------------------------------
  // ECC group
  // --------------------------------------------------------------------------
  // A shape without code words never runs as an ECC lane.
  localparam HAS_ECC = (ECC_WORDS > 0);

  reg lane_ecc_reg;
  reg lane_ecc_corr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_ecc_reg      <= 1'b0;
      lane_ecc_corr_reg <= 1'b0;
    end else if (init) begin
      lane_ecc_reg      <= HAS_ECC & lane_en & ecc;
      lane_ecc_corr_reg <= HAS_ECC & lane_en & ecc & ecc_corr;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  localparam [ADDR_W-1:0] SPARE_LAST = ~(ONES << (SPARE_ROW_BITS + COL_BITS));

  wire                      op_valid;
  wire                      op_we;
  wire                      op_invert;
  wire [ `SMB_OP_IDX_W-1:0] op_index;
  wire [        ADDR_W-1:0] op_word;
  wire [        ADDR_W-1:0] op_next;
  wire                      op_conc;
  wire                      op_cpol;
  wire [  `SMB_ORDER_W-1:0] op_order;
  wire                      op_dir;
  wire                      op_pass;
  wire [ `SMB_BG_IDX_W-1:0] op_bg;
  wire [`SMB_UC_ADDR_W-1:0] op_instr;
  wire                      loop_step;
  wire                      pass_end;
  wire                      main_end;
  wire                      lane_tp;
  wire                      flush;
  wire                      advance;
  wire                      step_more;
  wire                      step_sent;
  wire                      step_load;
  wire                      step_end;
  wire                      gap_hold;

  smb_sequencer #(
      .ADDR_W   (ADDR_W),
      .HAS_SPARE(HAS_SPARE)
  ) u_sequencer (
      .clk            (clk),
      .rst_n          (rst_n),
      .init           (init),
      .lane_en        (lane_en),
      .transparent    (transparent),
      .abort          (abort),
      .defer          (defer),
      .stall          (freeze),
      .go             (go),
      .release_go     (release_go),
      .prog           (prog),
      .bg_count       (bg_count),
      .word_last_main (word_last_main_reg),
      .word_last_spare(SPARE_LAST),
      .fetch_req      (fetch_req),
      .fetch_addr     (fetch_addr),
      .fetch_grant    (fetch_grant),
      .fetch_rdata    (fetch_rdata),
      .step_more      (step_more),
      .gap_hold       (gap_hold),
      .advance        (advance),
      .step_sent      (step_sent),
      .step_load      (step_load),
      .step_end       (step_end),
      .op_valid       (op_valid),
      .op_we          (op_we),
      .op_invert      (op_invert),
      .op_index       (op_index),
      .op_word        (op_word),
      .op_next        (op_next),
      .op_conc        (op_conc),
      .op_cpol        (op_cpol),
      .op_order       (op_order),
      .op_dir         (op_dir),
      .op_pass        (op_pass),
      .op_bg          (op_bg),
      .op_instr       (op_instr),
      .loop_step      (loop_step),
      .pass_end       (pass_end),
      .main_end       (main_end),
      .tp             (lane_tp),
      .flush          (flush),
      .in_test        (in_test),
      .deferred       (deferred),
      .rule_error     (rule_error),
      .waiting        (waiting),
      .finished       (finished)
  );

  // --------------------------------------------------------------------------
  // Margin sweep steps
  // --------------------------------------------------------------------------
  wire                     issue_mgn_set;
  wire                     issue_mgn_exit;
  wire                     issue_mgn_end;
  wire [`SMB_MARGIN_W-1:0] issue_mgn_value;
  wire [  `SMB_STEP_W-1:0] issue_step;

  smb_step_ctl u_step_ctl (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init),
      .lane_en    (lane_en),
      .transparent(transparent),
      .flush      (flush),
      .stall      (freeze),
      .advance    (advance),
      .go         (go),
      .mask       (margin_mask),
      .settings   (margin),
      .gap        (margin_gap),
      .step_sent  (step_sent),
      .step_more  (step_more),
      .step_load  (step_load),
      .step_end   (step_end),
      .main_end   (main_end),
      .gap_hold   (gap_hold),
      .issue_set  (issue_mgn_set),
      .issue_exit (issue_mgn_exit),
      .issue_end  (issue_mgn_end),
      .issue_value(issue_mgn_value),
      .issue_step (issue_step)
  );

  // --------------------------------------------------------------------------
  // Address stage
  // --------------------------------------------------------------------------
  wire                      stage2_valid;
  wire                      stage2_we;
  wire                      stage2_invert;
  wire [ `SMB_OP_IDX_W-1:0] stage2_index;
  wire [        ADDR_W-1:0] stage2_addr;
  wire                      stage2_prow_odd;
  wire                      stage2_col_odd;
  wire                      stage2_pass;
  wire [ `SMB_BG_IDX_W-1:0] stage2_bg;
  wire [`SMB_UC_ADDR_W-1:0] stage2_instr;
  wire                      stage2_loop_step;
  wire                      stage2_pass_end;
  wire                      stage2_main_end;
  wire                      stage2_rd_en;
  wire [        ADDR_W-1:0] stage2_rd_addr;
  wire                      stage2_rd_prow_odd;
  wire                      stage2_rd_col_odd;
  wire                      stage2_rd_invert;

  smb_addr_lane #(
      .ADDR_W        (ADDR_W),
      .COL_BITS      (COL_BITS),
      .SPARE_ROW_BITS(SPARE_ROW_BITS),
      .ROW_BITS_W    (ROW_BITS_W),
      .TWO_PORT      (TWO_PORT)
  ) u_addr_lane (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (flush),
      .init              (init),
      .stall             (freeze),
      .row_bits          (row_bits_reg),
      .twist             (twist_reg),
      .word_last_main    (word_last_main_reg),
      .op_valid          (op_valid),
      .op_we             (op_we),
      .op_invert         (op_invert),
      .op_index          (op_index),
      .op_word           (op_word),
      .op_next           (op_next),
      .op_conc           (op_conc),
      .op_cpol           (op_cpol),
      .op_order          (op_order),
      .op_dir            (op_dir),
      .op_pass           (op_pass),
      .op_bg             (op_bg),
      .op_instr          (op_instr),
      .loop_step         (loop_step),
      .pass_end          (pass_end),
      .main_end          (main_end),
      .stage2_valid      (stage2_valid),
      .stage2_we         (stage2_we),
      .stage2_invert     (stage2_invert),
      .stage2_index      (stage2_index),
      .stage2_addr       (stage2_addr),
      .stage2_prow_odd   (stage2_prow_odd),
      .stage2_col_odd    (stage2_col_odd),
      .stage2_rd_en      (stage2_rd_en),
      .stage2_rd_addr    (stage2_rd_addr),
      .stage2_rd_prow_odd(stage2_rd_prow_odd),
      .stage2_rd_col_odd (stage2_rd_col_odd),
      .stage2_rd_invert  (stage2_rd_invert),
      .stage2_pass       (stage2_pass),
      .stage2_bg         (stage2_bg),
      .stage2_instr      (stage2_instr),
      .stage2_loop_step  (stage2_loop_step),
      .stage2_pass_end   (stage2_pass_end),
      .stage2_main_end   (stage2_main_end)
  );

  // --------------------------------------------------------------------------
  // Data stage and issue register
  // --------------------------------------------------------------------------
  wire                      issue_valid;
  wire                      issue_pass;
  wire [ `SMB_BG_IDX_W-1:0] issue_bg;
  wire [`SMB_UC_ADDR_W-1:0] issue_instr;
  wire [ `SMB_OP_IDX_W-1:0] issue_index;
  wire                      issue_pass_end;
  wire                      issue_main_end;
  wire                      issue_rd_en;
  wire [        ADDR_W-1:0] issue_rd_addr;

  wire                      solid_only = (prog == `SMB_PROG_TWO_PORT);

  smb_data_gen #(
      .ADDR_W   (ADDR_W),
      .BG_LIST_W(BG_LIST_W),
      .TWO_PORT (TWO_PORT),
      .ECC_WORDS(ECC_WORDS)
  ) u_data_gen (
      .clk               (clk),
      .rst_n             (rst_n),
      .abort             (flush),
      .init              (init),
      .stall             (freeze),
      .seed              (lfsr_seed),
      .bg_list           (bg_list),
      .mirror            (mirror_reg),
      .scr_row           (scr_row_reg),
      .scr_col           (scr_col_reg),
      .solid_only        (solid_only),
      .transparent       (lane_tp),
      .ecc               (lane_ecc_reg),
      .stage2_valid      (stage2_valid),
      .stage2_we         (stage2_we),
      .stage2_invert     (stage2_invert),
      .stage2_index      (stage2_index),
      .stage2_addr       (stage2_addr),
      .stage2_prow_odd   (stage2_prow_odd),
      .stage2_col_odd    (stage2_col_odd),
      .stage2_pass       (stage2_pass),
      .stage2_bg         (stage2_bg),
      .stage2_instr      (stage2_instr),
      .stage2_loop_step  (stage2_loop_step),
      .stage2_pass_end   (stage2_pass_end),
      .stage2_main_end   (stage2_main_end),
      .stage2_rd_en      (stage2_rd_en),
      .stage2_rd_addr    (stage2_rd_addr),
      .stage2_rd_prow_odd(stage2_rd_prow_odd),
      .stage2_rd_col_odd (stage2_rd_col_odd),
      .stage2_rd_invert  (stage2_rd_invert),
      .issue_valid       (issue_valid),
      .issue_we          (m_lane_we),
      .issue_spare       (m_lane_spare),
      .issue_addr        (m_lane_addr),
      .issue_lfsr_sel    (m_lane_lfsr_sel),
      .issue_x_even      (m_lane_x_even),
      .issue_x_odd       (m_lane_x_odd),
      .issue_lfsr        (m_lane_lfsr),
      .issue_chk         (m_lane_chk),
      .issue_pass        (issue_pass),
      .issue_bg          (issue_bg),
      .issue_instr       (issue_instr),
      .issue_index       (issue_index),
      .issue_pass_end    (issue_pass_end),
      .issue_main_end    (issue_main_end),
      .issue_rd_en       (issue_rd_en),
      .issue_rd_addr     (issue_rd_addr),
      .issue_rd_x_even   (m_lane_rd_x_even),
      .issue_rd_x_odd    (m_lane_rd_x_odd)
  );

  assign m_lane_valid   = issue_valid & ~freeze;
  assign m_lane_rd_en   = issue_rd_en & m_lane_valid;
  assign m_lane_rd_addr = issue_rd_addr;

  // --------------------------------------------------------------------------
  // Signature markers
  // --------------------------------------------------------------------------
  // The markers ride the END slots of a transparent lane and carry no
  // operation. They are gated by the freeze like the valid bit.
  wire marker_live = lane_tp & ~freeze;

  assign m_lane_tp        = m_lane_valid & lane_tp;
  assign m_lane_sig_load  = issue_pass_end & marker_live;
  assign m_lane_sig_check = issue_main_end & marker_live;

  assign m_lane_ecc       = m_lane_valid & lane_ecc_reg;
  assign m_lane_ecc_corr  = m_lane_valid & lane_ecc_corr_reg;

  // --------------------------------------------------------------------------
  // Margin markers
  // --------------------------------------------------------------------------
  assign m_lane_mgn_set   = issue_mgn_set & ~freeze;
  assign m_lane_mgn_exit  = issue_mgn_exit & ~freeze;
  assign m_lane_mgn_end   = issue_mgn_end & ~freeze;
  assign m_lane_mgn_value = issue_mgn_value;
  assign m_lane_mgn_step  = issue_step;

  // --------------------------------------------------------------------------
  // Tag line
  // --------------------------------------------------------------------------
  // Stage 0 matches the collar macro input register and loads an idle tag
  // while frozen. Stages 1 to 3 always shift, like the comparator. The
  // collars leave test mode in the cycle of tag_drop, so the lane operation
  // of that cycle never reaches the pins and gets no tag. A signature check
  // is tagged like a read at the pins in its END cycle.
  localparam TAG_STAGES = 4;
  localparam TAG_W = `SMB_STEP_W + 1 + `SMB_BG_IDX_W + `SMB_UC_ADDR_W + `SMB_OP_IDX_W + ADDR_W;

  reg [TAG_STAGES-1:0] tag_valid_reg;
  reg [TAG_W-1:0] tag_data_reg[0:TAG_STAGES-1];
  reg pin_end_reg;

  localparam [TAG_W-1:0] SIG_TAG = {
    {`SMB_STEP_W{1'b0}},
    `SMB_PASS_MAIN,
    {`SMB_BG_IDX_W{1'b0}},
    `SMB_SIG_TAG_INSTR,
    `SMB_SIG_TAG_OP,
    ONES
  };

  // a concurrent read is logged at the address it read
  wire [ADDR_W-1:0] tag_addr = issue_rd_en ? issue_rd_addr : m_lane_addr;
  wire [TAG_W-1:0] op_tag = {issue_step, issue_pass, issue_bg, issue_instr, issue_index, tag_addr};
  wire sig_slot = issue_main_end & lane_tp;
  wire [TAG_W-1:0] issue_tag = sig_slot ? SIG_TAG : op_tag;

  integer stage;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg <= {TAG_STAGES{1'b0}};
      pin_end_reg   <= 1'b0;
    end else begin
      tag_valid_reg <= {
        tag_valid_reg[TAG_STAGES-2:0], (m_lane_valid | m_lane_sig_check) & ~tag_drop
      };
      pin_end_reg <= issue_main_end & ~freeze;
    end
  end

  always @(posedge clk) begin
    tag_data_reg[0] <= issue_tag;
    for (stage = 1; stage < TAG_STAGES; stage = stage + 1) begin
      tag_data_reg[stage] <= tag_data_reg[stage-1];
    end
  end

  assign {m_tag_step, m_tag_pass, m_tag_bg, m_tag_instr, m_tag_op, m_tag_addr} =
      tag_data_reg[TAG_STAGES-1];
  assign m_tag_valid = tag_valid_reg[TAG_STAGES-1];
  assign pin_end = pin_end_reg;

  // no operation left between the sequencer and the macro pins
  assign drained = ~op_valid & ~stage2_valid & ~issue_valid & ~tag_valid_reg[0];

endmodule
