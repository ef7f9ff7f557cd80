// ============================================================================
// fuse_link_formal.sv : formal properties of one fuse link
// ============================================================================
`include "smb_defs.vh"

// The properties of one link, from a sender unit to a receiver unit. The
// yosys proof reads the immediate forms and Verilator the concurrent ones,
// which state the same expressions over the same history registers. The
// proof takes the progress bounds only with BOUNDS_CHECK, so that the tasks
// of the word properties stay small.
module fuse_link_formal #(
    parameter WIDTH        = `SMB_LINK_W,
    parameter PRESENT_MAX  = 4,
    parameter DROP_REQ_MAX = 3,
    parameter DROP_ACK_MAX = 3,
    parameter FREE_MAX     = 3,
    parameter SETTLE_MAX   = 16
) (
    input wire enable,

    // sender unit
    input wire             tx_clk,
    input wire             tx_rst_n,
    input wire             tx_load,
    input wire [WIDTH-1:0] tx_load_word,
    input wire             tx_ready,
    input wire             m_link_req,
    input wire [WIDTH-1:0] m_link_data,
    input wire             m_link_ack,

    // receiver unit
    input wire             rx_clk,
    input wire             rx_rst_n,
    input wire             rx_valid,
    input wire [WIDTH-1:0] rx_word,
    input wire             rx_take,
    input wire             s_link_req,
    input wire             s_link_ack
);

  localparam COUNT_W = 5;

  wire               take = rx_valid & rx_take;

  // ==========================================================================
  // Sender side history
  // ==========================================================================
  // One word is outstanding while the two toggles differ.
  reg                sent_reg;
  reg  [  WIDTH-1:0] sent_word_reg;
  reg  [  WIDTH-1:0] data_prev_reg;
  reg  [COUNT_W-1:0] drop_req_wait_reg;
  reg  [COUNT_W-1:0] free_wait_reg;
  reg  [COUNT_W-1:0] settle_wait_reg;
  reg                loaded_once_reg;
  reg                taken_reg;

  wire               outstanding = sent_reg ^ taken_reg;

  always @(posedge tx_clk) begin
    data_prev_reg <= m_link_data;
    if (!tx_rst_n) begin
      sent_reg          <= 1'b0;
      drop_req_wait_reg <= {COUNT_W{1'b0}};
      free_wait_reg     <= {COUNT_W{1'b0}};
      settle_wait_reg   <= {COUNT_W{1'b0}};
      loaded_once_reg   <= 1'b0;
    end else begin
      if (tx_load) begin
        sent_reg        <= ~sent_reg;
        sent_word_reg   <= tx_load_word;
        loaded_once_reg <= 1'b1;
      end
      if (m_link_req && m_link_ack) begin
        drop_req_wait_reg <= drop_req_wait_reg + 1'b1;
      end else begin
        drop_req_wait_reg <= {COUNT_W{1'b0}};
      end
      if (loaded_once_reg && !tx_ready && !m_link_req && !m_link_ack) begin
        free_wait_reg <= free_wait_reg + 1'b1;
      end else begin
        free_wait_reg <= {COUNT_W{1'b0}};
      end
      if (!loaded_once_reg && !tx_ready && !m_link_ack) begin
        settle_wait_reg <= settle_wait_reg + 1'b1;
      end else begin
        settle_wait_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  // ==========================================================================
  // Receiver side history
  // ==========================================================================
  reg               ack_prev_reg;
  reg               take_prev_reg;
  reg [COUNT_W-1:0] present_wait_reg;
  reg [COUNT_W-1:0] drop_ack_wait_reg;

  always @(posedge rx_clk) begin
    ack_prev_reg  <= s_link_ack;
    take_prev_reg <= take;
    if (!rx_rst_n) begin
      taken_reg         <= 1'b0;
      present_wait_reg  <= {COUNT_W{1'b0}};
      drop_ack_wait_reg <= {COUNT_W{1'b0}};
    end else begin
      if (take) begin
        taken_reg <= ~taken_reg;
      end
      if (s_link_req && !s_link_ack && !rx_valid) begin
        present_wait_reg <= present_wait_reg + 1'b1;
      end else begin
        present_wait_reg <= {COUNT_W{1'b0}};
      end
      if (!s_link_req && s_link_ack) begin
        drop_ack_wait_reg <= drop_ack_wait_reg + 1'b1;
      end else begin
        drop_ack_wait_reg <= {COUNT_W{1'b0}};
      end
    end
  end

  wire tx_checking = enable & tx_rst_n & rx_rst_n;
  wire rx_checking = enable & rx_rst_n & tx_rst_n;

  // ==========================================================================
  // Words
  // ==========================================================================
  // A load with a word outstanding would lose that word, a take without one
  // would repeat a word, and the value check catches corruption and order.
`ifdef VERILATOR
  a_no_loss :
  assert property (@(posedge tx_clk) disable iff (!tx_checking) tx_load |-> !outstanding);

  a_no_duplicate :
  assert property (@(posedge rx_clk) disable iff (!rx_checking) take |-> outstanding);

  a_word_value :
  assert property (@(posedge rx_clk) disable iff (!rx_checking) take |-> rx_word == sent_word_reg);
`else
  always @(*) begin
    if (tx_checking) begin
      a_no_loss : assert (!(tx_load && outstanding));
    end
    if (rx_checking) begin
      a_no_duplicate : assert (!(take && !outstanding));
      a_word_value : assert (!(take && rx_word != sent_word_reg));
    end
  end
`endif

  // ==========================================================================
  // Handshake
  // ==========================================================================
  // The data is loaded one cycle ahead of the request and held with it, and
  // the acknowledge rises only after a take.
`ifdef VERILATOR
  a_data_held :
  assert property (@(posedge tx_clk) disable iff (!tx_checking) m_link_req |-> m_link_data == data_prev_reg);

  a_ack_after_take :
  assert property (@(posedge rx_clk) disable iff (!rx_checking) s_link_ack && !ack_prev_reg |-> take_prev_reg);
`else
  always @(*) begin
    if (tx_checking) begin
      a_data_held : assert (!(m_link_req && m_link_data != data_prev_reg));
    end
    if (rx_checking) begin
      a_ack_after_take : assert (!(s_link_ack && !ack_prev_reg && !take_prev_reg));
    end
  end
`endif

  // ==========================================================================
  // Progress
  // ==========================================================================
  // Each phase of the handshake is answered within a fixed number of cycles
  // of the answering side, counted from the change at its own pin. After a
  // reset the sender is ready within SETTLE_MAX cycles of a low acknowledge.
`ifdef VERILATOR
  a_present_bound :
  assert property (@(posedge rx_clk) disable iff (!rx_checking) present_wait_reg <= PRESENT_MAX);

  a_drop_req_bound :
  assert property (@(posedge tx_clk) disable iff (!tx_checking) drop_req_wait_reg <= DROP_REQ_MAX);

  a_drop_ack_bound :
  assert property (@(posedge rx_clk) disable iff (!rx_checking) drop_ack_wait_reg <= DROP_ACK_MAX);

  a_free_bound :
  assert property (@(posedge tx_clk) disable iff (!tx_checking) free_wait_reg <= FREE_MAX);

  a_settle_bound :
  assert property (@(posedge tx_clk) disable iff (!tx_checking) settle_wait_reg <= SETTLE_MAX);
`elsif BOUNDS_CHECK
  always @(*) begin
    if (rx_checking) begin
      a_present_bound : assert (present_wait_reg <= PRESENT_MAX);
      a_drop_ack_bound : assert (drop_ack_wait_reg <= DROP_ACK_MAX);
    end
    if (tx_checking) begin
      a_drop_req_bound : assert (drop_req_wait_reg <= DROP_REQ_MAX);
      a_free_bound : assert (free_wait_reg <= FREE_MAX);
      a_settle_bound : assert (settle_wait_reg <= SETTLE_MAX);
    end
  end
`endif

endmodule

`ifndef VERILATOR
// ============================================================================
// Proof harness
// ============================================================================
// A sender unit and a receiver unit on clocks divided from the proof clock.
// Every half period of a unit clock lasts between HALF_MIN and HALF_MAX proof
// clock cycles, so the tasks cover a range of ratios and every phase. The
// request and acknowledge reach the other unit zero or one proof clock cycle
// late, and the data may show any value from its change until the request
// arrives.
module fuse_link_pair #(
    parameter WIDTH       = 3,
    parameter TX_HALF_MIN = 1,
    parameter TX_HALF_MAX = 1,
    parameter RX_HALF_MIN = 1,
    parameter RX_HALF_MAX = 1,
    parameter DELIVER_MAX = 15
) (
    input wire             gclk,
    input wire             tx_stretch,
    input wire             rx_stretch,
    input wire             tx_valid,
    input wire [WIDTH-1:0] tx_word,
    input wire             rx_take,
    input wire             req_late,
    input wire             ack_late,
    input wire             data_settle,
    input wire [WIDTH-1:0] data_noise
);

  localparam PHASE_W = 3;
  localparam WAIT_W  = 4;

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================
  reg  [PHASE_W-1:0] tx_phase_reg;
  reg  [PHASE_W-1:0] rx_phase_reg;
  reg                tx_clk;
  reg                rx_clk;

  wire [PHASE_W-1:0] tx_phase_next = tx_phase_reg + 1'b1;
  wire [PHASE_W-1:0] rx_phase_next = rx_phase_reg + 1'b1;

  always @(posedge gclk) begin
    if (tx_phase_next >= TX_HALF_MIN && (!tx_stretch || tx_phase_next >= TX_HALF_MAX)) begin
      tx_clk       <= ~tx_clk;
      tx_phase_reg <= {PHASE_W{1'b0}};
    end else begin
      tx_phase_reg <= tx_phase_next;
    end
    if (rx_phase_next >= RX_HALF_MIN && (!rx_stretch || rx_phase_next >= RX_HALF_MAX)) begin
      rx_clk       <= ~rx_clk;
      rx_phase_reg <= {PHASE_W{1'b0}};
    end else begin
      rx_phase_reg <= rx_phase_next;
    end
  end

  // Both units leave reset only after each has seen a clock edge in reset,
  // so neither sees the other's state from before its reset.
  reg  tx_seen_reg = 1'b0;
  reg  rx_seen_reg = 1'b0;
  reg  tx_rst_n = 1'b0;
  reg  rx_rst_n = 1'b0;

  wire both_seen = tx_seen_reg & rx_seen_reg;

  always @(posedge tx_clk) begin
    tx_seen_reg <= 1'b1;
    tx_rst_n    <= both_seen;
  end

  always @(posedge rx_clk) begin
    rx_seen_reg <= 1'b1;
    rx_rst_n    <= both_seen;
  end

  // ==========================================================================
  // Units
  // ==========================================================================
  wire             m_link_req;
  wire [WIDTH-1:0] m_link_data;
  wire             m_link_ack;
  wire             s_link_req;
  wire [WIDTH-1:0] s_link_data;
  wire             s_link_ack;
  wire             tx_ready;
  wire             rx_valid;
  wire [WIDTH-1:0] rx_word;

  smb_fuse_link #(
      .WIDTH(WIDTH)
  ) u_sender (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .rst_n_pin  (1'b1),
      .bypass_en  (1'b1),
      .link_en    (1'b1),
      .s_link_req (1'b0),
      .s_link_data({WIDTH{1'b0}}),
      .s_link_ack (),
      .m_link_req (m_link_req),
      .m_link_data(m_link_data),
      .m_link_ack (m_link_ack),
      .rx_valid   (),
      .rx_word    (),
      .rx_take    (1'b0),
      .rx_forward (1'b0),
      .tx_valid   (tx_valid),
      .tx_word    (tx_word),
      .tx_ready   (tx_ready)
  );

  smb_fuse_link #(
      .WIDTH(WIDTH)
  ) u_receiver (
      .clk        (rx_clk),
      .rst_n      (rx_rst_n),
      .rst_n_pin  (1'b1),
      .bypass_en  (1'b1),
      .link_en    (1'b1),
      .s_link_req (s_link_req),
      .s_link_data(s_link_data),
      .s_link_ack (s_link_ack),
      .m_link_req (),
      .m_link_data(),
      .m_link_ack (1'b0),
      .rx_valid   (rx_valid),
      .rx_word    (rx_word),
      .rx_take    (rx_take),
      .rx_forward (1'b0),
      .tx_valid   (1'b0),
      .tx_word    ({WIDTH{1'b0}}),
      .tx_ready   ()
  );

  // ==========================================================================
  // Wires between the units
  // ==========================================================================
  reg              req_line_reg;
  reg              ack_line_reg;
  reg  [WIDTH-1:0] data_prev_reg;
  reg              data_settled_reg;

  wire             data_same   = (m_link_data == data_prev_reg);
  wire             data_stable = data_settled_reg & data_same;

  always @(posedge gclk) begin
    req_line_reg     <= m_link_req;
    ack_line_reg     <= s_link_ack;
    data_prev_reg    <= m_link_data;
    data_settled_reg <= data_same & (data_settled_reg | data_settle);
  end

  assign s_link_req  = req_late ? req_line_reg : m_link_req;
  assign m_link_ack  = ack_late ? ack_line_reg : s_link_ack;
  assign s_link_data = data_stable ? m_link_data : data_noise;

  // the data has settled at the receiver when the request arrives
  always @(*) begin
    assume (!(s_link_req && !data_stable));
  end

  // ==========================================================================
  // Link properties
  // ==========================================================================
  fuse_link_formal #(
      .WIDTH(WIDTH)
  ) u_link_formal (
      .enable      (1'b1),
      .tx_clk      (tx_clk),
      .tx_rst_n    (tx_rst_n),
      .tx_load     (tx_valid & tx_ready),
      .tx_load_word(tx_word),
      .tx_ready    (tx_ready),
      .m_link_req  (m_link_req),
      .m_link_data (m_link_data),
      .m_link_ack  (m_link_ack),
      .rx_clk      (rx_clk),
      .rx_rst_n    (rx_rst_n),
      .rx_valid    (rx_valid),
      .rx_word     (rx_word),
      .rx_take     (rx_take),
      .s_link_req  (s_link_req),
      .s_link_ack  (s_link_ack)
  );

  // ==========================================================================
  // Delivery
  // ==========================================================================
  // A loaded word is presented to the receiver within DELIVER_MAX cycles of
  // the receiver clock.
  reg [WAIT_W-1:0] deliver_wait_reg = {WAIT_W{1'b0}};

  always @(posedge rx_clk) begin
    if (!tx_rst_n || !rx_rst_n || !u_link_formal.outstanding || rx_valid) begin
      deliver_wait_reg <= {WAIT_W{1'b0}};
    end else begin
      deliver_wait_reg <= deliver_wait_reg + 1'b1;
    end
  end

`ifdef BOUNDS_CHECK
  always @(*) begin
    a_deliver_bound : assert (deliver_wait_reg <= DELIVER_MAX);
  end
`endif

endmodule
`endif
