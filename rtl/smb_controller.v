// ============================================================================
// smb_controller.v : March controller with four shape lanes
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

// CTRL_ID names the controller in the tile and does not change its logic.
// Bit s of LANES builds the lane of shape s. A lane that is not built drives
// zero on its bus and tags and never becomes active.
/* verilator lint_off UNUSEDPARAM */
module smb_controller #(
    parameter CTRL_ID = 0,
    parameter [`SMB_NUM_SHAPES-1:0] LANES = {`SMB_NUM_SHAPES{1'b1}},
    // derived, check bits of lanes A and B
    parameter CHK_W_A = `SMB_ECC_CHECK_W * `SMB_SLOTS(`SMB_ECC_WORDS(`SMB_A_DATA_W)),
    parameter CHK_W_B = `SMB_ECC_CHECK_W * `SMB_SLOTS(`SMB_ECC_WORDS(`SMB_B_DATA_W))
) (
    /* verilator lint_on UNUSEDPARAM */
    input  wire                                             clk,
    input  wire                                             rst_n,
    // scheduler
    input  wire                                             start,
    input  wire [                         `SMB_GROUP_W-1:0] start_group,
    input  wire [                          `SMB_PROG_W-1:0] start_prog,
    input  wire [                      `SMB_NUM_SHAPES-1:0] start_lane_en,
    input  wire                                             start_tp,
    input  wire                                             start_ecc,
    input  wire                                             start_ecc_corr,
    input  wire [                    `SMB_MARGIN_STEPS-1:0] start_margin,
    // The port keeps the name used by the scheduler and the top level, which
    // lint reports because abort is also a C library function.
    /* verilator lint_off SYMRSVDWORD */
    input  wire                                             abort,
    /* verilator lint_on SYMRSVDWORD */
    // hold and release
    input  wire                                             hold_pin,
    input  wire                                             sw_hold,
    input  wire                                             log_hold,
    input  wire                                             cmd_release,
    input  wire                                             final_busy,
    input  wire                                             mgn_busy,
    // configuration
    input  wire [                          `SMB_BG_IDX_W:0] cfg_bg_count,
    input  wire [       `SMB_MAX_BG*(`SMB_BG_KIND_W+1)-1:0] cfg_bg_list,
    input  wire [                          `SMB_LFSR_W-1:0] cfg_lfsr_seed,
    input  wire [`SMB_NUM_SHAPES*(`SMB_TOPO_SCR_COL+1)-1:0] cfg_topo,
    input  wire [  `SMB_NUM_SHAPES*`SMB_MARGIN_TABLE_W-1:0] cfg_margin,
    input  wire [                       `SMB_MGN_GAP_W-1:0] cfg_margin_gap,
    // microcode store
    input  wire                                             ucode_wr_en,
    input  wire [                       `SMB_UC_ADDR_W-1:0] ucode_wr_addr,
    input  wire [                            `SMB_UC_W-1:0] ucode_wr_data,
    input  wire                                             ucode_rd_en,
    input  wire [                       `SMB_UC_ADDR_W-1:0] ucode_rd_addr,
    output wire [                            `SMB_UC_W-1:0] ucode_rd_data,
    // state
    output wire                                             busy,
    output wire                                             done,
    output wire                                             error,
    output wire                                             defer,
    output wire                                             lanes_end,
    output wire                                             paused,
    output wire                                             frozen,
    output wire [                      `SMB_CST_GROUP_HI:0] status,
    // lane bus, shape A
    output wire                                             m_lane_a_valid,
    output wire                                             m_lane_a_we,
    output wire                                             m_lane_a_spare,
    output wire [                        `SMB_A_ADDR_W-1:0] m_lane_a_addr,
    output wire                                             m_lane_a_lfsr_sel,
    output wire                                             m_lane_a_x_even,
    output wire                                             m_lane_a_x_odd,
    output wire [                          `SMB_LFSR_W-1:0] m_lane_a_lfsr,
    output wire                                             m_lane_a_tp,
    output wire                                             m_lane_a_sig_load,
    output wire                                             m_lane_a_sig_check,
    output wire                                             m_lane_a_ecc,
    output wire                                             m_lane_a_ecc_corr,
    output wire [                              CHK_W_A-1:0] m_lane_a_chk,
    output wire                                             m_lane_a_mgn_set,
    output wire                                             m_lane_a_mgn_exit,
    output wire                                             m_lane_a_mgn_end,
    output wire [                        `SMB_MARGIN_W-1:0] m_lane_a_mgn_value,
    output wire [                          `SMB_STEP_W-1:0] m_lane_a_mgn_step,
    // lane bus, shape B
    output wire                                             m_lane_b_valid,
    output wire                                             m_lane_b_we,
    output wire                                             m_lane_b_spare,
    output wire [                        `SMB_B_ADDR_W-1:0] m_lane_b_addr,
    output wire                                             m_lane_b_lfsr_sel,
    output wire                                             m_lane_b_x_even,
    output wire                                             m_lane_b_x_odd,
    output wire [                          `SMB_LFSR_W-1:0] m_lane_b_lfsr,
    output wire                                             m_lane_b_tp,
    output wire                                             m_lane_b_sig_load,
    output wire                                             m_lane_b_sig_check,
    output wire                                             m_lane_b_ecc,
    output wire                                             m_lane_b_ecc_corr,
    output wire [                              CHK_W_B-1:0] m_lane_b_chk,
    output wire                                             m_lane_b_mgn_set,
    output wire                                             m_lane_b_mgn_exit,
    output wire                                             m_lane_b_mgn_end,
    output wire [                        `SMB_MARGIN_W-1:0] m_lane_b_mgn_value,
    output wire [                          `SMB_STEP_W-1:0] m_lane_b_mgn_step,
    // lane bus, shape C
    output wire                                             m_lane_c_valid,
    output wire                                             m_lane_c_we,
    output wire                                             m_lane_c_spare,
    output wire [                        `SMB_C_ADDR_W-1:0] m_lane_c_addr,
    output wire                                             m_lane_c_lfsr_sel,
    output wire                                             m_lane_c_x_even,
    output wire                                             m_lane_c_x_odd,
    output wire [                          `SMB_LFSR_W-1:0] m_lane_c_lfsr,
    output wire                                             m_lane_c_tp,
    output wire                                             m_lane_c_sig_load,
    output wire                                             m_lane_c_sig_check,
    output wire                                             m_lane_c_rd_en,
    output wire [                        `SMB_C_ADDR_W-1:0] m_lane_c_rd_addr,
    output wire                                             m_lane_c_rd_x_even,
    output wire                                             m_lane_c_rd_x_odd,
    output wire                                             m_lane_c_mgn_set,
    output wire                                             m_lane_c_mgn_exit,
    output wire                                             m_lane_c_mgn_end,
    output wire [                        `SMB_MARGIN_W-1:0] m_lane_c_mgn_value,
    output wire [                          `SMB_STEP_W-1:0] m_lane_c_mgn_step,
    // lane bus, shape D
    output wire                                             m_lane_d_valid,
    output wire                                             m_lane_d_we,
    output wire                                             m_lane_d_spare,
    output wire [                        `SMB_D_ADDR_W-1:0] m_lane_d_addr,
    output wire                                             m_lane_d_lfsr_sel,
    output wire                                             m_lane_d_x_even,
    output wire                                             m_lane_d_x_odd,
    output wire [                          `SMB_LFSR_W-1:0] m_lane_d_lfsr,
    output wire                                             m_lane_d_mgn_set,
    output wire                                             m_lane_d_mgn_exit,
    output wire                                             m_lane_d_mgn_end,
    output wire [                        `SMB_MARGIN_W-1:0] m_lane_d_mgn_value,
    output wire [                          `SMB_STEP_W-1:0] m_lane_d_mgn_step,
    // tags, shape A
    output wire                                             m_tag_a_valid,
    output wire [                          `SMB_STEP_W-1:0] m_tag_a_step,
    output wire                                             m_tag_a_pass,
    output wire [                        `SMB_BG_IDX_W-1:0] m_tag_a_bg,
    output wire [                       `SMB_UC_ADDR_W-1:0] m_tag_a_instr,
    output wire [                        `SMB_OP_IDX_W-1:0] m_tag_a_op,
    output wire [                        `SMB_A_ADDR_W-1:0] m_tag_a_addr,
    // tags, shape B
    output wire                                             m_tag_b_valid,
    output wire [                          `SMB_STEP_W-1:0] m_tag_b_step,
    output wire                                             m_tag_b_pass,
    output wire [                        `SMB_BG_IDX_W-1:0] m_tag_b_bg,
    output wire [                       `SMB_UC_ADDR_W-1:0] m_tag_b_instr,
    output wire [                        `SMB_OP_IDX_W-1:0] m_tag_b_op,
    output wire [                        `SMB_B_ADDR_W-1:0] m_tag_b_addr,
    // tags, shape C
    output wire                                             m_tag_c_valid,
    output wire [                          `SMB_STEP_W-1:0] m_tag_c_step,
    output wire                                             m_tag_c_pass,
    output wire [                        `SMB_BG_IDX_W-1:0] m_tag_c_bg,
    output wire [                       `SMB_UC_ADDR_W-1:0] m_tag_c_instr,
    output wire [                        `SMB_OP_IDX_W-1:0] m_tag_c_op,
    output wire [                        `SMB_C_ADDR_W-1:0] m_tag_c_addr,
    // tags, shape D
    output wire                                             m_tag_d_valid,
    output wire [                          `SMB_STEP_W-1:0] m_tag_d_step,
    output wire                                             m_tag_d_pass,
    output wire [                        `SMB_BG_IDX_W-1:0] m_tag_d_bg,
    output wire [                       `SMB_UC_ADDR_W-1:0] m_tag_d_instr,
    output wire [                        `SMB_OP_IDX_W-1:0] m_tag_d_op,
    output wire [                        `SMB_D_ADDR_W-1:0] m_tag_d_addr
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam NL = `SMB_NUM_SHAPES;
  localparam PW = `SMB_UC_ADDR_W;
  localparam UW = `SMB_UC_W;
  localparam TOPO_W = `SMB_TOPO_SCR_COL + 1;
  localparam BG_LIST_W = `SMB_MAX_BG * (`SMB_BG_KIND_W + 1);
  localparam MARGIN_W = `SMB_MARGIN_TABLE_W;

  // unused STATUS bits between the frozen flag and the group
  localparam CST_SPARE_LO = `SMB_CST_FROZEN + 1;
  localparam CST_SPARE_HI = `SMB_CST_GROUP_LO - 1;
  localparam CST_SPARE_W = CST_SPARE_HI - CST_SPARE_LO + 1;

  localparam [2:0] PH_IDLE = 3'd0;
  localparam [2:0] PH_PRIME0 = 3'd1;
  localparam [2:0] PH_PRIME1 = 3'd2;
  localparam [2:0] PH_GO = 3'd3;
  localparam [2:0] PH_RUN = 3'd4;

  // the end cycle at the pins is e, done follows in e + DONE_DELAY - 1
  localparam DONE_STAGES = `SMB_DONE_DELAY - 1;
  // lanes_end in e + 3, when the last read's fail has left the comparator
  localparam LANES_END_STAGE = `SMB_LANES_END_DELAY - 1;

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  reg                     freeze_reg;
  reg                     busy_reg;
  reg  [             2:0] phase_reg;
  reg  [`SMB_GROUP_W-1:0] group_reg;
  reg  [ `SMB_PROG_W-1:0] prog_reg;
  reg  [          NL-1:0] active_reg;
  reg  [          NL-1:0] pin_finished_reg;
  reg                     all_finished_reg;
  reg  [ DONE_STAGES-1:0] done_pipe_reg;
  reg                     release_pending_reg;
  reg                     defer_last_reg;
  reg                     deferring_reg;
  reg                     error_reg;
  reg                     rule_hit_reg;

  // abort and rule stop, resolved beside the lanes
  wire                    abort_now;
  wire                    abort_defer;
  wire                    defer_done;
  wire                    rule_stop;

  wire                    start_accept = start & ~busy_reg & ~abort;
  reg                     done_wait_reg;

  // Done waits while a member's repair analysis or signature compare is
  // still working, or while a member collar still owns its margin pins.
  // Without such work it keeps the fixed delay.
  wire                    done_busy = final_busy | mgn_busy;
  wire                    done_due = done_pipe_reg[DONE_STAGES-1] | done_wait_reg;
  wire                    done_pulse = done_due & ~done_busy & ~deferring_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      freeze_reg <= 1'b0;
    end else begin
      freeze_reg <= hold_pin | sw_hold | log_hold;
    end
  end

  // Every stage before the macro input register, the start sequence
  // included, holds while frozen.
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      phase_reg <= PH_IDLE;
      group_reg <= {`SMB_GROUP_W{1'b0}};
      prog_reg  <= `SMB_PROG_MARCH_CP;
    end else if (abort_now | defer_done) begin
      busy_reg  <= 1'b0;
      phase_reg <= PH_IDLE;
    end else if (start_accept) begin
      busy_reg  <= 1'b1;
      phase_reg <= PH_PRIME0;
      group_reg <= start_group;
      prog_reg  <= start_prog;
    end else if (done_pulse) begin
      busy_reg  <= 1'b0;
      phase_reg <= PH_IDLE;
    end else if (~freeze_reg) begin
      case (phase_reg)
        PH_PRIME0: phase_reg <= PH_PRIME1;
        PH_PRIME1: phase_reg <= PH_GO;
        PH_GO:     phase_reg <= PH_RUN;
        default:   phase_reg <= phase_reg;
      endcase
    end
  end

  // Until the first load every active lane is in the same state and asks for
  // the same word, so PH_GO counts as a prime cycle for the shared grant.
  wire          go = (phase_reg == PH_GO);
  wire          prime_phase = (phase_reg == PH_PRIME0) | (phase_reg == PH_PRIME1) | go;
  wire          prog_user = (prog_reg == `SMB_PROG_USER);

  // --------------------------------------------------------------------------
  // Abort and rule stop
  // --------------------------------------------------------------------------
  wire [NL-1:0] lane_waiting;
  wire [NL-1:0] lane_finished;
  wire [NL-1:0] lane_pin_end;
  wire [NL-1:0] lane_drained;
  wire [NL-1:0] lane_in_test;
  // observed by the controller checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NL-1:0] lane_deferred;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NL-1:0] lane_rule_error;

  wire          lanes_drained = ((active_reg & ~lane_drained) == {NL{1'b0}});
  wire          defer_now = busy_reg & (|(active_reg & lane_in_test));

  // The scheduler acts on an abort one cycle before the controller sees it,
  // so the controller defers when defer was high in that cycle. The lanes
  // that are in their test pass when the abort arrives then run on to their
  // restore points, and every other lane is flushed. A second abort cannot
  // flush a deferred lane that still drains.
  wire          abort_act = abort & ~deferring_reg;
  assign abort_defer = abort_act & defer_last_reg;
  assign abort_now   = abort_act & ~defer_last_reg;
  assign defer_done  = deferring_reg & ~defer_now & lanes_drained;

  // A lane that finds a program rule broken has issued no write, so every
  // lane stops and the group ends in error. The flush waits one cycle, so
  // every operation ahead of the broken instruction reaches the pins.
  assign rule_stop   = busy_reg & rule_hit_reg;

  wire lane_abort = abort_act | rule_stop;
  wire lane_defer = abort_defer & ~rule_stop;

  // The collars leave test mode in the abort cycle unless the abort is
  // deferred, so the lane operations of that cycle then miss the pins.
  wire tag_drop = abort_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      defer_last_reg <= 1'b0;
      deferring_reg  <= 1'b0;
      error_reg      <= 1'b0;
      rule_hit_reg   <= 1'b0;
    end else begin
      defer_last_reg <= defer_now;
      rule_hit_reg   <= busy_reg & (|(active_reg & lane_rule_error));
      if (abort_defer) begin
        deferring_reg <= 1'b1;
      end else if (defer_done) begin
        deferring_reg <= 1'b0;
      end
      if (start_accept) begin
        error_reg <= 1'b0;
      end else if (rule_stop) begin
        error_reg <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lanes
  // --------------------------------------------------------------------------
  wire [   NL-1:0] fetch_req;
  wire [   NL-1:0] fetch_grant;
  wire [NL*PW-1:0] fetch_addr;
  wire [   UW-1:0] ram_rd_data;

  generate
    if (LANES[`SMB_SHAPE_A]) begin : g_lane_a
      // one read port, so no concurrent read
      /* verilator lint_off UNUSEDSIGNAL */
      wire                     rd_en;
      wire [`SMB_A_ADDR_W-1:0] rd_addr;
      wire                     rd_x_even;
      wire                     rd_x_odd;
      /* verilator lint_on UNUSEDSIGNAL */

      smb_ctrl_lane #(
          .ADDR_W        (`SMB_A_ADDR_W),
          .COL_BITS      (`SMB_A_COL_BITS),
          .HAS_SPARE     (1),
          .SPARE_ROW_BITS(1),
          .BG_LIST_W     (BG_LIST_W),
          .ECC_WORDS     (`SMB_ECC_WORDS(`SMB_A_DATA_W))
      ) u_lane_a (
          .clk             (clk),
          .rst_n           (rst_n),
          .init            (start_accept),
          .lane_en         (start_lane_en[`SMB_SHAPE_A]),
          .transparent     (start_tp),
          .ecc             (start_ecc),
          .ecc_corr        (start_ecc_corr),
          .abort           (lane_abort),
          .defer           (lane_defer),
          .tag_drop        (tag_drop),
          .freeze          (freeze_reg),
          .go              (go),
          .release_go      (release_pending_reg),
          .prog            (prog_reg),
          .bg_count        (cfg_bg_count),
          .bg_list         (cfg_bg_list),
          .lfsr_seed       (cfg_lfsr_seed),
          .topo            (cfg_topo[`SMB_SHAPE_A*TOPO_W+:TOPO_W]),
          .margin_mask     (start_margin),
          .margin          (cfg_margin[`SMB_SHAPE_A*MARGIN_W+:MARGIN_W]),
          .margin_gap      (cfg_margin_gap),
          .fetch_req       (fetch_req[`SMB_SHAPE_A]),
          .fetch_addr      (fetch_addr[`SMB_SHAPE_A*PW+:PW]),
          .fetch_grant     (fetch_grant[`SMB_SHAPE_A]),
          .fetch_rdata     (ram_rd_data),
          .m_lane_valid    (m_lane_a_valid),
          .m_lane_we       (m_lane_a_we),
          .m_lane_spare    (m_lane_a_spare),
          .m_lane_addr     (m_lane_a_addr),
          .m_lane_lfsr_sel (m_lane_a_lfsr_sel),
          .m_lane_x_even   (m_lane_a_x_even),
          .m_lane_x_odd    (m_lane_a_x_odd),
          .m_lane_lfsr     (m_lane_a_lfsr),
          .m_lane_tp       (m_lane_a_tp),
          .m_lane_sig_load (m_lane_a_sig_load),
          .m_lane_sig_check(m_lane_a_sig_check),
          .m_lane_ecc      (m_lane_a_ecc),
          .m_lane_ecc_corr (m_lane_a_ecc_corr),
          .m_lane_chk      (m_lane_a_chk),
          .m_lane_rd_en    (rd_en),
          .m_lane_rd_addr  (rd_addr),
          .m_lane_rd_x_even(rd_x_even),
          .m_lane_rd_x_odd (rd_x_odd),
          .m_lane_mgn_set  (m_lane_a_mgn_set),
          .m_lane_mgn_exit (m_lane_a_mgn_exit),
          .m_lane_mgn_end  (m_lane_a_mgn_end),
          .m_lane_mgn_value(m_lane_a_mgn_value),
          .m_lane_mgn_step (m_lane_a_mgn_step),
          .m_tag_valid     (m_tag_a_valid),
          .m_tag_step      (m_tag_a_step),
          .m_tag_pass      (m_tag_a_pass),
          .m_tag_bg        (m_tag_a_bg),
          .m_tag_instr     (m_tag_a_instr),
          .m_tag_op        (m_tag_a_op),
          .m_tag_addr      (m_tag_a_addr),
          .in_test         (lane_in_test[`SMB_SHAPE_A]),
          .deferred        (lane_deferred[`SMB_SHAPE_A]),
          .rule_error      (lane_rule_error[`SMB_SHAPE_A]),
          .waiting         (lane_waiting[`SMB_SHAPE_A]),
          .finished        (lane_finished[`SMB_SHAPE_A]),
          .pin_end         (lane_pin_end[`SMB_SHAPE_A]),
          .drained         (lane_drained[`SMB_SHAPE_A])
      );
    end else begin : g_no_lane_a
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MARGIN_W-1:0] unused_margin = cfg_margin[`SMB_SHAPE_A*MARGIN_W+:MARGIN_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign m_lane_a_valid                  = 1'b0;
      assign m_lane_a_we                     = 1'b0;
      assign m_lane_a_spare                  = 1'b0;
      assign m_lane_a_addr                   = {`SMB_A_ADDR_W{1'b0}};
      assign m_lane_a_lfsr_sel               = 1'b0;
      assign m_lane_a_x_even                 = 1'b0;
      assign m_lane_a_x_odd                  = 1'b0;
      assign m_lane_a_lfsr                   = {`SMB_LFSR_W{1'b0}};
      assign m_lane_a_tp                     = 1'b0;
      assign m_lane_a_sig_load               = 1'b0;
      assign m_lane_a_sig_check              = 1'b0;
      assign m_lane_a_ecc                    = 1'b0;
      assign m_lane_a_ecc_corr               = 1'b0;
      assign m_lane_a_chk                    = {CHK_W_A{1'b0}};
      assign m_lane_a_mgn_set                = 1'b0;
      assign m_lane_a_mgn_exit               = 1'b0;
      assign m_lane_a_mgn_end                = 1'b0;
      assign m_lane_a_mgn_value              = {`SMB_MARGIN_W{1'b0}};
      assign m_lane_a_mgn_step               = {`SMB_STEP_W{1'b0}};
      assign m_tag_a_valid                   = 1'b0;
      assign m_tag_a_step                    = {`SMB_STEP_W{1'b0}};
      assign m_tag_a_pass                    = 1'b0;
      assign m_tag_a_bg                      = {`SMB_BG_IDX_W{1'b0}};
      assign m_tag_a_instr                   = {`SMB_UC_ADDR_W{1'b0}};
      assign m_tag_a_op                      = {`SMB_OP_IDX_W{1'b0}};
      assign m_tag_a_addr                    = {`SMB_A_ADDR_W{1'b0}};
      assign fetch_req[`SMB_SHAPE_A]         = 1'b0;
      assign fetch_addr[`SMB_SHAPE_A*PW+:PW] = {PW{1'b0}};
      assign lane_waiting[`SMB_SHAPE_A]      = 1'b0;
      assign lane_in_test[`SMB_SHAPE_A]      = 1'b0;
      assign lane_deferred[`SMB_SHAPE_A]     = 1'b0;
      assign lane_rule_error[`SMB_SHAPE_A]   = 1'b0;
      assign lane_finished[`SMB_SHAPE_A]     = 1'b0;
      assign lane_pin_end[`SMB_SHAPE_A]      = 1'b0;
      assign lane_drained[`SMB_SHAPE_A]      = 1'b0;
    end
  endgenerate

  generate
    if (LANES[`SMB_SHAPE_B]) begin : g_lane_b
      // one read port, so no concurrent read
      /* verilator lint_off UNUSEDSIGNAL */
      wire                     rd_en;
      wire [`SMB_B_ADDR_W-1:0] rd_addr;
      wire                     rd_x_even;
      wire                     rd_x_odd;
      /* verilator lint_on UNUSEDSIGNAL */

      smb_ctrl_lane #(
          .ADDR_W        (`SMB_B_ADDR_W),
          .COL_BITS      (`SMB_B_COL_BITS),
          .HAS_SPARE     (1),
          .SPARE_ROW_BITS(0),
          .BG_LIST_W     (BG_LIST_W),
          .ECC_WORDS     (`SMB_ECC_WORDS(`SMB_B_DATA_W))
      ) u_lane_b (
          .clk             (clk),
          .rst_n           (rst_n),
          .init            (start_accept),
          .lane_en         (start_lane_en[`SMB_SHAPE_B]),
          .transparent     (start_tp),
          .ecc             (start_ecc),
          .ecc_corr        (start_ecc_corr),
          .abort           (lane_abort),
          .defer           (lane_defer),
          .tag_drop        (tag_drop),
          .freeze          (freeze_reg),
          .go              (go),
          .release_go      (release_pending_reg),
          .prog            (prog_reg),
          .bg_count        (cfg_bg_count),
          .bg_list         (cfg_bg_list),
          .lfsr_seed       (cfg_lfsr_seed),
          .topo            (cfg_topo[`SMB_SHAPE_B*TOPO_W+:TOPO_W]),
          .margin_mask     (start_margin),
          .margin          (cfg_margin[`SMB_SHAPE_B*MARGIN_W+:MARGIN_W]),
          .margin_gap      (cfg_margin_gap),
          .fetch_req       (fetch_req[`SMB_SHAPE_B]),
          .fetch_addr      (fetch_addr[`SMB_SHAPE_B*PW+:PW]),
          .fetch_grant     (fetch_grant[`SMB_SHAPE_B]),
          .fetch_rdata     (ram_rd_data),
          .m_lane_valid    (m_lane_b_valid),
          .m_lane_we       (m_lane_b_we),
          .m_lane_spare    (m_lane_b_spare),
          .m_lane_addr     (m_lane_b_addr),
          .m_lane_lfsr_sel (m_lane_b_lfsr_sel),
          .m_lane_x_even   (m_lane_b_x_even),
          .m_lane_x_odd    (m_lane_b_x_odd),
          .m_lane_lfsr     (m_lane_b_lfsr),
          .m_lane_tp       (m_lane_b_tp),
          .m_lane_sig_load (m_lane_b_sig_load),
          .m_lane_sig_check(m_lane_b_sig_check),
          .m_lane_ecc      (m_lane_b_ecc),
          .m_lane_ecc_corr (m_lane_b_ecc_corr),
          .m_lane_chk      (m_lane_b_chk),
          .m_lane_rd_en    (rd_en),
          .m_lane_rd_addr  (rd_addr),
          .m_lane_rd_x_even(rd_x_even),
          .m_lane_rd_x_odd (rd_x_odd),
          .m_lane_mgn_set  (m_lane_b_mgn_set),
          .m_lane_mgn_exit (m_lane_b_mgn_exit),
          .m_lane_mgn_end  (m_lane_b_mgn_end),
          .m_lane_mgn_value(m_lane_b_mgn_value),
          .m_lane_mgn_step (m_lane_b_mgn_step),
          .m_tag_valid     (m_tag_b_valid),
          .m_tag_step      (m_tag_b_step),
          .m_tag_pass      (m_tag_b_pass),
          .m_tag_bg        (m_tag_b_bg),
          .m_tag_instr     (m_tag_b_instr),
          .m_tag_op        (m_tag_b_op),
          .m_tag_addr      (m_tag_b_addr),
          .in_test         (lane_in_test[`SMB_SHAPE_B]),
          .deferred        (lane_deferred[`SMB_SHAPE_B]),
          .rule_error      (lane_rule_error[`SMB_SHAPE_B]),
          .waiting         (lane_waiting[`SMB_SHAPE_B]),
          .finished        (lane_finished[`SMB_SHAPE_B]),
          .pin_end         (lane_pin_end[`SMB_SHAPE_B]),
          .drained         (lane_drained[`SMB_SHAPE_B])
      );
    end else begin : g_no_lane_b
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MARGIN_W-1:0] unused_margin = cfg_margin[`SMB_SHAPE_B*MARGIN_W+:MARGIN_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign m_lane_b_valid                  = 1'b0;
      assign m_lane_b_we                     = 1'b0;
      assign m_lane_b_spare                  = 1'b0;
      assign m_lane_b_addr                   = {`SMB_B_ADDR_W{1'b0}};
      assign m_lane_b_lfsr_sel               = 1'b0;
      assign m_lane_b_x_even                 = 1'b0;
      assign m_lane_b_x_odd                  = 1'b0;
      assign m_lane_b_lfsr                   = {`SMB_LFSR_W{1'b0}};
      assign m_lane_b_tp                     = 1'b0;
      assign m_lane_b_sig_load               = 1'b0;
      assign m_lane_b_sig_check              = 1'b0;
      assign m_lane_b_ecc                    = 1'b0;
      assign m_lane_b_ecc_corr               = 1'b0;
      assign m_lane_b_chk                    = {CHK_W_B{1'b0}};
      assign m_lane_b_mgn_set                = 1'b0;
      assign m_lane_b_mgn_exit               = 1'b0;
      assign m_lane_b_mgn_end                = 1'b0;
      assign m_lane_b_mgn_value              = {`SMB_MARGIN_W{1'b0}};
      assign m_lane_b_mgn_step               = {`SMB_STEP_W{1'b0}};
      assign m_tag_b_valid                   = 1'b0;
      assign m_tag_b_step                    = {`SMB_STEP_W{1'b0}};
      assign m_tag_b_pass                    = 1'b0;
      assign m_tag_b_bg                      = {`SMB_BG_IDX_W{1'b0}};
      assign m_tag_b_instr                   = {`SMB_UC_ADDR_W{1'b0}};
      assign m_tag_b_op                      = {`SMB_OP_IDX_W{1'b0}};
      assign m_tag_b_addr                    = {`SMB_B_ADDR_W{1'b0}};
      assign fetch_req[`SMB_SHAPE_B]         = 1'b0;
      assign fetch_addr[`SMB_SHAPE_B*PW+:PW] = {PW{1'b0}};
      assign lane_waiting[`SMB_SHAPE_B]      = 1'b0;
      assign lane_in_test[`SMB_SHAPE_B]      = 1'b0;
      assign lane_deferred[`SMB_SHAPE_B]     = 1'b0;
      assign lane_rule_error[`SMB_SHAPE_B]   = 1'b0;
      assign lane_finished[`SMB_SHAPE_B]     = 1'b0;
      assign lane_pin_end[`SMB_SHAPE_B]      = 1'b0;
      assign lane_drained[`SMB_SHAPE_B]      = 1'b0;
    end
  endgenerate

  generate
    if (LANES[`SMB_SHAPE_C]) begin : g_lane_c
      // no code words
      /* verilator lint_off UNUSEDSIGNAL */
      wire                        lane_ecc;
      wire                        lane_ecc_corr;
      wire [`SMB_ECC_CHECK_W-1:0] lane_chk;
      /* verilator lint_on UNUSEDSIGNAL */

      smb_ctrl_lane #(
          .ADDR_W        (`SMB_C_ADDR_W),
          .COL_BITS      (`SMB_C_COL_BITS),
          .HAS_SPARE     (0),
          .SPARE_ROW_BITS(0),
          .BG_LIST_W     (BG_LIST_W),
          .TWO_PORT      (1)
      ) u_lane_c (
          .clk             (clk),
          .rst_n           (rst_n),
          .init            (start_accept),
          .lane_en         (start_lane_en[`SMB_SHAPE_C]),
          .transparent     (start_tp),
          .ecc             (1'b0),
          .ecc_corr        (1'b0),
          .abort           (lane_abort),
          .defer           (lane_defer),
          .tag_drop        (tag_drop),
          .freeze          (freeze_reg),
          .go              (go),
          .release_go      (release_pending_reg),
          .prog            (prog_reg),
          .bg_count        (cfg_bg_count),
          .bg_list         (cfg_bg_list),
          .lfsr_seed       (cfg_lfsr_seed),
          .topo            (cfg_topo[`SMB_SHAPE_C*TOPO_W+:TOPO_W]),
          .margin_mask     (start_margin),
          .margin          (cfg_margin[`SMB_SHAPE_C*MARGIN_W+:MARGIN_W]),
          .margin_gap      (cfg_margin_gap),
          .fetch_req       (fetch_req[`SMB_SHAPE_C]),
          .fetch_addr      (fetch_addr[`SMB_SHAPE_C*PW+:PW]),
          .fetch_grant     (fetch_grant[`SMB_SHAPE_C]),
          .fetch_rdata     (ram_rd_data),
          .m_lane_valid    (m_lane_c_valid),
          .m_lane_we       (m_lane_c_we),
          .m_lane_spare    (m_lane_c_spare),
          .m_lane_addr     (m_lane_c_addr),
          .m_lane_lfsr_sel (m_lane_c_lfsr_sel),
          .m_lane_x_even   (m_lane_c_x_even),
          .m_lane_x_odd    (m_lane_c_x_odd),
          .m_lane_lfsr     (m_lane_c_lfsr),
          .m_lane_tp       (m_lane_c_tp),
          .m_lane_sig_load (m_lane_c_sig_load),
          .m_lane_sig_check(m_lane_c_sig_check),
          .m_lane_ecc      (lane_ecc),
          .m_lane_ecc_corr (lane_ecc_corr),
          .m_lane_chk      (lane_chk),
          .m_lane_rd_en    (m_lane_c_rd_en),
          .m_lane_rd_addr  (m_lane_c_rd_addr),
          .m_lane_rd_x_even(m_lane_c_rd_x_even),
          .m_lane_rd_x_odd (m_lane_c_rd_x_odd),
          .m_lane_mgn_set  (m_lane_c_mgn_set),
          .m_lane_mgn_exit (m_lane_c_mgn_exit),
          .m_lane_mgn_end  (m_lane_c_mgn_end),
          .m_lane_mgn_value(m_lane_c_mgn_value),
          .m_lane_mgn_step (m_lane_c_mgn_step),
          .m_tag_valid     (m_tag_c_valid),
          .m_tag_step      (m_tag_c_step),
          .m_tag_pass      (m_tag_c_pass),
          .m_tag_bg        (m_tag_c_bg),
          .m_tag_instr     (m_tag_c_instr),
          .m_tag_op        (m_tag_c_op),
          .m_tag_addr      (m_tag_c_addr),
          .in_test         (lane_in_test[`SMB_SHAPE_C]),
          .deferred        (lane_deferred[`SMB_SHAPE_C]),
          .rule_error      (lane_rule_error[`SMB_SHAPE_C]),
          .waiting         (lane_waiting[`SMB_SHAPE_C]),
          .finished        (lane_finished[`SMB_SHAPE_C]),
          .pin_end         (lane_pin_end[`SMB_SHAPE_C]),
          .drained         (lane_drained[`SMB_SHAPE_C])
      );
    end else begin : g_no_lane_c
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MARGIN_W-1:0] unused_margin = cfg_margin[`SMB_SHAPE_C*MARGIN_W+:MARGIN_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign m_lane_c_valid                  = 1'b0;
      assign m_lane_c_we                     = 1'b0;
      assign m_lane_c_spare                  = 1'b0;
      assign m_lane_c_addr                   = {`SMB_C_ADDR_W{1'b0}};
      assign m_lane_c_lfsr_sel               = 1'b0;
      assign m_lane_c_x_even                 = 1'b0;
      assign m_lane_c_x_odd                  = 1'b0;
      assign m_lane_c_lfsr                   = {`SMB_LFSR_W{1'b0}};
      assign m_lane_c_tp                     = 1'b0;
      assign m_lane_c_sig_load               = 1'b0;
      assign m_lane_c_sig_check              = 1'b0;
      assign m_lane_c_rd_en                  = 1'b0;
      assign m_lane_c_rd_addr                = {`SMB_C_ADDR_W{1'b0}};
      assign m_lane_c_rd_x_even              = 1'b0;
      assign m_lane_c_rd_x_odd               = 1'b0;
      assign m_lane_c_mgn_set                = 1'b0;
      assign m_lane_c_mgn_exit               = 1'b0;
      assign m_lane_c_mgn_end                = 1'b0;
      assign m_lane_c_mgn_value              = {`SMB_MARGIN_W{1'b0}};
      assign m_lane_c_mgn_step               = {`SMB_STEP_W{1'b0}};
      assign m_tag_c_valid                   = 1'b0;
      assign m_tag_c_step                    = {`SMB_STEP_W{1'b0}};
      assign m_tag_c_pass                    = 1'b0;
      assign m_tag_c_bg                      = {`SMB_BG_IDX_W{1'b0}};
      assign m_tag_c_instr                   = {`SMB_UC_ADDR_W{1'b0}};
      assign m_tag_c_op                      = {`SMB_OP_IDX_W{1'b0}};
      assign m_tag_c_addr                    = {`SMB_C_ADDR_W{1'b0}};
      assign fetch_req[`SMB_SHAPE_C]         = 1'b0;
      assign fetch_addr[`SMB_SHAPE_C*PW+:PW] = {PW{1'b0}};
      assign lane_waiting[`SMB_SHAPE_C]      = 1'b0;
      assign lane_in_test[`SMB_SHAPE_C]      = 1'b0;
      assign lane_deferred[`SMB_SHAPE_C]     = 1'b0;
      assign lane_rule_error[`SMB_SHAPE_C]   = 1'b0;
      assign lane_finished[`SMB_SHAPE_C]     = 1'b0;
      assign lane_pin_end[`SMB_SHAPE_C]      = 1'b0;
      assign lane_drained[`SMB_SHAPE_C]      = 1'b0;
    end
  endgenerate

  generate
    if (LANES[`SMB_SHAPE_D]) begin : g_lane_d
      // one read port, so no concurrent read, and never transparent
      /* verilator lint_off UNUSEDSIGNAL */
      wire                        rd_en;
      wire [   `SMB_D_ADDR_W-1:0] rd_addr;
      wire                        rd_x_even;
      wire                        rd_x_odd;
      wire                        lane_tp;
      wire                        sig_load;
      wire                        sig_check;
      wire                        lane_ecc;
      wire                        lane_ecc_corr;
      wire [`SMB_ECC_CHECK_W-1:0] lane_chk;
      /* verilator lint_on UNUSEDSIGNAL */

      smb_ctrl_lane #(
          .ADDR_W        (`SMB_D_ADDR_W),
          .COL_BITS      (`SMB_D_COL_BITS),
          .HAS_SPARE     (0),
          .SPARE_ROW_BITS(0),
          .BG_LIST_W     (BG_LIST_W)
      ) u_lane_d (
          .clk             (clk),
          .rst_n           (rst_n),
          .init            (start_accept),
          .lane_en         (start_lane_en[`SMB_SHAPE_D]),
          .transparent     (1'b0),
          .ecc             (1'b0),
          .ecc_corr        (1'b0),
          .abort           (lane_abort),
          .defer           (lane_defer),
          .tag_drop        (tag_drop),
          .freeze          (freeze_reg),
          .go              (go),
          .release_go      (release_pending_reg),
          .prog            (prog_reg),
          .bg_count        (cfg_bg_count),
          .bg_list         (cfg_bg_list),
          .lfsr_seed       (cfg_lfsr_seed),
          .topo            (cfg_topo[`SMB_SHAPE_D*TOPO_W+:TOPO_W]),
          .margin_mask     (start_margin),
          .margin          (cfg_margin[`SMB_SHAPE_D*MARGIN_W+:MARGIN_W]),
          .margin_gap      (cfg_margin_gap),
          .fetch_req       (fetch_req[`SMB_SHAPE_D]),
          .fetch_addr      (fetch_addr[`SMB_SHAPE_D*PW+:PW]),
          .fetch_grant     (fetch_grant[`SMB_SHAPE_D]),
          .fetch_rdata     (ram_rd_data),
          .m_lane_valid    (m_lane_d_valid),
          .m_lane_we       (m_lane_d_we),
          .m_lane_spare    (m_lane_d_spare),
          .m_lane_addr     (m_lane_d_addr),
          .m_lane_lfsr_sel (m_lane_d_lfsr_sel),
          .m_lane_x_even   (m_lane_d_x_even),
          .m_lane_x_odd    (m_lane_d_x_odd),
          .m_lane_lfsr     (m_lane_d_lfsr),
          .m_lane_tp       (lane_tp),
          .m_lane_sig_load (sig_load),
          .m_lane_sig_check(sig_check),
          .m_lane_ecc      (lane_ecc),
          .m_lane_ecc_corr (lane_ecc_corr),
          .m_lane_chk      (lane_chk),
          .m_lane_rd_en    (rd_en),
          .m_lane_rd_addr  (rd_addr),
          .m_lane_rd_x_even(rd_x_even),
          .m_lane_rd_x_odd (rd_x_odd),
          .m_lane_mgn_set  (m_lane_d_mgn_set),
          .m_lane_mgn_exit (m_lane_d_mgn_exit),
          .m_lane_mgn_end  (m_lane_d_mgn_end),
          .m_lane_mgn_value(m_lane_d_mgn_value),
          .m_lane_mgn_step (m_lane_d_mgn_step),
          .m_tag_valid     (m_tag_d_valid),
          .m_tag_step      (m_tag_d_step),
          .m_tag_pass      (m_tag_d_pass),
          .m_tag_bg        (m_tag_d_bg),
          .m_tag_instr     (m_tag_d_instr),
          .m_tag_op        (m_tag_d_op),
          .m_tag_addr      (m_tag_d_addr),
          .in_test         (lane_in_test[`SMB_SHAPE_D]),
          .deferred        (lane_deferred[`SMB_SHAPE_D]),
          .rule_error      (lane_rule_error[`SMB_SHAPE_D]),
          .waiting         (lane_waiting[`SMB_SHAPE_D]),
          .finished        (lane_finished[`SMB_SHAPE_D]),
          .pin_end         (lane_pin_end[`SMB_SHAPE_D]),
          .drained         (lane_drained[`SMB_SHAPE_D])
      );
    end else begin : g_no_lane_d
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MARGIN_W-1:0] unused_margin = cfg_margin[`SMB_SHAPE_D*MARGIN_W+:MARGIN_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign m_lane_d_valid                  = 1'b0;
      assign m_lane_d_we                     = 1'b0;
      assign m_lane_d_spare                  = 1'b0;
      assign m_lane_d_addr                   = {`SMB_D_ADDR_W{1'b0}};
      assign m_lane_d_lfsr_sel               = 1'b0;
      assign m_lane_d_x_even                 = 1'b0;
      assign m_lane_d_x_odd                  = 1'b0;
      assign m_lane_d_lfsr                   = {`SMB_LFSR_W{1'b0}};
      assign m_lane_d_mgn_set                = 1'b0;
      assign m_lane_d_mgn_exit               = 1'b0;
      assign m_lane_d_mgn_end                = 1'b0;
      assign m_lane_d_mgn_value              = {`SMB_MARGIN_W{1'b0}};
      assign m_lane_d_mgn_step               = {`SMB_STEP_W{1'b0}};
      assign m_tag_d_valid                   = 1'b0;
      assign m_tag_d_step                    = {`SMB_STEP_W{1'b0}};
      assign m_tag_d_pass                    = 1'b0;
      assign m_tag_d_bg                      = {`SMB_BG_IDX_W{1'b0}};
      assign m_tag_d_instr                   = {`SMB_UC_ADDR_W{1'b0}};
      assign m_tag_d_op                      = {`SMB_OP_IDX_W{1'b0}};
      assign m_tag_d_addr                    = {`SMB_D_ADDR_W{1'b0}};
      assign fetch_req[`SMB_SHAPE_D]         = 1'b0;
      assign fetch_addr[`SMB_SHAPE_D*PW+:PW] = {PW{1'b0}};
      assign lane_waiting[`SMB_SHAPE_D]      = 1'b0;
      assign lane_in_test[`SMB_SHAPE_D]      = 1'b0;
      assign lane_deferred[`SMB_SHAPE_D]     = 1'b0;
      assign lane_rule_error[`SMB_SHAPE_D]   = 1'b0;
      assign lane_finished[`SMB_SHAPE_D]     = 1'b0;
      assign lane_pin_end[`SMB_SHAPE_D]      = 1'b0;
      assign lane_drained[`SMB_SHAPE_D]      = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Microcode read port
  // --------------------------------------------------------------------------
  // Built-in programs read the constant table of each lane, so every request
  // is granted. In the prime cycles all lanes ask for the same word and share
  // one read. Otherwise one lane is served per cycle in round robin.
  reg [NL-1:0] rr_above_reg;
  reg [PW-1:0] grant_addr;

  integer lane;

  // lanes above the last grant go first, then the rest from lane 0
  wire [NL-1:0] req_above = fetch_req & rr_above_reg;
  wire [NL-1:0] req_pick = (|req_above) ? req_above : fetch_req;
  wire [NL-1:0] rr_grant = {
    req_pick[3] & ~|req_pick[2:0],
    req_pick[2] & ~|req_pick[1:0],
    req_pick[1] & ~req_pick[0],
    req_pick[0]
  };

  // The lanes ignore a grant while frozen, so the freeze only gates the read
  // enable and stays off the address path.
  assign fetch_grant = (~prog_user | prime_phase) ? fetch_req : rr_grant;

  always @* begin
    grant_addr = {PW{1'b0}};
    for (lane = 0; lane < NL; lane = lane + 1) begin
      if (fetch_grant[lane]) begin
        grant_addr = grant_addr | fetch_addr[lane*PW+:PW];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_above_reg <= {NL{1'b0}};
    end else if (start_accept) begin
      rr_above_reg <= {NL{1'b0}};
    end else if (prog_user & ~prime_phase & ~freeze_reg & (|fetch_req)) begin
      rr_above_reg <= {|rr_grant[2:0], |rr_grant[1:0], rr_grant[0], 1'b0};
    end
  end

  wire          fetch_read = busy_reg & prog_user & ~freeze_reg & (|fetch_grant);
  wire          ram_rd_en = busy_reg ? fetch_read : ucode_rd_en;
  wire [PW-1:0] ram_rd_addr = busy_reg ? grant_addr : ucode_rd_addr;

  smb_ram_1r1w #(
      .DEPTH (`SMB_UC_DEPTH),
      .ADDR_W(PW),
      .DATA_W(UW)
  ) u_ucode (
      .clk    (clk),
      .wr_en  (ucode_wr_en),
      .wr_addr(ucode_wr_addr),
      .wr_data(ucode_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  assign ucode_rd_data = ram_rd_data;

  // --------------------------------------------------------------------------
  // Wait for release
  // --------------------------------------------------------------------------
  // Paused also waits for the operations ahead of the wait to clear the
  // macro pins, so software never sees paused with an operation still due.
  wire lanes_blocked = ((active_reg & ~(lane_waiting | lane_finished)) == {NL{1'b0}});
  wire paused_now    = busy_reg & ~release_pending_reg & (|(active_reg & lane_waiting)) &
                       lanes_blocked & lanes_drained;

  // A release is kept until the lanes leave the wait, because a frozen lane
  // cannot act on it in the cycle it arrives.
  always @(posedge clk) begin
    if (!rst_n) begin
      release_pending_reg <= 1'b0;
    end else if (abort | start_accept) begin
      release_pending_reg <= 1'b0;
    end else if (cmd_release & paused_now) begin
      release_pending_reg <= 1'b1;
    end else if (~freeze_reg) begin
      release_pending_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Completion
  // --------------------------------------------------------------------------
  wire [NL-1:0] finished_next = pin_finished_reg | lane_pin_end;
  wire          all_finished_next = ((active_reg & ~finished_next) == {NL{1'b0}});
  wire          finish_event = busy_reg & ~all_finished_reg & all_finished_next;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg       <= {NL{1'b0}};
      pin_finished_reg <= {NL{1'b0}};
      all_finished_reg <= 1'b0;
      done_pipe_reg    <= {DONE_STAGES{1'b0}};
    end else if (abort_act) begin
      all_finished_reg <= 1'b0;
      done_pipe_reg    <= {DONE_STAGES{1'b0}};
    end else if (start_accept) begin
      active_reg       <= start_lane_en & LANES;
      pin_finished_reg <= {NL{1'b0}};
      all_finished_reg <= 1'b0;
      done_pipe_reg    <= {DONE_STAGES{1'b0}};
    end else begin
      if (busy_reg) begin
        pin_finished_reg <= finished_next & active_reg;
        all_finished_reg <= all_finished_next;
      end
      done_pipe_reg <= {done_pipe_reg[DONE_STAGES-2:0], finish_event | rule_stop};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      done_wait_reg <= 1'b0;
    end else if (abort_act | start_accept) begin
      done_wait_reg <= 1'b0;
    end else begin
      done_wait_reg <= done_due & done_busy;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy = busy_reg;
  assign done = done_pulse;
  assign error = done_pulse & error_reg;
  assign defer = defer_now;
  assign lanes_end = done_pipe_reg[LANES_END_STAGE] & ~error_reg;
  assign paused = paused_now;
  assign frozen = freeze_reg;

  assign status[`SMB_CST_LANE_ACTIVE_HI:`SMB_CST_LANE_ACTIVE_LO] = active_reg;
  assign status[`SMB_CST_LANE_DONE_HI:`SMB_CST_LANE_DONE_LO] = pin_finished_reg;
  assign status[`SMB_CST_BUSY] = busy_reg;
  assign status[`SMB_CST_PAUSED] = paused_now;
  assign status[`SMB_CST_FROZEN] = freeze_reg;
  assign status[CST_SPARE_HI:CST_SPARE_LO] = {CST_SPARE_W{1'b0}};
  assign status[`SMB_CST_GROUP_HI:`SMB_CST_GROUP_LO] = group_reg;

endmodule
