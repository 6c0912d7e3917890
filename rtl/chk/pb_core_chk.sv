// ============================================================================
// pb_core_chk.sv : cross-unit assertions at the top level
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_core_chk
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic                s_axis_evt_tready,
    input logic                m_axis_spk_tvalid,
    input logic                m_axis_spk_tready,
    input logic [STREAM_W-1:0] m_axis_spk_tdata,
    input logic                s_axi_awready,
    input logic                s_axi_wready,
    input logic                s_axi_bvalid,
    input logic                s_axi_arready,
    input logic                s_axi_rvalid,
    input logic                s_apb_pready,
    input logic                step_done,

    // Epoch accounting
    input logic                  ingress_seq_accept,
    input logic                  ingress_seq_accept_epoch,
    input logic                  ingress_seq_lookup,
    input logic                  ingress_seq_lookup_epoch,
    input logic [LIST_LEN_W-1:0] ingress_seq_lookup_length,
    input logic [  RETIRE_W-1:0] bank_seq_retire          [NUM_BANKS][2],

    // Phase
    input logic                 seq_step_epoch,
    input logic                 seq_phase_start,
    input logic                 seq_regs_phase_busy,
    input logic [NUM_BANKS-1:0] bank_lane_charge_valid,
    input logic [NUM_BANKS-1:0] lane_egress_valid,
    input logic [  LOCAL_W-1:0] lane_egress_index     [NUM_BANKS],
    input logic [NUM_BANKS-1:0] lane_seq_done,
    input logic [NUM_BANKS-1:0] tport_nstate_req
);

  localparam int unsigned ShadowW = INFLIGHT_W + 2;

  // ==========================================================================
  // Shadow in-flight counters
  // ==========================================================================
  // Kept here from the unit pulses, apart from the sequencer's own counters,
  // so that a counting fault in the sequencer shows up against the ring.
  logic signed [ShadowW-1:0] inflight_q[2];
  logic signed [ShadowW-1:0] inflight_next[2];

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      inflight_next[e] = inflight_q[e];
      if (ingress_seq_accept && (ingress_seq_accept_epoch == e[0])) begin
        inflight_next[e] = inflight_next[e] + ShadowW'(1);
      end
      if (ingress_seq_lookup && (ingress_seq_lookup_epoch == e[0])) begin
        inflight_next[e] = inflight_next[e] + ShadowW'(ingress_seq_lookup_length) - ShadowW'(1);
      end
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        inflight_next[e] = inflight_next[e] - ShadowW'(bank_seq_retire[b][e]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q[0] <= '0;
      inflight_q[1] <= '0;
    end else begin
      inflight_q[0] <= inflight_next[0];
      inflight_q[1] <= inflight_next[1];
    end
  end

  logic previous_epoch;
  assign previous_epoch = !seq_step_epoch;

  a_inflight_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    inflight_next[0] >= 0 && inflight_next[1] >= 0);

  // ==========================================================================
  // Drain before the slot is read
  // ==========================================================================
  a_drained_at_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phase_start |-> inflight_q[previous_epoch] == 0
        && !(ingress_seq_accept && ingress_seq_accept_epoch == previous_epoch));

  a_drained_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid[0] |-> inflight_q[previous_epoch] == 0);

  // ==========================================================================
  // Lockstep
  // ==========================================================================
  a_banks_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid == '0 || bank_lane_charge_valid == '1);

  a_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_egress_valid == '0 || lane_egress_valid == '1)
        && (lane_seq_done == '0 || lane_seq_done == '1));

  for (genvar b = 1; b < NUM_BANKS; b++) begin : g_lane_index
    a_lane_index_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_egress_valid[0] |-> lane_egress_index[b] == lane_egress_index[0]);
  end

  a_lanes_inside_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid[0] || lane_egress_valid[0] || lane_seq_done[0]
    |-> seq_regs_phase_busy);

  a_nstate_idle_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_phase_busy |-> tport_nstate_req == '0);

  // ==========================================================================
  // Spike stream
  // ==========================================================================
  a_spike_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_spk_tvalid && !m_axis_spk_tready |=> m_axis_spk_tvalid && $stable(
      m_axis_spk_tdata
  ));

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Checked from the second sampled cycle of reset, because a simulator that
  // starts with rst_n already low gives the flops no reset edge at time zero.
  a_no_transfer_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axis_evt_tready && !s_axi_awready && !s_axi_wready && !s_axi_arready
        && !s_apb_pready && !m_axis_spk_tvalid && !s_axi_bvalid && !s_axi_rvalid && !step_done);

endmodule
// verilator lint_on SYNCASYNCNET
