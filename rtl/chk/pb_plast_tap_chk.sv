// ============================================================================
// pb_plast_tap_chk.sv : assertions for the plasticity taps
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_tap_chk
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                s_axis_pre_tvalid,
    input logic                s_axis_pre_tready,
    input logic [STREAM_W-1:0] s_axis_pre_tdata,
    input logic                s_axis_post_tvalid,
    input logic                s_axis_post_tready,
    input logic [STREAM_W-1:0] s_axis_post_tdata,

    input logic [STEP_W-1:0] seq_tap_step,
    input logic              seq_tap_closed,
    input logic              seq_tap_read_bank,
    input logic [       1:0] seq_tap_clear,
    input logic              tap_seq_drained,

    input logic       regs_tap_enable,
    input logic       tap_regs_pre_recorded,
    input logic       tap_regs_post_recorded,
    input logic [1:0] tap_regs_late,
    input logic [1:0] tap_regs_out_of_window,

    input logic                sweep_lookup_valid,
    input logic [  AXON_W-1:0] sweep_lookup_axon,
    input logic [NEURON_W-1:0] sweep_lookup_neuron,
    input logic                tap_sweep_pre,
    input logic                tap_sweep_post,

    input logic                    trace_tap_pre_rd,
    input logic [TRACE_WORD_W-1:0] trace_tap_pre_group,
    input logic [     X_GROUP-1:0] tap_trace_pre_flags,
    input logic                    trace_tap_post_rd,
    input logic [TRACE_WORD_W-1:0] trace_tap_post_group,
    input logic [     Y_GROUP-1:0] tap_trace_post_flags,

    input logic [1:0][TRACE_WORDS-1:0][X_GROUP-1:0] pre_flag_q,
    input logic [1:0][TRACE_WORDS-1:0][Y_GROUP-1:0] post_flag_q,
    input logic                                     pre_record_s1,
    input logic                                     post_record_s1,
    input logic                                     pre_bank_s1,
    input logic                                     post_bank_s1
);

  localparam int unsigned FLAG_BANKS = 2;
  localparam int unsigned COUNT_W = 2;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Flat views
  // ==========================================================================
  // Flag i of a bank is bit i of its flat view
  logic [FLAG_BANKS-1:0][  NUM_AXONS-1:0] pre_flat;
  logic [FLAG_BANKS-1:0][NUM_NEURONS-1:0] post_flat;
  logic [FLAG_BANKS-1:0][  NUM_AXONS-1:0] pre_last_q;
  logic [FLAG_BANKS-1:0][NUM_NEURONS-1:0] post_last_q;
  logic [FLAG_BANKS-1:0][  NUM_AXONS-1:0] pre_rise;
  logic [FLAG_BANKS-1:0][NUM_NEURONS-1:0] post_rise;

  assign pre_flat  = pre_flag_q;
  assign post_flat = post_flag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_last_q  <= '0;
      post_last_q <= '0;
    end else begin
      pre_last_q  <= pre_flat;
      post_last_q <= post_flat;
    end
  end

  assign pre_rise  = pre_flat & ~pre_last_q;
  assign post_rise = post_flat & ~post_last_q;

  // ==========================================================================
  // Reset and ready
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  // From the second sampled cycle of reset
  a_ready_low_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_pre_tready
      && !s_axis_post_tready);

  a_ready_low_after_reset :
  assert property (after_reset_q |-> !s_axis_pre_tready && !s_axis_post_tready);

  // High from the second cycle after reset and never falls
  a_ready_high :
  assert property (!after_reset_q |-> s_axis_pre_tready && s_axis_post_tready);

  a_quiet_after_reset :
  assert property (after_reset_q |-> !tap_regs_pre_recorded && !tap_regs_post_recorded
      && tap_regs_late == '0 && tap_regs_out_of_window == '0 && tap_seq_drained);

  // ==========================================================================
  // Classification
  // ==========================================================================
  // Outcome of each beat from the port, N, the request state and ENABLE of
  // its handshake cycle, compared with the pulses two cycles later
  // Reserved bits of the beats are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pb_plast_pre_beat_t               pre_beat;
  pb_plast_post_beat_t              post_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             pre_taken;
  logic                             post_taken;
  logic                [STEP_W-1:0] step_prev;
  logic                             pre_now;
  logic                             pre_prev;
  logic                             post_now;
  logic                             post_prev;
  logic                             pre_record;
  logic                             pre_late;
  logic                             pre_out_of_window;
  logic                             post_record;
  logic                             post_late;
  logic                             post_out_of_window;

  assign pre_beat = pb_plast_pre_beat_t'(s_axis_pre_tdata);
  assign post_beat = pb_plast_post_beat_t'(s_axis_post_tdata);
  assign pre_taken = s_axis_pre_tvalid && s_axis_pre_tready && regs_tap_enable;
  assign post_taken = s_axis_post_tvalid && s_axis_post_tready && regs_tap_enable;
  assign step_prev = seq_tap_step - STEP_W'(1);
  assign pre_now = pre_beat.tag == seq_tap_step;
  assign pre_prev = pre_beat.tag == step_prev;
  assign post_now = post_beat.step == seq_tap_step;
  assign post_prev = post_beat.step == step_prev;

  assign pre_record = pre_taken && (pre_now || (pre_prev && !seq_tap_closed));
  assign pre_late = pre_taken && pre_prev && seq_tap_closed;
  assign pre_out_of_window = pre_taken && !pre_now && !pre_prev;
  assign post_record = post_taken && (post_now || (post_prev && !seq_tap_closed));
  assign post_late = post_taken && post_prev && seq_tap_closed;
  assign post_out_of_window = post_taken && !post_now && !post_prev;

  a_pre_recorded_pulse :
  assert property (tap_regs_pre_recorded == $past(pre_record, 2));

  a_post_recorded_pulse :
  assert property (tap_regs_post_recorded == $past(post_record, 2));

  a_late_count :
  assert property (tap_regs_late == $past(COUNT_W'(pre_late) + COUNT_W'(post_late), 2));

  a_out_of_window_count :
  assert property (tap_regs_out_of_window == $past(
      COUNT_W'(pre_out_of_window) + COUNT_W'(post_out_of_window), 2
  ));

  a_counts_in_range :
  assert property (tap_regs_late <= COUNT_W'(2) && tap_regs_out_of_window <= COUNT_W'(2));

  // ==========================================================================
  // Flags
  // ==========================================================================
  // Flags each beat is allowed to set, two cycles after its handshake
  logic [  NUM_AXONS-1:0] pre_allowed   [FLAG_BANKS];
  logic [NUM_NEURONS-1:0] post_allowed  [FLAG_BANKS];
  logic [  NUM_AXONS-1:0] pre_allowed_q [FLAG_BANKS];
  logic [NUM_NEURONS-1:0] post_allowed_q[FLAG_BANKS];
  logic [  NUM_AXONS-1:0] pre_due_q     [FLAG_BANKS];
  logic [NUM_NEURONS-1:0] post_due_q    [FLAG_BANKS];

  for (genvar b = 0; b < FLAG_BANKS; b++) begin : g_bank
    always_comb begin
      pre_allowed[b]  = '0;
      post_allowed[b] = '0;
      if (pre_record && pre_beat.tag[0] == b[0]) pre_allowed[b][pre_beat.axon] = 1'b1;
      if (post_record && post_beat.step[0] == b[0]) post_allowed[b][post_beat.neuron] = 1'b1;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_allowed_q[b]  <= '0;
        post_allowed_q[b] <= '0;
        pre_due_q[b]      <= '0;
        post_due_q[b]     <= '0;
      end else begin
        pre_allowed_q[b]  <= pre_allowed[b];
        post_allowed_q[b] <= post_allowed[b];
        pre_due_q[b]      <= pre_allowed_q[b];
        post_due_q[b]     <= post_allowed_q[b];
      end
    end

    // A clear leaves the bank empty, whatever was recorded in its cycle
    a_clear_wins :
    assert property ($past(seq_tap_clear[b]) |-> pre_flat[b] == '0 && post_flat[b] == '0);

    // A recorded beat has set its flag by the end of the cycle after its
    // handshake unless a clear came in that cycle
    a_pre_flag_set :
    assert property (!$past(seq_tap_clear[b]) |-> (pre_due_q[b] & ~pre_flat[b]) == '0);

    a_post_flag_set :
    assert property (!$past(seq_tap_clear[b]) |-> (post_due_q[b] & ~post_flat[b]) == '0);

    // Flags rise only from recorded beats and fall only on a clear
    a_pre_flag_rise :
    assert property ((pre_rise[b] & ~pre_due_q[b]) == '0);

    a_post_flag_rise :
    assert property ((post_rise[b] & ~post_due_q[b]) == '0);

    a_flags_fall_on_clear :
    assert property (!$past(
        seq_tap_clear[b]
    ) |-> (pre_last_q[b] & ~pre_flat[b]) == '0 && (post_last_q[b] & ~post_flat[b]) == '0);
  end

  // ==========================================================================
  // Bank being read
  // ==========================================================================
  // A beat of the request cycle can still land two cycles later. From then
  // on, and from the first drained cycle, the bank of P is left alone.
  logic [  NUM_AXONS-1:0] pre_read_rise;
  logic [NUM_NEURONS-1:0] post_read_rise;

  assign pre_read_rise  = pre_rise[seq_tap_read_bank];
  assign post_read_rise = post_rise[seq_tap_read_bank];

  a_read_bank_closed :
  assert property (seq_tap_closed && $past(
      seq_tap_closed
  ) && $past(
      seq_tap_closed, 2
  ) |-> pre_read_rise == '0 && post_read_rise == '0);

  a_read_bank_drained :
  assert property (seq_tap_closed && tap_seq_drained ##1 seq_tap_closed |-> pre_read_rise == '0
      && post_read_rise == '0);

  a_drained_in_order :
  assert property (seq_tap_closed && tap_seq_drained |=> tap_seq_drained || !seq_tap_closed);

  // ==========================================================================
  // Lookups and group reads
  // ==========================================================================
  // Results two cycles after the request, from the flags one cycle after it
  logic                    lookup_q;
  logic [      AXON_W-1:0] lookup_axon_q;
  logic [    NEURON_W-1:0] lookup_neuron_q;
  logic                    lookup_due_q;
  logic                    lookup_pre_q;
  logic                    lookup_post_q;
  logic                    pre_group_q;
  logic [TRACE_WORD_W-1:0] pre_group_index_q;
  logic                    pre_group_due_q;
  logic [     X_GROUP-1:0] pre_group_flags_q;
  logic                    post_group_q;
  logic [TRACE_WORD_W-1:0] post_group_index_q;
  logic                    post_group_due_q;
  logic [     Y_GROUP-1:0] post_group_flags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q         <= 1'b0;
      lookup_due_q     <= 1'b0;
      pre_group_q      <= 1'b0;
      pre_group_due_q  <= 1'b0;
      post_group_q     <= 1'b0;
      post_group_due_q <= 1'b0;
    end else begin
      lookup_q         <= sweep_lookup_valid;
      lookup_due_q     <= lookup_q;
      pre_group_q      <= trace_tap_pre_rd;
      pre_group_due_q  <= pre_group_q;
      post_group_q     <= trace_tap_post_rd;
      post_group_due_q <= post_group_q;
    end
  end

  always_ff @(posedge clk) begin
    lookup_axon_q      <= sweep_lookup_axon;
    lookup_neuron_q    <= sweep_lookup_neuron;
    pre_group_index_q  <= trace_tap_pre_group;
    post_group_index_q <= trace_tap_post_group;
    lookup_pre_q       <= pre_flat[seq_tap_read_bank][lookup_axon_q];
    lookup_post_q      <= post_flat[seq_tap_read_bank][lookup_neuron_q];
    pre_group_flags_q  <= pre_flat[seq_tap_read_bank][X_GROUP*pre_group_index_q+:X_GROUP];
    post_group_flags_q <= post_flat[seq_tap_read_bank][Y_GROUP*post_group_index_q+:Y_GROUP];
  end

  a_lookup_pre :
  assert property (lookup_due_q |-> tap_sweep_pre == lookup_pre_q);

  a_lookup_post :
  assert property (lookup_due_q |-> tap_sweep_post == lookup_post_q);

  a_group_pre :
  assert property (pre_group_due_q |-> tap_trace_pre_flags == pre_group_flags_q);

  a_group_post :
  assert property (post_group_due_q |-> tap_trace_post_flags == post_group_flags_q);

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_both_late :
  cover property (tap_regs_late == COUNT_W'(2));

  c_both_out_of_window :
  cover property (tap_regs_out_of_window == COUNT_W'(2));

  c_beats_back_to_back :
  cover property (pre_taken && post_taken ##1 pre_taken && post_taken);

  c_ignored_while_disabled :
  cover property (s_axis_pre_tvalid && s_axis_pre_tready && !regs_tap_enable);

  c_drain_waits :
  cover property (seq_tap_closed && !tap_seq_drained);

  c_clear_meets_pre_set :
  cover property (pre_record_s1 && seq_tap_clear[pre_bank_s1]);

  c_clear_meets_post_set :
  cover property (post_record_s1 && seq_tap_clear[post_bank_s1]);

  c_flag_already_set :
  cover property (pre_record_s1 && (pre_allowed_q[pre_bank_s1] & pre_flat[pre_bank_s1]) != '0);

  c_lookup_hit :
  cover property (lookup_due_q && tap_sweep_pre && tap_sweep_post);

endmodule
// verilator lint_on SYNCASYNCNET
