// ============================================================================
// smb_sequencer.v : lane program counter, prefetch queue and execution
// ============================================================================
`include "smb_defs.vh"

module smb_sequencer #(
    parameter ADDR_W    = 13,
    parameter HAS_SPARE = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // run control
    input  wire                      init,
    input  wire                      lane_en,
    input  wire                      transparent,
    input  wire                      abort,
    input  wire                      defer,
    input  wire                      stall,
    input  wire                      go,
    input  wire                      release_go,
    input  wire [   `SMB_PROG_W-1:0] prog,
    input  wire [   `SMB_BG_IDX_W:0] bg_count,
    input  wire [        ADDR_W-1:0] word_last_main,
    input  wire [        ADDR_W-1:0] word_last_spare,
    // instruction fetch
    output wire                      fetch_req,
    output wire [`SMB_UC_ADDR_W-1:0] fetch_addr,
    input  wire                      fetch_grant,
    input  wire [     `SMB_UC_W-1:0] fetch_rdata,
    // margin sweep steps
    input  wire                      step_more,
    input  wire                      gap_hold,
    output wire                      advance,
    output wire                      step_sent,
    output wire                      step_load,
    output wire                      step_end,
    // operation of this cycle
    output wire                      op_valid,
    output wire                      op_we,
    output wire                      op_invert,
    output wire [ `SMB_OP_IDX_W-1:0] op_index,
    output wire [        ADDR_W-1:0] op_word,
    output wire [        ADDR_W-1:0] op_next,
    output wire                      op_conc,
    output wire                      op_cpol,
    output wire [  `SMB_ORDER_W-1:0] op_order,
    output wire                      op_dir,
    output wire                      op_pass,
    output wire [ `SMB_BG_IDX_W-1:0] op_bg,
    output wire [`SMB_UC_ADDR_W-1:0] op_instr,
    output wire                      loop_step,
    output wire                      pass_end,
    output wire                      main_end,
    // transparent run
    output wire                      tp,
    output wire                      flush,
    output wire                      in_test,
    output wire                      deferred,
    output wire                      rule_error,
    // state
    output wire                      waiting,
    output wire                      finished
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam UW = `SMB_UC_W;
  localparam PW = `SMB_UC_ADDR_W;
  localparam BW = `SMB_BG_IDX_W;
  // Three queue entries let four lanes on one read port keep up with a
  // program that meets the fetch window.
  localparam QD = 3;

  localparam [2:0] F_FETCH = 3'd0;
  localparam [2:0] F_MARK = 3'd1;
  localparam [2:0] F_START = 3'd2;
  localparam [2:0] F_PAST = 3'd3;
  localparam [2:0] F_STOP = 3'd4;

  localparam [PW-1:0] LAST_PC = {PW{1'b1}};
  localparam [UW-1:0] END_WORD = {`SMB_KIND_END, {(UW - `SMB_KIND_W) {1'b0}}};
  localparam [BW-1:0] LAST_BG = {BW{1'b1}};

  localparam PASS_FIRST = HAS_SPARE ? `SMB_PASS_SPARE : `SMB_PASS_MAIN;

  // queue entry layout
  localparam E_WORD_LO = 0;
  localparam E_PC_LO = E_WORD_LO + UW;
  localparam E_BG_LO = E_PC_LO + PW;
  localparam E_PASS = E_BG_LO + BW;
  localparam E_TAKEN = E_PASS + 1;
  localparam E_ELEM = E_TAKEN + 1;
  localparam E_LOOP = E_ELEM + 1;
  localparam E_PAUSE = E_LOOP + 1;
  localparam E_WAIT = E_PAUSE + 1;
  localparam E_END = E_WAIT + 1;
  localparam E_PRED = E_END + 1;
  localparam E_SWITCH = E_PRED + 1;
  localparam E_W = E_SWITCH + 1;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg active_reg;
  reg run_reg;
  reg finished_reg;
  reg tp_reg;
  reg test_reg;
  reg defer_reg;
  reg rule_error_reg;

  reg [2:0] fetch_mode_reg;
  reg [PW-1:0] fetch_pc_reg;
  reg [BW-1:0] fetch_bg_reg;
  reg fetch_pass_reg;
  reg fetch_pred_reg;
  reg mark_none_reg;
  reg [PW-1:0] mark_pc_reg;
  reg [UW-1:0] mark_word_reg;
  reg [UW-1:0] start_word_reg;
  reg resp_valid_reg;
  reg [PW-1:0] resp_pc_reg;
  reg [UW-1:0] rom_word_reg;

  reg [QD-1:0] queue_valid_reg;
  reg [E_W-1:0] queue0_reg;
  reg [E_W-1:0] queue1_reg;
  reg [E_W-1:0] queue2_reg;

  wire enable = active_reg & ~stall;
  wire tp_start = transparent & lane_en;

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------
  // A deferred abort that finds the lane in its test pass lets it run on to
  // the next LOOP or END, where every word holds its content again. The lane
  // then keeps draining, so a later abort must not flush it either.
  wire defer_set = abort & defer & in_test;
  wire defer_now = defer_reg | defer_set;

  assign flush = abort & ~defer_now;

  // --------------------------------------------------------------------------
  // Fetch request
  // --------------------------------------------------------------------------
  // A lane asks for the next word in the cycle its response returns, at the
  // address one past it, so the read data stays off the request and grant
  // path. The queue must then have room for both words. The speculative word
  // is discarded when the response does not fall through.
  wire queue_room = resp_valid_reg ? ~queue_valid_reg[QD-2] : ~queue_valid_reg[QD-1];
  wire fetch_normal = (fetch_mode_reg == F_FETCH) & queue_room;

  assign fetch_req  = active_reg & fetch_normal;
  assign fetch_addr = fetch_pc_reg + {{(PW - 1) {1'b0}}, resp_valid_reg};

  wire          builtin = (prog != `SMB_PROG_USER);
  wire [UW-1:0] rom_word;

  smb_march_rom u_rom (
      .prog       (prog),
      .transparent(tp_reg),
      .addr       (fetch_addr),
      .word       (rom_word)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      resp_valid_reg <= 1'b0;
      resp_pc_reg    <= {PW{1'b0}};
    end else if (flush | init) begin
      resp_valid_reg <= 1'b0;
    end else if (enable) begin
      resp_valid_reg <= fetch_req & fetch_grant;
      resp_pc_reg    <= fetch_addr;
    end
  end

  always @(posedge clk) begin
    if (enable & fetch_req & fetch_grant & builtin) begin
      rom_word_reg <= rom_word;
    end
  end

  // --------------------------------------------------------------------------
  // Emission source
  // --------------------------------------------------------------------------
  wire [UW-1:0] resp_word = builtin ? rom_word_reg : fetch_rdata;
  // A speculative response whose predecessor did not fall through finds the
  // fetch mode left and is dropped. In the fetch mode every response is the
  // word at fetch_pc_reg.
  wire resp_take = resp_valid_reg & (fetch_mode_reg == F_FETCH);
  wire          reg_mode = (fetch_mode_reg == F_MARK) | (fetch_mode_reg == F_START) | (fetch_mode_reg == F_PAST);
  wire reg_take = reg_mode & ~queue_valid_reg[QD-1];
  wire emit = enable & (resp_take | reg_take);

  reg [UW-1:0] src_word;
  reg [PW-1:0] src_pc;

  always @* begin
    case (fetch_mode_reg)
      F_MARK: begin
        src_word = mark_none_reg ? start_word_reg : mark_word_reg;
        src_pc   = mark_none_reg ? {PW{1'b0}} : mark_pc_reg;
      end
      F_START: begin
        src_word = start_word_reg;
        src_pc   = {PW{1'b0}};
      end
      F_PAST: begin
        src_word = END_WORD;
        src_pc   = LAST_PC;
      end
      default: begin
        src_word = resp_word;
        src_pc   = resp_pc_reg;
      end
    endcase
  end

  // decode
  wire [`SMB_KIND_W-1:0] src_kind = src_word[`SMB_UC_KIND_HI:`SMB_UC_KIND_LO];
  wire src_mark = src_word[`SMB_UC_MARK];
  wire src_elem = (src_kind == `SMB_KIND_ELEM);
  wire src_loop = (src_kind == `SMB_KIND_LOOP);
  wire src_pause = (src_kind == `SMB_KIND_PAUSE);
  wire src_wait = (src_kind == `SMB_KIND_WAIT);
  wire src_end = ~(src_elem | src_loop | src_pause | src_wait);

  // The main END of a step that has more steps behind it switches the step.
  // The spare and prediction passes keep their own END.
  wire src_main = (fetch_pass_reg == `SMB_PASS_MAIN) & ~fetch_pred_reg;
  wire src_switch = src_end & src_main & step_more;

  wire [BW+1:0] bg_after = {2'b00, fetch_bg_reg} + {{(BW + 1) {1'b0}}, 1'b1};
  wire loop_taken = src_loop & (fetch_bg_reg != LAST_BG) & (bg_after < {1'b0, bg_count});

  wire [E_W-1:0] src_entry = {
    src_switch,
    fetch_pred_reg,
    src_end,
    src_wait,
    src_pause,
    src_loop,
    src_elem,
    loop_taken,
    fetch_pass_reg,
    fetch_bg_reg,
    src_pc,
    src_word
  };

  // --------------------------------------------------------------------------
  // Fetch path state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_mode_reg <= F_STOP;
      fetch_pc_reg   <= {PW{1'b0}};
      fetch_bg_reg   <= {BW{1'b0}};
      fetch_pass_reg <= PASS_FIRST;
      fetch_pred_reg <= 1'b0;
      mark_none_reg  <= 1'b1;
      mark_pc_reg    <= {PW{1'b0}};
    end else if (flush) begin
      fetch_mode_reg <= F_STOP;
    end else if (init) begin
      fetch_mode_reg <= lane_en ? F_FETCH : F_STOP;
      fetch_pc_reg   <= {PW{1'b0}};
      fetch_bg_reg   <= {BW{1'b0}};
      fetch_pass_reg <= tp_start ? `SMB_PASS_MAIN : PASS_FIRST;
      fetch_pred_reg <= tp_start;
      mark_none_reg  <= 1'b1;
    end else if (emit) begin
      if (src_mark) begin
        mark_none_reg <= 1'b0;
        mark_pc_reg   <= src_pc;
      end

      if (src_end) begin
        if ((fetch_pass_reg == `SMB_PASS_SPARE) | fetch_pred_reg) begin
          fetch_mode_reg <= F_START;
          fetch_pass_reg <= `SMB_PASS_MAIN;
          fetch_pred_reg <= 1'b0;
          fetch_bg_reg   <= {BW{1'b0}};
          mark_none_reg  <= 1'b1;
        end else if (step_more) begin
          fetch_mode_reg <= F_START;
          fetch_pass_reg <= PASS_FIRST;
          fetch_bg_reg   <= {BW{1'b0}};
          mark_none_reg  <= 1'b1;
        end else begin
          fetch_mode_reg <= F_STOP;
        end
      end else if (loop_taken) begin
        fetch_mode_reg <= F_MARK;
        fetch_bg_reg   <= bg_after[BW-1:0];
      end else if (src_pc == LAST_PC) begin
        fetch_mode_reg <= F_PAST;
      end else begin
        fetch_mode_reg <= F_FETCH;
        fetch_pc_reg   <= src_pc + {{(PW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (emit & src_mark) begin
      mark_word_reg <= src_word;
    end
    if (enable & resp_take & (resp_pc_reg == {PW{1'b0}})) begin
      start_word_reg <= resp_word;
    end
  end

  // --------------------------------------------------------------------------
  // Execution stage
  // --------------------------------------------------------------------------
  localparam OW = `SMB_OP_IDX_W;
  localparam NOPS_W = `SMB_UC_NOPS_HI - `SMB_UC_NOPS_LO + 1;
  localparam OPS_W = `SMB_UC_OPS_HI - `SMB_UC_OPS_LO + 1;
  localparam PAUSE_W = `SMB_UC_PAUSE_HI - `SMB_UC_PAUSE_LO + 1;
  localparam MO = `SMB_MAX_OPS;
  localparam [MO-1:0] OP_FIRST = 1;
  localparam [MO-1:0] OPS_ALL = {MO{1'b1}};
  localparam [PAUSE_W-1:0] PAUSE_ONE = 1;
  localparam [PAUSE_W-1:0] PAUSE_TWO = 2;

  reg cur_valid_reg;
  reg [E_W-1:0] cur_reg;
  reg [OW-1:0] op_index_reg;
  reg last_op_reg;
  reg [MO-1:0] issue_mask_reg;
  reg [MO-1:0] bubble_mask_reg;
  reg [MO-1:0] pending_reg;
  reg bubble_reg;
  reg [ADDR_W-1:0] word_reg;
  reg [ADDR_W-1:0] word_ahead_reg;
  reg last_word_reg;
  reg [PAUSE_W-1:0] pause_count_reg;
  reg pause_last_reg;

  wire cur_pass = cur_reg[E_PASS];
  wire cur_elem = cur_reg[E_ELEM];
  wire cur_loop = cur_reg[E_LOOP];
  wire cur_pause = cur_reg[E_PAUSE];
  wire cur_wait = cur_reg[E_WAIT];
  wire cur_end = cur_reg[E_END];
  wire cur_pred = cur_reg[E_PRED];
  wire cur_switch = cur_reg[E_SWITCH];
  wire last_pass = (cur_pass == `SMB_PASS_MAIN) & ~cur_pred;
  wire [OPS_W-1:0] cur_ops = cur_reg[E_WORD_LO+`SMB_UC_OPS_LO+:OPS_W];
  wire [`SMB_ORDER_W-1:0] cur_order = cur_reg[E_WORD_LO+`SMB_UC_ORDER_LO+:`SMB_ORDER_W];
  wire cur_dir = cur_reg[E_WORD_LO+`SMB_UC_DIR];
  wire cur_conc = cur_reg[E_WORD_LO+`SMB_UC_CONC];
  wire cur_cpol = cur_reg[E_WORD_LO+`SMB_UC_CPOL];

  // The prediction pass and a deferred abort take one cycle for PAUSE and
  // WAIT, and a deferred lane stops at its LOOP or END instead of running it.
  wire quick = cur_pred | defer_now;
  wire restore = cur_valid_reg & (cur_loop | cur_end) & defer_now;

  wire finish = cur_valid_reg & ((cur_elem & last_op_reg & last_word_reg) | cur_loop | cur_end |
                                 (cur_pause & (pause_last_reg | quick)) |
                                 (cur_wait & (release_go | quick)));

  // A margin gap holds the next load, so the slots of the gap stay idle.
  wire load_due = go | (run_reg & (finish | ~cur_valid_reg));
  wire load = enable & queue_valid_reg[0] & load_due & ~gap_hold;

  wire [NOPS_W-1:0] queue0_nops = queue0_reg[E_WORD_LO+`SMB_UC_NOPS_LO+:NOPS_W];
  wire [OPS_W-1:0] queue0_ops = queue0_reg[E_WORD_LO+`SMB_UC_OPS_LO+:OPS_W];
  wire [PAUSE_W-1:0] queue0_pause = queue0_reg[E_WORD_LO+`SMB_UC_PAUSE_LO+:PAUSE_W];
  wire queue0_pred = queue0_reg[E_PRED];

  wire [ADDR_W-1:0] word_last = (cur_pass == `SMB_PASS_MAIN) ? word_last_main : word_last_spare;
  localparam [ADDR_W-1:0] WORD_ONE = 1;

  wire [ADDR_W-1:0] word_next = word_reg + {{(ADDR_W - 1) {1'b0}}, 1'b1};

  // --------------------------------------------------------------------------
  // Operation slots
  // --------------------------------------------------------------------------
  // The prediction pass issues only the reads of an element. The test pass
  // puts an idle cycle before a write that follows a read, because the
  // collar needs the read data to form the written word. The idle cycle
  // holds the read's slot, which is never the last of its word.
  wire [MO-1:0] queue0_writes;

  genvar slot;
  generate
    for (slot = 0; slot < MO; slot = slot + 1) begin : g_slot
      assign queue0_writes[slot] = queue0_ops[2*slot+`SMB_OP_WRITE_BIT];
    end
  endgenerate

  wire [MO-1:0] queue0_used = ~({OPS_ALL[MO-2:0], 1'b0} << queue0_nops);
  wire [MO-1:0] queue0_issue = queue0_pred ? (queue0_used & ~queue0_writes) : queue0_used;
  wire [MO-1:0] queue0_bubble = (tp_reg & ~queue0_pred) ?
      (queue0_used & queue0_writes & ~{queue0_writes[MO-2:0], 1'b1}) : {MO{1'b0}};

  // next slot of the word: lowest pending op
  wire [MO-1:0] pending_rest = pending_reg & (pending_reg - OP_FIRST);
  wire [MO-1:0] pending_low = pending_reg & ~pending_rest;
  reg [OW-1:0] pending_index;

  integer op;

  always @* begin
    pending_index = {OW{1'b0}};
    for (op = 0; op < MO; op = op + 1) begin
      if (pending_low[op]) begin
        pending_index = pending_index | op[OW-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Program rules
  // --------------------------------------------------------------------------
  wire queue0_broken;

  smb_tp_rules u_rules (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (init),
      .load  (load),
      .pred  (queue0_pred),
      .elem  (queue0_reg[E_ELEM]),
      .loop  (queue0_reg[E_LOOP]),
      .last  (queue0_reg[E_END]),
      .taken (queue0_reg[E_TAKEN]),
      .nops  (queue0_nops),
      .ops   (queue0_ops),
      .broken(queue0_broken)
  );

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg     <= 1'b0;
      run_reg        <= 1'b0;
      finished_reg   <= 1'b0;
      cur_valid_reg  <= 1'b0;
      tp_reg         <= 1'b0;
      test_reg       <= 1'b0;
      defer_reg      <= 1'b0;
      rule_error_reg <= 1'b0;
    end else if (flush) begin
      active_reg     <= 1'b0;
      run_reg        <= 1'b0;
      cur_valid_reg  <= 1'b0;
      rule_error_reg <= 1'b0;
    end else if (init) begin
      active_reg     <= lane_en;
      run_reg        <= 1'b0;
      finished_reg   <= 1'b0;
      cur_valid_reg  <= 1'b0;
      tp_reg         <= tp_start;
      test_reg       <= 1'b0;
      defer_reg      <= 1'b0;
      rule_error_reg <= 1'b0;
    end else begin
      defer_reg      <= defer_now;
      rule_error_reg <= load & queue0_broken;
      if (enable) begin
        if (go) begin
          run_reg <= 1'b1;
        end
        if (cur_valid_reg & cur_end & last_pass & ~defer_now & ~cur_switch) begin
          finished_reg <= 1'b1;
        end
        if (cur_valid_reg & cur_end & cur_pred) begin
          test_reg <= 1'b1;
        end
        if (restore | (load & queue0_broken)) begin
          active_reg    <= 1'b0;
          cur_valid_reg <= 1'b0;
        end else if (load) begin
          cur_valid_reg <= 1'b1;
        end else if (finish) begin
          cur_valid_reg <= 1'b0;
        end
      end
    end
  end

  assign tp         = tp_reg;
  assign in_test    = active_reg & test_reg & ~finished_reg;
  assign deferred   = defer_reg;
  assign rule_error = rule_error_reg;

  always @(posedge clk) begin
    if (load) begin
      cur_reg <= queue0_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      op_index_reg    <= {OW{1'b0}};
      last_op_reg     <= 1'b0;
      issue_mask_reg  <= OP_FIRST;
      bubble_mask_reg <= {MO{1'b0}};
      pending_reg     <= {MO{1'b0}};
      bubble_reg      <= 1'b0;
      word_reg        <= {ADDR_W{1'b0}};
      word_ahead_reg  <= WORD_ONE;
      last_word_reg   <= 1'b0;
      pause_count_reg <= {PAUSE_W{1'b0}};
      pause_last_reg  <= 1'b0;
    end else if (load) begin
      op_index_reg    <= {OW{1'b0}};
      last_op_reg     <= (queue0_issue[MO-1:1] == {(MO - 1) {1'b0}});
      issue_mask_reg  <= queue0_issue;
      bubble_mask_reg <= queue0_bubble;
      pending_reg     <= queue0_issue & ~OP_FIRST;
      bubble_reg      <= 1'b0;
      word_reg        <= {ADDR_W{1'b0}};
      word_ahead_reg  <= WORD_ONE;
      last_word_reg   <= 1'b0;
      pause_count_reg <= queue0_pause;
      pause_last_reg  <= (queue0_pause[PAUSE_W-1:1] == {(PAUSE_W - 1) {1'b0}});
    end else if (enable & cur_valid_reg) begin
      if (cur_elem) begin
        if (last_op_reg) begin
          op_index_reg   <= {OW{1'b0}};
          last_op_reg    <= (issue_mask_reg[MO-1:1] == {(MO - 1) {1'b0}});
          pending_reg    <= issue_mask_reg & ~OP_FIRST;
          word_reg       <= word_next;
          word_ahead_reg <= word_ahead_reg + WORD_ONE;
          last_word_reg  <= (word_next == word_last);
        end else if (~bubble_reg & (|(pending_low & bubble_mask_reg))) begin
          bubble_reg <= 1'b1;
        end else begin
          op_index_reg <= pending_index;
          last_op_reg  <= (pending_rest == {MO{1'b0}});
          pending_reg  <= pending_rest;
          bubble_reg   <= 1'b0;
        end
      end
      if (cur_pause) begin
        pause_count_reg <= pause_count_reg - PAUSE_ONE;
        pause_last_reg  <= (pause_count_reg == PAUSE_TWO);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Prefetch queue
  // --------------------------------------------------------------------------
  // valid bits fill from entry 0 up, a load shifts every entry down one
  wire [QD-1:0] queue_valid_popped = load ? {1'b0, queue_valid_reg[QD-1:1]} : queue_valid_reg;
  wire [QD-1:0] queue_valid_next = emit ? {queue_valid_popped[QD-2:0], 1'b1} : queue_valid_popped;

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_reg <= {QD{1'b0}};
    end else if (flush | init) begin
      queue_valid_reg <= {QD{1'b0}};
    end else if (enable) begin
      queue_valid_reg <= queue_valid_next;
    end
  end

  always @(posedge clk) begin
    if (enable & (load | emit)) begin
      if (load) begin
        queue0_reg <= queue_valid_reg[1] ? queue1_reg : src_entry;
        queue1_reg <= queue_valid_reg[2] ? queue2_reg : src_entry;
        queue2_reg <= src_entry;
      end else if (~queue_valid_reg[0]) begin
        queue0_reg <= src_entry;
      end else if (~queue_valid_reg[1]) begin
        queue1_reg <= src_entry;
      end else begin
        queue2_reg <= src_entry;
      end
    end
  end

  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire       queue_overrun = emit & ~load & queue_valid_reg[QD-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [1:0] op_code = cur_ops[{op_index_reg, 1'b0}+:2];
  wire       cur_live = active_reg & cur_valid_reg;

  assign op_valid  = cur_live & cur_elem & ~bubble_reg;
  assign op_we     = op_code[`SMB_OP_WRITE_BIT];
  assign op_invert = op_code[`SMB_OP_INVERT_BIT] & ~cur_pred;
  assign op_index  = op_index_reg;
  assign op_word   = word_reg;

  assign op_order  = cur_order;
  assign op_dir    = cur_dir;
  assign op_pass   = cur_pass;
  assign op_bg     = cur_reg[E_BG_LO+:BW];
  assign op_instr  = cur_reg[E_PC_LO+:PW];
  assign loop_step = cur_live & cur_loop & cur_reg[E_TAKEN];
  assign pass_end  = cur_live & cur_end & (~last_pass | cur_switch);
  assign main_end  = cur_live & cur_end & last_pass & ~defer_now & ~cur_switch;
  assign waiting   = cur_live & cur_wait & ~quick;
  assign finished  = finished_reg;

  // --------------------------------------------------------------------------
  // Concurrent read
  // --------------------------------------------------------------------------
  // The next word of the element's order is read with each write of a
  // concurrent element, except on the last word of the pass. A transparent
  // lane ignores CONC, because the prediction pass has no writes to pair.
  assign op_next   = word_ahead_reg;
  assign op_conc   = cur_conc & op_code[`SMB_OP_WRITE_BIT] & ~last_word_reg & ~tp_reg;
  assign op_cpol   = cur_cpol;

  // --------------------------------------------------------------------------
  // Margin sweep steps
  // --------------------------------------------------------------------------
  // A step switch restarts the fetch path like the spare pass END and reloads
  // the LFSR with pass_end.
  assign advance   = enable;
  assign step_sent = emit & src_switch;
  assign step_load = load & queue0_reg[E_SWITCH];
  assign step_end  = cur_live & cur_end & cur_switch;

endmodule
