// ============================================================================
// pb_spike_egress_chk.sv : assertions for the spike egress
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_spike_egress_chk
  import pb_pkg::*;
#(
    parameter int unsigned MapCountW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_BANKS-1:0] lane_egress_valid,
    input logic [NUM_BANKS-1:0] lane_egress_spike,
    input logic [  LOCAL_W-1:0] lane_egress_index,

    input logic              seq_egress_start,
    input logic [STEP_W-1:0] seq_egress_step,
    input logic              egress_seq_done,
    input logic              egress_regs_spike,

    input logic                m_axis_spk_tvalid,
    input logic                m_axis_spk_tready,
    input logic [STREAM_W-1:0] m_axis_spk_tdata,

    input logic                 armed_q,
    input logic [MapCountW-1:0] fill_q,
    input logic [MapCountW-1:0] scan_word_q
);

  // ==========================================================================
  // Shadow of the spikes not yet sent
  // ==========================================================================
  pb_spk_beat_t                    beat;
  logic                            beat_fire;
  logic         [    NEURON_W-1:0] beat_index;
  logic         [ NUM_NEURONS-1:0] pending_q;
  logic         [      STEP_W-1:0] step_q;
  logic                            sent_any_q;
  logic         [SPK_NEURON_W-1:0] last_sent_q;

  assign beat       = m_axis_spk_tdata;
  assign beat_index = NEURON_W'(beat.neuron);
  assign beat_fire  = m_axis_spk_tvalid && m_axis_spk_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q   <= '0;
      step_q      <= '0;
      sent_any_q  <= 1'b0;
      last_sent_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (lane_egress_valid[b] && lane_egress_spike[b]) begin
          pending_q[NUM_BANKS*lane_egress_index+b] <= 1'b1;
        end
      end
      if (beat_fire) pending_q[beat_index] <= 1'b0;

      if (seq_egress_start) begin
        step_q     <= seq_egress_step;
        sent_any_q <= 1'b0;
      end else if (beat_fire) begin
        sent_any_q  <= 1'b1;
        last_sent_q <= beat.neuron;
      end
    end
  end

  // ==========================================================================
  // Stream rules
  // ==========================================================================
  a_stream_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_spk_tvalid && !m_axis_spk_tready |=> m_axis_spk_tvalid && $stable(
      m_axis_spk_tdata
  ));

  // From the second sampled cycle of reset, as at the top level
  a_stream_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !m_axis_spk_tvalid);

  a_stream_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_spk_tvalid |-> !$isunknown(
      m_axis_spk_tdata
  ));

  a_spike_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |=> egress_regs_spike);

  a_spike_pulse_cause :
  assert property (@(posedge clk) disable iff (!rst_n) !beat_fire |=> !egress_regs_spike);

  // ==========================================================================
  // Beat content and order
  // ==========================================================================
  a_beat_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_spk_tvalid |-> beat.step == step_q && beat.reserved == '0);

  a_beat_is_spike :
  assert property (@(posedge clk) disable iff (!rst_n) beat_fire |-> pending_q[beat_index]);

  a_beat_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_fire && sent_any_q |-> beat.neuron > last_sent_q);

  a_all_sent_at_done :
  assert property (@(posedge clk) disable iff (!rst_n) egress_seq_done |-> pending_q == '0);

  // ==========================================================================
  // Phase control
  // ==========================================================================
  a_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_egress_valid == '0 || lane_egress_valid == '1);

  a_lanes_while_armed :
  assert property (@(posedge clk) disable iff (!rst_n) lane_egress_valid[0] |-> armed_q);

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_egress_start |-> !armed_q && !m_axis_spk_tvalid && pending_q == '0);

  a_scan_behind_fill :
  assert property (@(posedge clk) disable iff (!rst_n) scan_word_q <= fill_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) egress_seq_done |-> $past(
      armed_q
  ) && !armed_q && !m_axis_spk_tvalid);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) egress_seq_done |=> !egress_seq_done);

endmodule
// verilator lint_on SYNCASYNCNET
