// ============================================================================
// smb_fuse_checker.sv : bound assertions for the fuse port and repair chain
// ============================================================================
`include "smb_defs.vh"

module smb_fuse_checker #(
    parameter NUM_A = `SMB_FULL_NUM_A,
    parameter NUM_B = `SMB_FULL_NUM_B
) (
    input wire                         clk,
    input wire                         rst_n,
    input wire                         repair_ready,
    input wire                         chain_update,
    input wire [`SMB_FUSE_PULSE_W-1:0] cfg_pulse,
    input wire [ `SMB_FUSE_ADDR_W-1:0] m_fuse_addr,
    input wire                         m_fuse_rd,
    input wire                         m_fuse_rvalid,
    input wire                         m_fuse_prog,
    input wire [ `SMB_FUSE_DATA_W-1:0] m_fuse_wdata,
    // every repair register of shapes A and B, concatenated
    input wire [         NUM_A*`SMB_A_SEG_W+NUM_B*`SMB_B_SEG_W-1:0] repair_regs
);

  localparam PULSE_W = `SMB_FUSE_PULSE_W;
  localparam TIMEOUT = `SMB_FUSE_READ_TIMEOUT;
  localparam WAIT_W  = $clog2(TIMEOUT + 1);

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
  // Models
  // ==========================================================================
  // strobe length so far
  reg [PULSE_W-1:0] strobe_count;

  always @(posedge clk) begin
    if (!rst_n || !m_fuse_prog) begin
      strobe_count <= {PULSE_W{1'b0}};
    end else begin
      strobe_count <= strobe_count + 1'b1;
    end
  end

  // A read is outstanding until its answer or until the time-out has passed
  reg              read_open;
  reg [WAIT_W-1:0] read_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
      read_wait <= {WAIT_W{1'b0}};
    end else if (m_fuse_rd) begin
      read_open <= 1'b1;
      read_wait <= {WAIT_W{1'b0}};
    end else if (read_open) begin
      read_wait <= read_wait + 1'b1;
      if (m_fuse_rvalid || (read_wait == TIMEOUT[WAIT_W-1:0])) begin
        read_open <= 1'b0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen);

  // ==========================================================================
  // Program strobe
  // ==========================================================================
  a_strobe_length :
  assert property ($fell(m_fuse_prog) |-> strobe_count == cfg_pulse);

  a_strobe_pulse_stable :
  assert property (m_fuse_prog |-> $stable(cfg_pulse));

  // stable from the cycle before the rise to the cycle after the fall
  a_strobe_addr_stable :
  assert property ((m_fuse_prog || $past(m_fuse_prog)) |-> $stable(m_fuse_addr));

  a_strobe_data_stable :
  assert property ((m_fuse_prog || $past(m_fuse_prog)) |-> $stable(m_fuse_wdata));

  a_no_read_while_programming :
  assert property ((m_fuse_prog || $past(m_fuse_prog)) |-> !m_fuse_rd);

  // ==========================================================================
  // Reads
  // ==========================================================================
  a_read_one_cycle :
  assert property (m_fuse_rd |=> !m_fuse_rd);

  a_one_read_outstanding :
  assert property (m_fuse_rd |-> !read_open);

  a_no_strobe_with_read_open :
  assert property ($rose(m_fuse_prog) |-> !read_open);

  // ==========================================================================
  // Repair registers
  // ==========================================================================
  a_ready_falls_in_reset :
  assert property (disable iff (!reset_seen) $fell(repair_ready) |-> $past(!rst_n));

  a_repair_changes_on_update :
  assert property ($past(rst_n) && !$past(chain_update) |-> $stable(repair_regs));

endmodule

// ============================================================================
// Binding
// ============================================================================
bind smb_top smb_fuse_checker #(
    .NUM_A(NUM_A),
    .NUM_B(NUM_B)
) u_fuse_checker (
    .clk          (clk),
    .rst_n        (rst_n_sync),
    .repair_ready (repair_ready),
    .chain_update (chain_update),
    .cfg_pulse    (fuse_cfg_pulse),
    .m_fuse_addr  (m_fuse_addr),
    .m_fuse_rd    (m_fuse_rd),
    .m_fuse_rvalid(m_fuse_rvalid),
    .m_fuse_prog  (m_fuse_prog),
    .m_fuse_wdata (m_fuse_wdata),
    .repair_regs  ({
      m_mem_b_rep_col,
      m_mem_b_rep_col_en,
      m_mem_b_rep_row,
      m_mem_b_rep_row_en,
      m_mem_a_rep_col,
      m_mem_a_rep_col_en,
      m_mem_a_rep_row,
      m_mem_a_rep_row_en
    })
);
