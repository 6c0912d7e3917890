// ============================================================================
// pb_plast_chk.sv : port-level assertions for the plasticity engine
// ============================================================================

// disable iff reads rst_n and axi_rst_n on the clock, which Verilator takes
// for a synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_chk
  import pb_plast_pkg::*;
#(
    parameter  int unsigned AXI_ID_W   = 4,
    parameter  int unsigned AXI_ADDR_W = 32,
    localparam int unsigned AXI_DATA_W = 64,
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    input logic s_axis_pre_tready,
    input logic s_axis_post_tready,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,

    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,

    input logic m_axi_bvalid,
    input logic m_axi_bready,

    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,

    input logic m_axi_rvalid,
    input logic m_axi_rready,

    input logic step_req,
    input logic step_done,

    // Step number and its sources, read from inside the engine
    input logic [STEP_W-1:0] seq_regs_step,
    input logic              seq_regs_stepping,
    input logic              regs_seq_step_wr
);

  // One beat of four bytes, INCR, ID 0
  localparam logic [7:0] BeatLen = 8'd0;
  localparam logic [2:0] BeatSize = 3'd2;
  localparam logic [1:0] BurstIncr = 2'd1;
  localparam logic [AXI_STRB_W-1:0] StrbLow = AXI_STRB_W'('h0F);
  localparam logic [AXI_STRB_W-1:0] StrbHigh = AXI_STRB_W'('hF0);
  localparam int unsigned SlotW = AXI_DATA_W / 2;

  // Outstanding counts need room for one beyond the limit
  localparam int unsigned OutstandingW = $clog2(READS_MAX + WRITES_MAX + 1) + 1;

  // Lanes of AW and W handshakes not yet paired, by handshake number
  localparam int unsigned LaneIndexW = 6;
  localparam int unsigned LaneDepth = 2 ** LaneIndexW;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic after_reset_q;
  logic axi_after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) axi_after_reset_q <= 1'b1;
    else axi_after_reset_q <= 1'b0;
  end

  // ==========================================================================
  // Taps
  // ==========================================================================
  a_tap_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_pre_tready
      && !s_axis_post_tready);

  a_tap_quiet_after_reset :
  assert property (after_reset_q |-> !s_axis_pre_tready && !s_axis_post_tready);

  a_tap_always_ready :
  assert property (!after_reset_q |-> s_axis_pre_tready && s_axis_post_tready);

  // ==========================================================================
  // Step handshake
  // ==========================================================================
  // A request is seen while step_req is high and step_done low. A request
  // that falls while its step runs still gets step_done, for one cycle only.
  logic request_seen_q;
  logic request_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_seen_q    <= 1'b0;
      request_dropped_q <= 1'b0;
    end else begin
      if (step_done) request_seen_q <= 1'b0;
      else if (step_req) request_seen_q <= 1'b1;
      if (step_done) request_dropped_q <= 1'b0;
      else if (!step_req && seq_regs_stepping) request_dropped_q <= 1'b1;
    end
  end

  a_done_quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !step_done);

  a_done_quiet_after_reset :
  assert property (after_reset_q |-> !step_done);

  a_done_known :
  assert property (!$isunknown(step_done));

  a_done_rises_on_request :
  assert property (!step_done ##1 step_done |-> request_seen_q);

  a_done_falls_after_release :
  assert property (step_done && !step_req |=> !step_done);

  a_done_held_for_request :
  assert property (step_done && step_req && !request_dropped_q |=> step_done);

  a_done_short_after_drop :
  assert property (step_done && request_dropped_q |=> !step_done);

  // N and step_done change at the same edge
  a_step_increments :
  assert property (!step_done ##1 step_done |-> seq_regs_step == $past(seq_regs_step) + STEP_W'(1));

  a_step_changes :
  assert property ($changed(seq_regs_step) |-> $rose(step_done) || $past(regs_seq_step_wr));

  // ==========================================================================
  // AXI4 master
  // ==========================================================================
  // The port has its own reset. Across a reset of the engine alone every
  // valid stays up with its payload until its handshake.
  a_axi_quiet_in_reset :
  assert property (disable iff (1'b0) !axi_rst_n ##1 !axi_rst_n |-> !m_axi_arvalid
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  a_axi_quiet_after_reset :
  assert property (disable iff (!axi_rst_n) axi_after_reset_q |-> !m_axi_arvalid
      && !m_axi_awvalid && !m_axi_wvalid && !m_axi_rready && !m_axi_bready);

  a_axi_always_ready :
  assert property (disable iff (!axi_rst_n) !axi_after_reset_q |-> m_axi_rready && m_axi_bready);

  a_axi_known :
  assert property (disable iff (!axi_rst_n) !$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready}
  ));

  a_ar_stable :
  assert property (disable iff (!axi_rst_n) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_aw_stable :
  assert property (disable iff (!axi_rst_n) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid
      && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_stable :
  assert property (disable iff (!axi_rst_n) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid
      && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  a_ar_beat :
  assert property (disable iff (!axi_rst_n) m_axi_arvalid |-> !$isunknown(
      m_axi_araddr
  ) && m_axi_arid == '0 && m_axi_arlen == BeatLen && m_axi_arsize == BeatSize &&
      m_axi_arburst == BurstIncr && m_axi_araddr[1:0] == '0);

  a_aw_beat :
  assert property (disable iff (!axi_rst_n) m_axi_awvalid |-> !$isunknown(
      m_axi_awaddr
  ) && m_axi_awid == '0 && m_axi_awlen == BeatLen && m_axi_awsize == BeatSize &&
      m_axi_awburst == BurstIncr && m_axi_awaddr[1:0] == '0);

  a_w_beat :
  assert property (disable iff (!axi_rst_n) m_axi_wvalid |-> !$isunknown(
      m_axi_wdata
  ) && m_axi_wlast && (m_axi_wstrb == StrbLow || m_axi_wstrb == StrbHigh));

  a_w_other_half_zero :
  assert property (disable iff (!axi_rst_n) m_axi_wvalid |-> (m_axi_wstrb == StrbLow
      ? m_axi_wdata[AXI_DATA_W-1:SlotW] == '0 : m_axi_wdata[SlotW-1:0] == '0));

  // ==========================================================================
  // Outstanding transfers
  // ==========================================================================
  // A stray response is discarded by the engine, so the counts stop at zero
  logic                    ar_take;
  logic                    aw_take;
  logic                    w_take;
  logic                    r_take;
  logic                    b_take;
  logic [OutstandingW-1:0] reads_q;
  logic [OutstandingW-1:0] writes_q;

  assign ar_take = m_axi_arvalid && m_axi_arready;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take  = m_axi_wvalid && m_axi_wready;
  assign r_take  = m_axi_rvalid && m_axi_rready;
  assign b_take  = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      reads_q  <= '0;
      writes_q <= '0;
    end else begin
      if (ar_take && !(r_take && reads_q != '0)) reads_q <= reads_q + OutstandingW'(1);
      else if (!ar_take && r_take && reads_q != '0) reads_q <= reads_q - OutstandingW'(1);
      if (aw_take && !(b_take && writes_q != '0)) writes_q <= writes_q + OutstandingW'(1);
      else if (!aw_take && b_take && writes_q != '0) writes_q <= writes_q - OutstandingW'(1);
    end
  end

  a_reads_bounded :
  assert property (disable iff (!axi_rst_n) 32'(reads_q) <= READS_MAX);

  a_writes_bounded :
  assert property (disable iff (!axi_rst_n) 32'(writes_q) <= WRITES_MAX);

  // ==========================================================================
  // Write lanes
  // ==========================================================================
  // The n-th W beat carries the slot in the half that the n-th AW address
  // names, whichever of the two is handshaken first. The handshake numbers
  // wrap at 64, so their difference is taken modulo 64 and its top bit tells
  // which channel is ahead. That holds while neither channel runs more than
  // 31 handshakes ahead, far beyond the 16 writes the port may have open.
  logic [ LaneDepth-1:0] aw_lane_q;
  logic [ LaneDepth-1:0] w_lane_q;
  logic [LaneIndexW-1:0] aw_index_q;
  logic [LaneIndexW-1:0] w_index_q;
  logic [LaneIndexW-1:0] aw_ahead;
  logic                  aw_lane;
  logic                  w_lane;
  logic                  lane_mismatch;

  assign aw_lane  = m_axi_awaddr[2];
  assign w_lane   = m_axi_wstrb == StrbHigh;
  assign aw_ahead = aw_index_q - w_index_q;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      aw_lane_q  <= '0;
      w_lane_q   <= '0;
      aw_index_q <= '0;
      w_index_q  <= '0;
    end else begin
      if (aw_take) begin
        aw_lane_q[aw_index_q] <= aw_lane;
        aw_index_q            <= aw_index_q + LaneIndexW'(1);
      end
      if (w_take) begin
        w_lane_q[w_index_q] <= w_lane;
        w_index_q           <= w_index_q + LaneIndexW'(1);
      end
    end
  end

  always_comb begin
    lane_mismatch = 1'b0;
    if (aw_take && w_take && aw_index_q == w_index_q) begin
      lane_mismatch = aw_lane != w_lane;
    end else begin
      if (w_take && aw_index_q != w_index_q && !aw_ahead[LaneIndexW-1]) begin
        lane_mismatch = w_lane != aw_lane_q[w_index_q];
      end
      if (aw_take && aw_index_q != w_index_q && aw_ahead[LaneIndexW-1]) begin
        lane_mismatch = lane_mismatch || aw_lane != w_lane_q[aw_index_q];
      end
    end
  end

  a_write_lanes_match :
  assert property (disable iff (!axi_rst_n) !lane_mismatch);

endmodule
// verilator lint_on SYNCASYNCNET
