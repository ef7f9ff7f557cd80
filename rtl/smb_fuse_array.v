// ============================================================================
// smb_fuse_array.v : fuse array reads and word programming
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_array (
    input wire clk,
    input wire rst_n,

    input wire [`SMB_FUSE_PULSE_W-1:0] cfg_pulse,
    input wire [`SMB_FUSE_RETRY_W-1:0] cfg_retry,

    // requests, taken while idle or in the cycle of a result
    input wire                        read_start,
    input wire                        write_start,
    input wire [`SMB_FUSE_ADDR_W-1:0] start_addr,
    input wire [`SMB_FUSE_DATA_W-1:0] start_data,

    // results, each for one cycle
    output wire                        read_done,
    output wire                        read_expired,
    output wire [`SMB_FUSE_DATA_W-1:0] read_data,
    output wire                        write_done,
    output wire                        write_failed,
    output wire [`SMB_FUSE_ADDR_W-1:0] addr,

    // fuse array
    output wire [`SMB_FUSE_ADDR_W-1:0] m_fuse_addr,
    output wire                        m_fuse_rd,
    input  wire [`SMB_FUSE_DATA_W-1:0] m_fuse_rdata,
    input  wire                        m_fuse_rvalid,
    output wire                        m_fuse_prog,
    output wire [`SMB_FUSE_DATA_W-1:0] m_fuse_wdata
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam FA_W    = `SMB_FUSE_ADDR_W;
  localparam FD_W    = `SMB_FUSE_DATA_W;
  localparam PULSE_W = `SMB_FUSE_PULSE_W;
  localparam RETRY_W = `SMB_FUSE_RETRY_W;
  localparam TIMER_W = PULSE_W;

  // a response registered in cycle r + 65 left the pins within 64 cycles
  localparam [TIMER_W-1:0] READ_EXPIRED = `SMB_FUSE_READ_TIMEOUT + 1;

  localparam STATE_W                = 3;
  localparam [STATE_W-1:0] ST_IDLE  = 3'd0;
  localparam [STATE_W-1:0] ST_READ  = 3'd1;
  localparam [STATE_W-1:0] ST_SETUP = 3'd2;
  localparam [STATE_W-1:0] ST_PULSE = 3'd3;
  localparam [STATE_W-1:0] ST_HOLD  = 3'd4;
  localparam [STATE_W-1:0] ST_CHECK = 3'd5;

  // ==========================================================================
  // Registers
  // ==========================================================================
  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [TIMER_W-1:0] timer_reg;
  reg [TIMER_W-1:0] timer_next;
  reg [RETRY_W-1:0] retry_reg;
  reg [RETRY_W-1:0] retry_next;

  reg [   FA_W-1:0] addr_reg;
  reg [   FA_W-1:0] addr_next;
  reg [   FD_W-1:0] wdata_reg;
  reg [   FD_W-1:0] wdata_next;
  reg               rd_reg;
  reg               rd_next;
  reg               prog_reg;
  reg               prog_next;
  reg               rvalid_reg;
  reg [   FD_W-1:0] rdata_reg;

  // ==========================================================================
  // Answers
  // ==========================================================================
  wire answered  = (timer_reg != {TIMER_W{1'b0}}) & rvalid_reg;
  wire timed_out = (timer_reg == READ_EXPIRED) & ~rvalid_reg;
  wire readback  = (state_reg == ST_CHECK);
  wire match     = answered & (rdata_reg == wdata_reg);
  wire wrong     = readback & (answered | timed_out) & ~match;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  always @(*) begin : next_state
    state_next = state_reg;
    timer_next = timer_reg;
    retry_next = retry_reg;
    addr_next  = addr_reg;
    wdata_next = wdata_reg;
    rd_next    = 1'b0;
    prog_next  = 1'b0;

    case (state_reg)
      ST_READ: begin
        timer_next = timer_reg + 1'b1;
        if (answered | timed_out) begin
          state_next = ST_IDLE;
        end
      end

      // Address and data are set up one cycle ahead of the strobe and held
      // one cycle after it.
      ST_SETUP: begin
        state_next = ST_PULSE;
        prog_next  = 1'b1;
        timer_next = {{(TIMER_W - 1) {1'b0}}, 1'b1};
      end

      ST_PULSE: begin
        if (timer_reg == cfg_pulse) begin
          state_next = ST_HOLD;
        end else begin
          prog_next  = 1'b1;
          timer_next = timer_reg + 1'b1;
        end
      end

      ST_HOLD: begin
        state_next = ST_CHECK;
        rd_next    = 1'b1;
        timer_next = {TIMER_W{1'b0}};
      end

      // A word that reads back wrong is programmed again until the retries
      // run out.
      ST_CHECK: begin
        timer_next = timer_reg + 1'b1;
        if (match) begin
          state_next = ST_IDLE;
        end else if (wrong && (retry_reg != {RETRY_W{1'b0}})) begin
          state_next = ST_SETUP;
          retry_next = retry_reg - 1'b1;
        end else if (wrong) begin
          state_next = ST_IDLE;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase

    if (read_start) begin
      state_next = ST_READ;
      addr_next  = start_addr;
      rd_next    = 1'b1;
      timer_next = {TIMER_W{1'b0}};
    end else if (write_start) begin
      state_next = ST_SETUP;
      addr_next  = start_addr;
      wdata_next = start_data;
      retry_next = cfg_retry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg  <= ST_IDLE;
      timer_reg  <= {TIMER_W{1'b0}};
      retry_reg  <= {RETRY_W{1'b0}};
      addr_reg   <= {FA_W{1'b0}};
      wdata_reg  <= {FD_W{1'b0}};
      rd_reg     <= 1'b0;
      prog_reg   <= 1'b0;
      rvalid_reg <= 1'b0;
      rdata_reg  <= {FD_W{1'b0}};
    end else begin
      state_reg  <= state_next;
      timer_reg  <= timer_next;
      retry_reg  <= retry_next;
      addr_reg   <= addr_next;
      wdata_reg  <= wdata_next;
      rd_reg     <= rd_next;
      prog_reg   <= prog_next;
      rvalid_reg <= m_fuse_rvalid;
      rdata_reg  <= m_fuse_rdata;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign read_done    = (state_reg == ST_READ) & answered;
  assign read_expired = (state_reg == ST_READ) & timed_out;
  assign read_data    = rdata_reg;
  assign write_done   = readback & match;
  assign write_failed = wrong & (retry_reg == {RETRY_W{1'b0}});
  assign addr         = addr_reg;

  assign m_fuse_addr  = addr_reg;
  assign m_fuse_rd    = rd_reg;
  assign m_fuse_prog  = prog_reg;
  assign m_fuse_wdata = wdata_reg;

endmodule
