// ============================================================================
// smb_link_checker.sv : bound assertions for the fuse link handshake
// ============================================================================
`include "smb_defs.vh"

module smb_link_checker #(
    parameter WIDTH = `SMB_LINK_W
) (
    input wire             clk,
    input wire             rst_n,
    input wire             rst_n_pin,
    input wire             bypass_en,
    input wire             link_en,
    // previous tile
    input wire             s_link_req,
    input wire [WIDTH-1:0] s_link_data,
    input wire             s_link_ack,
    // next tile
    input wire             m_link_req,
    input wire [WIDTH-1:0] m_link_data,
    input wire             m_link_ack,
    // fuse controller
    input wire             rx_valid,
    input wire [WIDTH-1:0] rx_word,
    input wire             rx_take,
    input wire             rx_forward,
    input wire             tx_valid,
    input wire [WIDTH-1:0] tx_word,
    input wire             tx_ready
);

  localparam W = WIDTH;

  // cycles after reset before the acknowledge may be trusted
  localparam STALE_CYCLES = 3;

  // The state before the first reset is arbitrary, so the checks start once
  // reset has been seen.
  reg reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Reset and bypass
  // ==========================================================================
  // While the raw reset pin is low a secondary wires its pins through. The
  // link logic is reset two cycles later by the synchronized reset, even
  // after a pin pulse of one cycle, and until then it runs on unseen. Its
  // pins are therefore judged again only after that reset.
  wire bypassed = link_en & bypass_en & ~rst_n_pin;

  reg  rst_n_reg;
  reg  bypass_pending_reg;
  reg  real_reg;

  wire pins_real = link_en & ~bypassed & ~bypass_pending_reg;

  always @(posedge clk) begin
    rst_n_reg <= rst_n;
    real_reg  <= pins_real;
    if (bypassed) begin
      bypass_pending_reg <= 1'b1;
    end else if (!rst_n) begin
      bypass_pending_reg <= 1'b0;
    end
  end

  // the pins of this sample and the one before come from the link logic,
  // and the edge between them was no reset
  wire judge = reset_seen & rst_n_reg & pins_real & real_reg;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  // Same depth as the unit's own, so the second stage is what it acts on.
  // They are not reset, because the unit's view after reset is covered by
  // the three-cycle rule.
  reg [1:0] ack_sync;
  reg [1:0] req_sync;

  always @(posedge clk) begin
    ack_sync <= {ack_sync[0], m_link_ack};
    req_sync <= {req_sync[0], s_link_req};
  end

  wire         ack_seen = ack_sync[1];
  wire         req_seen = req_sync[1];

  // ==========================================================================
  // Sender model
  // ==========================================================================
  wire         load = (rx_take & rx_forward) | (tx_valid & tx_ready);
  wire [W-1:0] load_word = tx_valid ? tx_word : rx_word;

  reg  [  1:0] since_reset;
  reg          ack_low_ok;
  reg          ack_high_seen;
  reg          word_held;
  reg          word_sent;
  reg  [W-1:0] held_word;

  // the word of the last handshake is done and a new one may be loaded
  wire         sender_free = ~word_held | (word_sent & ~m_link_req & ~ack_seen);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset   <= 2'd0;
      ack_low_ok    <= 1'b0;
      ack_high_seen <= 1'b0;
      word_held     <= 1'b0;
      word_sent     <= 1'b0;
      held_word     <= {W{1'b0}};
    end else begin
      if (since_reset != STALE_CYCLES[1:0]) begin
        since_reset <= since_reset + 2'd1;
      end

      if (pins_real) begin
        if (m_link_req) begin
          ack_low_ok <= 1'b0;
        end else if (since_reset == STALE_CYCLES[1:0] && !ack_seen) begin
          ack_low_ok <= 1'b1;
        end

        if (!m_link_req) begin
          ack_high_seen <= 1'b0;
        end else if (ack_seen) begin
          ack_high_seen <= 1'b1;
        end

        if (word_held && m_link_req) begin
          word_sent <= 1'b1;
        end else if (word_sent && !ack_seen) begin
          word_held <= 1'b0;
          word_sent <= 1'b0;
        end
      end

      if (load) begin
        word_held <= 1'b1;
        word_sent <= 1'b0;
        held_word <= load_word;
      end
    end
  end

  // ==========================================================================
  // Receiver model
  // ==========================================================================
  // Every high period of the synchronized request gets a number. A glitch
  // of a neighbour's bypass switch can end a period before its word is
  // captured, so a capture is given to the oldest period of the last two
  // cycles that has none yet.
  localparam PERIOD_W = 4;

  reg  [PERIOD_W-1:0] req_period;
  reg  [PERIOD_W-1:0] period_d1;
  reg  [PERIOD_W-1:0] period_d2;
  reg                 req_seen_d1;
  reg                 req_seen_d2;
  reg                 rx_valid_d1;
  reg  [PERIOD_W-1:0] captured_period;
  reg                 capture_seen;
  reg                 word_done;
  reg                 req_low_seen;

  wire [PERIOD_W-1:0] period_now = req_period + {{(PERIOD_W - 1) {1'b0}}, req_seen & ~req_seen_d1};
  wire                capture = rx_valid & ~rx_valid_d1;
  wire                open_d2 = req_seen_d2 & (~capture_seen | period_d2 != captured_period);
  wire                open_d1 = req_seen_d1 & (~capture_seen | period_d1 != captured_period);

  always @(posedge clk) begin
    if (!rst_n) begin
      req_period      <= {PERIOD_W{1'b0}};
      period_d1       <= {PERIOD_W{1'b0}};
      period_d2       <= {PERIOD_W{1'b0}};
      req_seen_d1     <= 1'b0;
      req_seen_d2     <= 1'b0;
      rx_valid_d1     <= 1'b0;
      captured_period <= {PERIOD_W{1'b0}};
      capture_seen    <= 1'b0;
      word_done       <= 1'b0;
      req_low_seen    <= 1'b0;
    end else begin
      req_period  <= period_now;
      period_d1   <= period_now;
      period_d2   <= period_d1;
      req_seen_d1 <= req_seen;
      req_seen_d2 <= req_seen_d1;
      rx_valid_d1 <= rx_valid;

      if (capture) begin
        captured_period <= open_d2 ? period_d2 : period_d1;
        capture_seen    <= 1'b1;
      end

      if (rx_take) begin
        word_done <= 1'b1;
      end else if (rx_valid) begin
        word_done <= 1'b0;
      end

      if (pins_real) begin
        if (!s_link_ack) begin
          req_low_seen <= 1'b0;
        end else if (!req_seen) begin
          req_low_seen <= 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // ==========================================================================
  // Sender handshake
  // ==========================================================================
  a_req_after_ack_low :
  assert property (disable iff (!judge) $rose(m_link_req) |-> ack_low_ok);

  a_req_until_ack_high :
  assert property (disable iff (!judge) $fell(m_link_req) |-> ack_high_seen);

  // also loads the data a cycle before the request rises
  a_data_stable :
  assert property (disable iff (!judge) m_link_req |-> $stable(m_link_data));

  a_req_has_word :
  assert property (disable iff (!judge) m_link_req |-> word_held && m_link_data == held_word);

  a_one_request_per_word :
  assert property (disable iff (!judge) $rose(m_link_req) |-> !word_sent);

  a_one_word_out :
  assert property (disable iff (!(reset_seen && rst_n_reg && pins_real)) load |-> sender_free);

  a_ready_when_free :
  assert property (disable iff (!(reset_seen && rst_n_reg && pins_real)) tx_ready |-> sender_free);

  // ==========================================================================
  // Receiver handshake
  // ==========================================================================
  a_ack_with_req :
  assert property (disable iff (!judge) $rose(s_link_ack) |-> $past(req_seen));

  // the request was not dropped and raised again since its word was taken
  a_ack_for_captured :
  assert property (disable iff (!judge) $rose(
      s_link_ack
  ) |-> capture_seen && captured_period == period_d1);

  a_ack_after_take :
  assert property (disable iff (!judge) $rose(s_link_ack) |-> word_done);

  a_ack_until_req_low :
  assert property (disable iff (!judge) $fell(s_link_ack) |-> req_low_seen);

  // the word is captured in the cycle after the request is first seen
  a_capture_on_req :
  assert property (disable iff (!(reset_seen && rst_n_reg)) capture |-> open_d2 || open_d1);

  a_capture_data :
  assert property (disable iff (!(reset_seen && rst_n_reg)) $rose(
      rx_valid
  ) |-> rx_word == $past(
      s_link_data
  ));

  a_one_word_in :
  assert property (disable iff (!(reset_seen && rst_n))
      rx_valid && !rx_take |=> rx_valid && $stable(
      rx_word
  ));

  a_take_once :
  assert property (disable iff (!(reset_seen && rst_n)) rx_take |=> !rx_valid);

  // ==========================================================================
  // Fuse controller side
  // ==========================================================================
  a_take_has_word :
  assert property (disable iff (!(reset_seen && rst_n_reg)) rx_take |-> rx_valid);

  a_forward_when_ready :
  assert property (disable iff (!(reset_seen && rst_n_reg)) rx_take && rx_forward |-> tx_ready);

  a_insert_without_take :
  assert property (disable iff (!(reset_seen && rst_n_reg)) !(tx_valid && rx_take));

  a_primary_forwards_none :
  assert property (disable iff (!(reset_seen && rst_n_reg))
      link_en && !bypass_en |-> !(rx_take && rx_forward));

  a_secondary_forwards_all :
  assert property (disable iff (!(reset_seen && rst_n_reg)) bypass_en && rx_take |-> rx_forward);

  // ==========================================================================
  // Reset, bypass and idle
  // ==========================================================================
  a_reset_outputs :
  assert property (disable iff (!reset_seen)
      link_en && !rst_n_reg && !bypassed |->
      !m_link_req && !s_link_ack && m_link_data == {W{1'b0}} && !rx_valid);

  a_bypass_wired :
  assert property (disable iff (!reset_seen)
      bypassed |->
      m_link_req == s_link_req && m_link_data == s_link_data && s_link_ack == m_link_ack);

  a_off_outputs_zero :
  assert property (disable iff (!reset_seen)
      !link_en |->
      !m_link_req && !s_link_ack && m_link_data == {W{1'b0}} && !rx_valid &&
      rx_word == {W{1'b0}} && !tx_ready);

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_fuse_link smb_link_checker #(
    .WIDTH(WIDTH)
) u_link_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rst_n_pin  (rst_n_pin),
    .bypass_en  (bypass_en),
    .link_en    (link_en),
    .s_link_req (s_link_req),
    .s_link_data(s_link_data),
    .s_link_ack (s_link_ack),
    .m_link_req (m_link_req),
    .m_link_data(m_link_data),
    .m_link_ack (m_link_ack),
    .rx_valid   (rx_valid),
    .rx_word    (rx_word),
    .rx_take    (rx_take),
    .rx_forward (rx_forward),
    .tx_valid   (tx_valid),
    .tx_word    (tx_word),
    .tx_ready   (tx_ready)
);
