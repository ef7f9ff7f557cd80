// ============================================================================
// smb_diag_log.v : diagnostic log with stop, credits and bitmap stream
// ============================================================================
`include "smb_defs.vh"
`include "smb_regs.vh"

module smb_diag_log #(
    parameter NUM_CTRL = `SMB_NUM_CTRL,
    parameter NUM_A    = `SMB_FULL_NUM_A,
    parameter NUM_B    = `SMB_FULL_NUM_B,
    parameter NUM_C    = `SMB_FULL_NUM_C,
    parameter NUM_D    = `SMB_FULL_NUM_D
) (
    input  wire                                             clk,
    input  wire                                             rst_n,
    // block port
    input  wire                                             blk_req,
    input  wire                                             blk_write,
    input  wire [                      `SMB_BLK_ADDR_W-1:0] blk_addr,
    input  wire [                                     31:0] blk_wdata,
    input  wire [                                      3:0] blk_wstrb,
    input  wire                                             blk_lock,
    output wire                                             blk_err,
    output wire [                                     31:0] blk_rdata,
    // run control
    input  wire                                             run_invoke,
    input  wire                                             run_abort,
    input  wire [                             NUM_CTRL-1:0] cmd_resume,
    input  wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_test_sel,
    input  wire [(NUM_A+NUM_B+NUM_C+NUM_D)*`SMB_CTRL_W-1:0] inst_ctrl_sel,
    // lane bus reads, shape s of controller c at bit s*NUM_CTRL+c
    input  wire [             `SMB_NUM_SHAPES*NUM_CTRL-1:0] lane_rd,
    // fails in the dynamic fail cycle
    input  wire [              NUM_A+NUM_B+NUM_C+NUM_D-1:0] inst_dyn_fail,
    input  wire [                 NUM_A*`SMB_A_MACRO_W-1:0] fail_vec_a,
    input  wire [                 NUM_B*`SMB_B_MACRO_W-1:0] fail_vec_b,
    input  wire [       `SMB_SLOTS(NUM_C)*`SMB_C_DATA_W-1:0] fail_vec_c,
    input  wire [       `SMB_SLOTS(NUM_D)*`SMB_D_DATA_W-1:0] fail_vec_d,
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
    // controllers
    output wire [                             NUM_CTRL-1:0] log_hold,
    output wire [                             NUM_CTRL-1:0] log_stopped,
    // scheduler
    output wire                                             log_busy,
    // bitmap stream
    output wire                                             m_bitmap_tvalid,
    input  wire                                             m_bitmap_tready,
    output wire [                        `SMB_BITMAP_W-1:0] m_bitmap_tdata,
    output wire                                             m_bitmap_tlast
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam NI = NUM_A + NUM_B + NUM_C + NUM_D;
  localparam NC = NUM_CTRL;
  localparam NS = `SMB_NUM_SHAPES;
  localparam CW = `SMB_CTRL_W;
  localparam INST_W = `SMB_INST_W;

  localparam FIRST_C = NUM_A + NUM_B;
  localparam FIRST_D = NUM_A + NUM_B + NUM_C;

  localparam [INST_W-1:0] BASE_B = NUM_A[INST_W-1:0];
  localparam [INST_W-1:0] BASE_C = FIRST_C[INST_W-1:0];
  localparam [INST_W-1:0] BASE_D = FIRST_D[INST_W-1:0];

  localparam DEPTH = `SMB_LOG_DEPTH;
  localparam PTR_W = 5;
  localparam COUNT_W = `SMB_LOG_COUNT_W;
  localparam OVF_W = `SMB_OVERFLOW_W;
  localparam STOP_W = `SMB_STOP_COUNT_W;
  localparam HEAD_W = `SMB_BITMAP_BEATS * `SMB_BITMAP_W;

  // stored record: step, failing bits, tag, controller and instance
  localparam REC_W = `SMB_STEP_W + `SMB_FAIL_VEC_W + `SMB_ADDR_MAX_W + `SMB_OP_IDX_W +
                     `SMB_UC_ADDR_W + `SMB_BG_IDX_W + 1 + CW + INST_W;

  // A read on the lane bus in cycle t is at the pins in t+1, its fail pulses
  // in t+4 and the fail tree offers its record for the write in t+6.
  localparam TREE_LATENCY = 2;
  localparam CREDIT_WINDOW = 1 + `SMB_FAIL_DELAY + TREE_LATENCY;
  localparam FLIGHT_W = 3;

  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH;
  localparam [COUNT_W:0] CREDIT_LIMIT = DEPTH;

  // ==========================================================================
  // Registers
  // ==========================================================================
  wire [        1:0] cfg_mode;
  wire [ INST_W-1:0] cfg_diag_inst;
  wire [ STOP_W-1:0] cfg_stop_count;
  wire               pop_req;
  wire               clear_req;

  reg  [COUNT_W-1:0] count_reg;
  reg  [  OVF_W-1:0] overflow_reg;
  reg                ovf_sat_reg;
  reg  [     NC-1:0] stopped_reg;
  wire [ HEAD_W-1:0] head_record;

  smb_log_regs #(
      .NUM_CTRL(NC),
      .NUM_INST(NI)
  ) u_log_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .blk_req       (blk_req),
      .blk_write     (blk_write),
      .blk_addr      (blk_addr),
      .blk_wdata     (blk_wdata),
      .blk_wstrb     (blk_wstrb),
      .blk_lock      (blk_lock),
      .blk_err       (blk_err),
      .blk_rdata     (blk_rdata),
      .cfg_mode      (cfg_mode),
      .cfg_diag_inst (cfg_diag_inst),
      .cfg_stop_count(cfg_stop_count),
      .pop_req       (pop_req),
      .clear_req     (clear_req),
      .log_count     (count_reg),
      .log_overflow  (overflow_reg),
      .log_ovf_sat   (ovf_sat_reg),
      .log_stopped   (stopped_reg),
      .log_hold      (log_hold),
      .head_record   (head_record)
  );

  wire             count_mode = (cfg_mode == `SMB_LOG_MODE_COUNT);
  wire             diag_mode = ~count_mode;
  wire             stream_mode = (cfg_mode == `SMB_LOG_MODE_STREAM);

  // ==========================================================================
  // Diagnosis instance
  // ==========================================================================
  // The configuration is locked during a run, so these lag it by one cycle.
  reg  [   NI-1:0] elig_mask_reg;
  reg  [   CW-1:0] owner_reg;
  reg  [NS*NC-1:0] lane_sel_reg;
  reg              credit_on_reg;

  wire [   NI-1:0] diag_onehot = {{(NI - 1) {1'b0}}, 1'b1} << cfg_diag_inst;
  wire [   CW-1:0] owner_next = inst_ctrl_sel[cfg_diag_inst*CW+:CW];
  wire [   NC-1:0] owner_onehot = {{(NC - 1) {1'b0}}, 1'b1} << owner_reg;
  reg  [   NS-1:0] diag_shape;

  always @(*) begin
    diag_shape = {NS{1'b0}};
    if (cfg_diag_inst < BASE_B) begin
      diag_shape[`SMB_SHAPE_A] = 1'b1;
    end else if (cfg_diag_inst < BASE_C) begin
      diag_shape[`SMB_SHAPE_B] = 1'b1;
    end else if (cfg_diag_inst < BASE_D) begin
      diag_shape[`SMB_SHAPE_C] = 1'b1;
    end else begin
      diag_shape[`SMB_SHAPE_D] = 1'b1;
    end
  end

  always @(posedge clk) begin : diag_select
    integer s;
    if (!rst_n) begin
      elig_mask_reg <= {NI{1'b0}};
      owner_reg     <= {CW{1'b0}};
      lane_sel_reg  <= {(NS * NC) {1'b0}};
      credit_on_reg <= 1'b0;
    end else begin
      elig_mask_reg <= count_mode ? {NI{1'b1}} : diag_onehot;
      owner_reg     <= owner_next;
      for (s = 0; s < NS; s = s + 1) begin
        lane_sel_reg[s*NC+:NC] <= {NC{diag_shape[s]}} & ({{(NC - 1) {1'b0}}, 1'b1} << owner_next);
      end
      credit_on_reg <= diag_mode & (|(inst_test_sel & diag_onehot)) & ~run_abort;
    end
  end

  // ==========================================================================
  // Fail tree
  // ==========================================================================
  wire                       rec_valid;
  wire [         INST_W-1:0] rec_inst;
  wire [             CW-1:0] rec_ctrl;
  wire [    `SMB_STEP_W-1:0] rec_step;
  wire                       rec_pass;
  wire [  `SMB_BG_IDX_W-1:0] rec_bg;
  wire [ `SMB_UC_ADDR_W-1:0] rec_instr;
  wire [  `SMB_OP_IDX_W-1:0] rec_op;
  wire [`SMB_ADDR_MAX_W-1:0] rec_addr;
  wire [`SMB_FAIL_VEC_W-1:0] rec_bits;
  wire [        COUNT_W-1:0] fail_total;
  wire                       tree_busy;

  smb_fail_tree #(
      .NUM_CTRL(NC),
      .NUM_A   (NUM_A),
      .NUM_B   (NUM_B),
      .NUM_C   (NUM_C),
      .NUM_D   (NUM_D)
  ) u_fail_tree (
      .clk          (clk),
      .rst_n        (rst_n),
      .elig_mask    (elig_mask_reg),
      .fail         (inst_dyn_fail),
      .fail_vec_a   (fail_vec_a),
      .fail_vec_b   (fail_vec_b),
      .fail_vec_c   (fail_vec_c),
      .fail_vec_d   (fail_vec_d),
      .inst_ctrl_sel(inst_ctrl_sel),
      .tag_a_step   (tag_a_step),
      .tag_a_pass   (tag_a_pass),
      .tag_a_bg     (tag_a_bg),
      .tag_a_instr  (tag_a_instr),
      .tag_a_op     (tag_a_op),
      .tag_a_addr   (tag_a_addr),
      .tag_b_step   (tag_b_step),
      .tag_b_pass   (tag_b_pass),
      .tag_b_bg     (tag_b_bg),
      .tag_b_instr  (tag_b_instr),
      .tag_b_op     (tag_b_op),
      .tag_b_addr   (tag_b_addr),
      .tag_c_step   (tag_c_step),
      .tag_c_pass   (tag_c_pass),
      .tag_c_bg     (tag_c_bg),
      .tag_c_instr  (tag_c_instr),
      .tag_c_op     (tag_c_op),
      .tag_c_addr   (tag_c_addr),
      .sig_step     (sig_step),
      .rec_valid    (rec_valid),
      .rec_inst     (rec_inst),
      .rec_ctrl     (rec_ctrl),
      .rec_step     (rec_step),
      .rec_pass     (rec_pass),
      .rec_bg       (rec_bg),
      .rec_instr    (rec_instr),
      .rec_op       (rec_op),
      .rec_addr     (rec_addr),
      .rec_bits     (rec_bits),
      .fail_total   (fail_total),
      .busy         (tree_busy)
  );

  // A fail in the record stage is written or counted by the next edge, in
  // time for a done that rises there.
  assign log_busy = (|inst_dyn_fail) | tree_busy;

  wire [REC_W-1:0] record = {
    rec_step, rec_bits, rec_addr, rec_op, rec_instr, rec_bg, rec_pass, rec_ctrl, rec_inst
  };

  // ==========================================================================
  // Record store
  // ==========================================================================
  reg [PTR_W-1:0] head_ptr_reg;
  reg [PTR_W-1:0] head_succ_reg;
  reg [PTR_W-1:0] tail_ptr_reg;
  reg bypass_valid_reg;
  reg [REC_W-1:0] bypass_data_reg;
  wire [REC_W-1:0] ram_rd_data;
  wire stream_pop;

  wire log_empty = (count_reg == {COUNT_W{1'b0}});
  wire log_full = (count_reg == FULL_COUNT);
  wire clear_now = clear_req | run_invoke;
  wire pop_now = (pop_req | stream_pop) & ~log_empty & ~clear_now;

  // A write and a pop in one cycle both act, so a full log takes the record
  // when its oldest entry leaves in the same cycle.
  wire wr_if_pop = rec_valid;
  wire wr_if_stay = rec_valid & ~log_full;
  wire wr_en = (pop_now ? wr_if_pop : wr_if_stay) & ~clear_now;

  // Every register that follows the pop takes a value prepared for both pop
  // cases and the pop picks it last, which keeps the adders off the write
  // enable. The pop also selects the store's read address, so the successor
  // of the head is kept ready in a register.
  wire [PTR_W-1:0] head_ptr_next = clear_now ? {PTR_W{1'b0}} : pop_now ? head_succ_reg : head_ptr_reg;

  wire [  PTR_W-1:0] tail_inc = tail_ptr_reg + {{(PTR_W - 1) {1'b0}}, 1'b1};
  wire [  PTR_W-1:0] tail_if_pop = wr_if_pop ? tail_inc : tail_ptr_reg;
  wire [  PTR_W-1:0] tail_if_stay = wr_if_stay ? tail_inc : tail_ptr_reg;
  wire [  PTR_W-1:0] tail_ptr_next = clear_now ? {PTR_W{1'b0}} : pop_now ? tail_if_pop : tail_if_stay;

  // A pop with a write keeps the count, a pop alone lowers it.
  wire [COUNT_W-1:0] count_inc = count_reg + {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_dec = count_reg - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] count_if_pop = wr_if_pop ? count_reg : count_dec;
  wire [COUNT_W-1:0] count_if_stay = wr_if_stay ? count_inc : count_reg;
  wire [COUNT_W-1:0] count_next = clear_now ? {COUNT_W{1'b0}} : pop_now ? count_if_pop : count_if_stay;

  // A clear writes nothing, so the bypass stays empty.
  wire bypass_if_pop = wr_if_pop & (tail_ptr_reg == head_succ_reg);
  wire bypass_if_stay = wr_if_stay & (tail_ptr_reg == head_ptr_reg);
  wire bypass_next = ~clear_now & (pop_now ? bypass_if_pop : bypass_if_stay);

  always @(posedge clk) begin
    if (!rst_n) begin
      head_ptr_reg     <= {PTR_W{1'b0}};
      head_succ_reg    <= {{(PTR_W - 1) {1'b0}}, 1'b1};
      tail_ptr_reg     <= {PTR_W{1'b0}};
      count_reg        <= {COUNT_W{1'b0}};
      bypass_valid_reg <= 1'b0;
    end else begin
      head_ptr_reg  <= head_ptr_next;
      head_succ_reg <= head_ptr_next + {{(PTR_W - 1) {1'b0}}, 1'b1};
      tail_ptr_reg  <= tail_ptr_next;
      count_reg        <= count_next;
      bypass_valid_reg <= bypass_next;
    end
  end

  // The store reads the next head every cycle. A record written into the
  // head slot at that edge reads back old data, so it is taken from the
  // bypass register for one cycle.
  always @(posedge clk) begin
    if (wr_en) begin
      bypass_data_reg <= record;
    end
  end

  smb_ram_1r1w #(
      .DEPTH (DEPTH),
      .ADDR_W(PTR_W),
      .DATA_W(REC_W)
  ) u_store (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(tail_ptr_reg),
      .wr_data(record),
      .rd_en  (1'b1),
      .rd_addr(head_ptr_next),
      .rd_data(ram_rd_data)
  );

  assign head_record = {
    {(HEAD_W - REC_W) {1'b0}}, bypass_valid_reg ? bypass_data_reg : ram_rd_data
  };

  // ==========================================================================
  // Overflow count
  // ==========================================================================
  // Every fail of a cycle that is not written is counted one cycle later.
  reg  [COUNT_W-1:0] ovf_add_reg;

  // The register is cleared with the log, so only the pop picks here.
  wire [COUNT_W-1:0] fail_less = fail_total - {{(COUNT_W - 1) {1'b0}}, 1'b1};
  wire [COUNT_W-1:0] ovf_if_pop = wr_if_pop ? fail_less : fail_total;
  wire [COUNT_W-1:0] ovf_if_stay = wr_if_stay ? fail_less : fail_total;
  wire [COUNT_W-1:0] ovf_add = pop_now ? ovf_if_pop : ovf_if_stay;
  wire [    OVF_W:0] ovf_sum = {1'b0, overflow_reg} + {{(OVF_W + 1 - COUNT_W) {1'b0}}, ovf_add_reg};
  wire               ovf_carry = ovf_sum[OVF_W];

  always @(posedge clk) begin
    if (!rst_n || clear_now) begin
      ovf_add_reg  <= {COUNT_W{1'b0}};
      overflow_reg <= {OVF_W{1'b0}};
      ovf_sat_reg  <= 1'b0;
    end else begin
      ovf_add_reg  <= ovf_add;
      overflow_reg <= ovf_carry ? {OVF_W{1'b1}} : ovf_sum[OVF_W-1:0];
      ovf_sat_reg  <= ovf_sat_reg | ovf_carry | (&ovf_sum[OVF_W-1:0]);
    end
  end

  // ==========================================================================
  // Stop on the Nth fail
  // ==========================================================================
  reg [STOP_W-1:0] stop_cnt_reg;
  reg [NC-1:0] stop_reg;
  reg [NC-1:0] stop_age_reg;

  wire resume_any = |cmd_resume;
  wire diag_write = wr_en & diag_mode;
  wire [STOP_W-1:0] stop_base = resume_any ? {STOP_W{1'b0}} : stop_cnt_reg;
  wire [STOP_W-1:0] stop_inc = stop_base + {{(STOP_W - 1) {1'b0}}, 1'b1};
  wire stop_sat = &stop_base;
  wire stop_hit = diag_write & (cfg_stop_count != {STOP_W{1'b0}}) & (stop_inc == cfg_stop_count);
  wire [NC-1:0] stop_end = cmd_resume | {NC{run_abort | run_invoke}};

  always @(posedge clk) begin
    if (!rst_n || run_invoke) begin
      stop_cnt_reg <= {STOP_W{1'b0}};
    end else if (diag_write & ~stop_sat) begin
      stop_cnt_reg <= stop_inc;
    end else begin
      stop_cnt_reg <= stop_base;
    end
  end

  // STOPPED waits until the last operation that passed the freeze has left
  // the pins and every diagnosis read in flight has been logged or passed.
  // A fail logged after RESUME would otherwise count towards the next stop.
  wire flight_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      stop_reg     <= {NC{1'b0}};
      stop_age_reg <= {NC{1'b0}};
      stopped_reg  <= {NC{1'b0}};
    end else begin
      stop_reg     <= (stop_reg & ~stop_end) |
                      ({NC{stop_hit & ~run_abort & ~run_invoke}} & owner_onehot);
      stop_age_reg <= stop_reg & ~stop_end;
      stopped_reg  <= stop_age_reg & stop_reg & ~stop_end & {NC{flight_clear}};
    end
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Reads of the diagnosis instance stay in flight for the window between
  // the lane bus and the log write. The owning controller is held while the
  // free entries cannot take every read in flight, the read on the lane bus
  // now and the one the freeze can no longer stop.
  reg [CREDIT_WINDOW-1:0] issue_hist_reg;
  reg [FLIGHT_W-1:0] in_flight_reg;

  wire issue = credit_on_reg & (|(lane_rd & lane_sel_reg));
  wire [        COUNT_W:0] credit_need = {1'b0, count_reg} +
                                         {{(COUNT_W + 1 - FLIGHT_W) {1'b0}}, in_flight_reg} +
                                         {{COUNT_W{1'b0}}, issue};
  wire credit_hold = credit_on_reg & ~run_abort & (credit_need >= CREDIT_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_hist_reg <= {CREDIT_WINDOW{1'b0}};
      in_flight_reg  <= {FLIGHT_W{1'b0}};
    end else begin
      issue_hist_reg <= {issue_hist_reg[CREDIT_WINDOW-2:0], issue};
      in_flight_reg  <= in_flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} -
                        {{(FLIGHT_W - 1) {1'b0}}, issue_hist_reg[CREDIT_WINDOW-1]};
    end
  end

  assign flight_clear = (in_flight_reg == {FLIGHT_W{1'b0}}) & ~issue;

  assign log_hold     = stop_reg | ({NC{credit_hold}} & owner_onehot);
  assign log_stopped  = stopped_reg;

  // ==========================================================================
  // Bitmap stream
  // ==========================================================================
  smb_bitmap_stream u_bitmap_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (stream_mode),
      .clear          (clear_now),
      .rec_valid      (~log_empty),
      .rec_data       (head_record),
      .rec_pop        (stream_pop),
      .m_bitmap_tvalid(m_bitmap_tvalid),
      .m_bitmap_tready(m_bitmap_tready),
      .m_bitmap_tdata (m_bitmap_tdata),
      .m_bitmap_tlast (m_bitmap_tlast)
  );

endmodule
