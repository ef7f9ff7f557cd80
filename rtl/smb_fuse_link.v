// ============================================================================
// smb_fuse_link.v : fuse image link handshake, registers and bypass
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_link #(
    parameter WIDTH = `SMB_LINK_W
) (
    input wire clk,
    input wire rst_n,
    input wire rst_n_pin,
    input wire bypass_en,
    input wire link_en,

    // link from the previous tile
    input  wire             s_link_req,
    input  wire [WIDTH-1:0] s_link_data,
    output wire             s_link_ack,

    // link to the next tile
    output wire             m_link_req,
    output wire [WIDTH-1:0] m_link_data,
    input  wire             m_link_ack,

    // fuse controller
    output wire             rx_valid,
    output wire [WIDTH-1:0] rx_word,
    input  wire             rx_take,
    input  wire             rx_forward,
    input  wire             tx_valid,
    input  wire [WIDTH-1:0] tx_word,
    output wire             tx_ready
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam RX_STATE_W = 2;
  localparam TX_STATE_W = 3;
  localparam SETTLE_W   = 4;

  localparam [RX_STATE_W-1:0] RX_IDLE    = 2'd0;
  localparam [RX_STATE_W-1:0] RX_CAPTURE = 2'd1;
  localparam [RX_STATE_W-1:0] RX_FULL    = 2'd2;
  localparam [RX_STATE_W-1:0] RX_ACK     = 2'd3;

  localparam [TX_STATE_W-1:0] TX_SETTLE = 3'd0;
  localparam [TX_STATE_W-1:0] TX_FREE   = 3'd1;
  localparam [TX_STATE_W-1:0] TX_LOAD   = 3'd2;
  localparam [TX_STATE_W-1:0] TX_REQ    = 3'd3;
  localparam [TX_STATE_W-1:0] TX_RTZ    = 3'd4;

  // A low acknowledge is trusted from 15 cycles after reset, where section
  // 24.3 asks for at least three. A receiver up to four times slower can
  // take the word of the sender just before it sees the request fall, and
  // its acknowledge reaches this side within that time.
  localparam [SETTLE_W-1:0] SETTLE_LAST = 4'd15;

  // A standalone tile holds its link logic in reset.
  wire active = rst_n & link_en;

  // ==========================================================================
  // Synchronizers
  // ==========================================================================
  // Both synchronizers read low for two cycles after reset whatever the line
  // holds, which the settle count of the sender covers.
  wire req_sync;
  wire ack_sync;

  smb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(active),
      .d    (s_link_req),
      .q    (req_sync)
  );

  smb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(0)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(active),
      .d    (m_link_ack),
      .q    (ack_sync)
  );

  // ==========================================================================
  // Receiver
  // ==========================================================================
  // A request that falls before the acknowledge has risen was withdrawn by a
  // reset of the sender or by a bypass switch. The word is still presented,
  // but it is not acknowledged, because a late acknowledge would complete
  // the next word of the sender, which then goes missing.
  reg  [RX_STATE_W-1:0] rx_state_reg;
  reg                   ack_reg;
  reg                   withdrawn_reg;
  reg  [     WIDTH-1:0] rx_reg;

  reg  [RX_STATE_W-1:0] rx_state_next;
  reg                   ack_next;
  reg                   withdrawn_next;

  wire                  rx_full = (rx_state_reg == RX_FULL);
  wire                  take    = rx_full & rx_take;
  wire                  forward = take & rx_forward;

  always @(*) begin
    rx_state_next  = rx_state_reg;
    ack_next       = ack_reg;
    withdrawn_next = withdrawn_reg | ~req_sync;

    case (rx_state_reg)
      RX_IDLE: begin
        withdrawn_next = 1'b0;
        if (req_sync) begin
          rx_state_next = RX_CAPTURE;
        end
      end
      RX_CAPTURE: begin
        rx_state_next = RX_FULL;
      end
      RX_FULL: begin
        if (rx_take && withdrawn_next) begin
          rx_state_next = RX_IDLE;
        end else if (rx_take) begin
          rx_state_next = RX_ACK;
          ack_next      = 1'b1;
        end
      end
      default: begin
        if (!req_sync) begin
          rx_state_next = RX_IDLE;
          ack_next      = 1'b0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!active) begin
      rx_state_reg  <= RX_IDLE;
      ack_reg       <= 1'b0;
      withdrawn_reg <= 1'b0;
    end else begin
      rx_state_reg  <= rx_state_next;
      ack_reg       <= ack_next;
      withdrawn_reg <= withdrawn_next;
    end
  end

  // The data has been stable since the request arrived, so it is sampled as
  // plain data one cycle after the synchronized request.
  always @(posedge clk) begin
    if (!active) begin
      rx_reg <= {WIDTH{1'b0}};
    end else if (rx_state_reg == RX_CAPTURE) begin
      rx_reg <= s_link_data;
    end
  end

  // ==========================================================================
  // Sender
  // ==========================================================================
  reg  [TX_STATE_W-1:0] tx_state_reg;
  reg  [  SETTLE_W-1:0] settle_reg;
  reg                   req_reg;
  reg  [     WIDTH-1:0] out_reg;

  reg  [TX_STATE_W-1:0] tx_state_next;
  reg  [  SETTLE_W-1:0] settle_next;
  reg                   req_next;

  wire                  tx_free = (tx_state_reg == TX_FREE);
  wire                  load    = tx_free & (forward | tx_valid);

  always @(*) begin
    tx_state_next = tx_state_reg;
    settle_next   = settle_reg;
    req_next      = req_reg;

    case (tx_state_reg)
      TX_SETTLE: begin
        if (settle_reg != SETTLE_LAST) begin
          settle_next = settle_reg + 1'b1;
        end else if (!ack_sync) begin
          tx_state_next = TX_FREE;
        end
      end
      TX_FREE: begin
        if (load) begin
          tx_state_next = TX_LOAD;
        end
      end
      TX_LOAD: begin
        tx_state_next = TX_REQ;
        req_next      = 1'b1;
      end
      TX_REQ: begin
        if (ack_sync) begin
          tx_state_next = TX_RTZ;
          req_next      = 1'b0;
        end
      end
      default: begin
        if (!ack_sync) begin
          tx_state_next = TX_FREE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!active) begin
      tx_state_reg <= TX_SETTLE;
      settle_reg   <= {SETTLE_W{1'b0}};
      req_reg      <= 1'b0;
    end else begin
      tx_state_reg <= tx_state_next;
      settle_reg   <= settle_next;
      req_reg      <= req_next;
    end
  end

  always @(posedge clk) begin
    if (!active) begin
      out_reg <= {WIDTH{1'b0}};
    end else if (load) begin
      out_reg <= forward ? rx_reg : tx_word;
    end
  end

  // ==========================================================================
  // Outputs and bypass
  // ==========================================================================
  // The raw pin selects the bypass, so a secondary drops out of the ring as
  // soon as its reset is applied and before the synchronized reset follows.
  wire bypass = bypass_en & ~rst_n_pin;

  assign s_link_ack  = link_en & (bypass ? m_link_ack : ack_reg);
  assign m_link_req  = link_en & (bypass ? s_link_req : req_reg);
  assign m_link_data = {WIDTH{link_en}} & (bypass ? s_link_data : out_reg);

  assign rx_valid    = link_en & rx_full;
  assign rx_word     = {WIDTH{link_en}} & rx_reg;
  assign tx_ready    = link_en & tx_free;

endmodule
