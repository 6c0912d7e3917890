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

  // Every ready of the table port is a flop that is low in the first cycle
  // after reset.
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  a_axi_not_ready_first_cycle :
  assert property (@(posedge clk)
    rst_n && after_reset_q |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  // ==========================================================================
  // Ring read latency
  // ==========================================================================
  // A one-beat ring read whose address is taken while no other read is open
  // has its data by the specification's bound, while RREADY stays high and no
  // sweep runs. AR in cycle 0 gives RVALID by cycle RingReadLimit.
  localparam int unsigned RingReadLimit = 17;
  localparam int unsigned AgeW = $clog2(RingReadLimit + 1);
  localparam int unsigned OpenW = 16;

  logic             ar_fire;
  logic             r_last_fire;
  logic             ring_read_start;
  logic             ring_read_quiet;
  logic [OpenW-1:0] reads_open_q;
  logic             ring_read_q;
  logic [ AgeW-1:0] ring_read_age_q;

  assign ar_fire = pb_core.s_axi_arvalid && s_axi_arready;
  assign r_last_fire = s_axi_rvalid && pb_core.s_axi_rready && pb_core.s_axi_rlast;
  assign ring_read_start = ar_fire && (reads_open_q == '0) && (pb_core.s_axi_arlen == 8'd0)
      && (pb_core.s_axi_araddr[19:16] == 4'h2);
  assign ring_read_quiet = pb_core.s_axi_rready && (pb_core.bank_seq_sweep_busy == '0)
      && !pb_core.seq_sweep_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q    <= '0;
      ring_read_q     <= 1'b0;
      ring_read_age_q <= '0;
    end else begin
      reads_open_q <= reads_open_q + OpenW'(ar_fire) - OpenW'(r_last_fire);
      if (ring_read_start) begin
        ring_read_q     <= 1'b1;
        ring_read_age_q <= AgeW'(1);
      end else if (ring_read_q) begin
        if (r_last_fire || !ring_read_quiet) ring_read_q <= 1'b0;
        if (ring_read_age_q != AgeW'(RingReadLimit)) ring_read_age_q <= ring_read_age_q + 1'b1;
      end
    end
  end

  a_ring_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_read_q && ring_read_quiet && (ring_read_age_q == AgeW'(RingReadLimit)) |-> s_axi_rvalid);

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The accumulate proof across the router and the banks, as run in
  // simulation. One neuron and slot are tracked, those of the first
  // contribution that leaves the fetch after reset, and its dispatched and
  // retired sums must agree whenever nothing is in flight. Unit signals are
  // read from the top level by upward name.
  localparam int unsigned SumW = 24;
  localparam int unsigned CountW = 24;

  pb_contrib_t [SYN_PER_ROW-1:0] group;
  logic                          group_take;

  assign group = pb_core.fetch_router_contrib;
  assign group_take = pb_core.router_fetch_ready && (|pb_core.fetch_router_valid);

  // Tracked neuron and slot
  logic                track_valid_q;
  logic [NEURON_W-1:0] track_neuron_q;
  logic [  SLOT_W-1:0] track_slot_q;
  logic [  BANK_W-1:0] track_bank;
  logic [ LOCAL_W-1:0] track_local;

  assign track_bank  = track_neuron_q[BANK_W-1:0];
  assign track_local = track_neuron_q[NEURON_W-1:BANK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= 1'b0;
    end else if (!track_valid_q && group_take && pb_core.fetch_router_valid[0]) begin
      track_valid_q  <= 1'b1;
      track_neuron_q <= group[0].neuron;
      track_slot_q   <= group[0].slot;
    end
  end

  // Dispatched weights and contributions
  logic signed [  SumW-1:0] dispatched_add;
  logic        [CountW-1:0] accepted;
  logic        [CountW-1:0] retired;

  always_comb begin
    dispatched_add = '0;
    accepted = '0;
    retired = '0;
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      if (group_take && pb_core.fetch_router_valid[i]) begin
        accepted = accepted + 1'b1;
        if ((track_valid_q ? track_neuron_q : group[0].neuron) == group[i].neuron
            && (track_valid_q ? track_slot_q : group[0].slot) == group[i].slot) begin
          dispatched_add = dispatched_add + SumW'(group[i].weight);
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      retired = retired + CountW'(bank_seq_retire[b][0]) + CountW'(bank_seq_retire[b][1]);
    end
  end

  // Accumulate writes of every bank to the tracked word
  logic [NUM_BANKS-1:0]                                    bank_acc_we;
  logic [NUM_BANKS-1:0][RING_MACRO_W-1:0]                  bank_acc_macro;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0]                  bank_we;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0][RING_WORD_W-1:0] bank_waddr;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0][RING_DATA_W-1:0] bank_wdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_port
    assign bank_acc_we[b]    = pb_core.g_bank[b].u_ring_bank.rmw_ram_acc_we_s4;
    assign bank_acc_macro[b] = pb_core.g_bank[b].u_ring_bank.rmw_ram_acc_macro_s4;
    for (genvar m = 0; m < RING_MACROS; m++) begin : g_macro
      assign bank_we[b][m]    = pb_core.g_bank[b].u_ring_bank.ram_we[m];
      assign bank_waddr[b][m] = RING_WORD_W'(pb_core.g_bank[b].u_ring_bank.ram_waddr[m]);
      assign bank_wdata[b][m] = pb_core.g_bank[b].u_ring_bank.ram_wdata[m];
    end
  end

  logic        [ RING_WORD_W-1:0] track_word;
  logic        [             1:0] track_lane;
  logic        [RING_MACRO_W-1:0] track_macro;
  logic                           slot_acc;
  logic                           stage_acc;
  logic signed [    CHARGE_W-1:0] slot_new;
  logic signed [    CHARGE_W-1:0] stage_new;
  logic signed [    CHARGE_W-1:0] slot_charge_q;
  logic signed [    CHARGE_W-1:0] stage_charge_q;

  assign track_word = track_local[LOCAL_W-1:2];
  assign track_lane = track_local[1:0];
  assign track_macro = RING_MACRO_W'(track_slot_q);
  assign slot_new = bank_wdata[track_bank][track_macro][track_lane*CHARGE_W+:CHARGE_W];
  assign stage_new = bank_wdata[track_bank][RING_STAGE_MACRO][track_lane*CHARGE_W+:CHARGE_W];
  assign slot_acc    = bank_acc_we[track_bank] && bank_acc_macro[track_bank] == track_macro
                    && bank_we[track_bank][track_macro]
                    && bank_waddr[track_bank][track_macro] == track_word;
  assign stage_acc   = bank_acc_we[track_bank] && bank_acc_macro[track_bank] == RING_STAGE_MACRO
                    && bank_waddr[track_bank][RING_STAGE_MACRO] == track_word
                    && track_slot_q == pb_core.seq_step[SLOT_W-1:0];

  // Sums, counts and a flag for a charge that reached a rail
  logic signed [  SumW-1:0] dispatched_sum_q;
  logic signed [  SumW-1:0] retired_sum_q;
  logic        [CountW-1:0] dispatched_count_q;
  logic        [CountW-1:0] retired_count_q;
  logic                     railed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatched_sum_q   <= '0;
      retired_sum_q      <= '0;
      dispatched_count_q <= '0;
      retired_count_q    <= '0;
      railed_q           <= 1'b0;
      slot_charge_q      <= '0;
      stage_charge_q     <= '0;
    end else begin
      dispatched_sum_q   <= dispatched_sum_q + dispatched_add;
      dispatched_count_q <= dispatched_count_q + accepted;
      retired_count_q    <= retired_count_q + retired;
      if (slot_acc) begin
        retired_sum_q <= retired_sum_q + SumW'(slot_new) - SumW'(slot_charge_q);
      end else if (stage_acc) begin
        retired_sum_q <= retired_sum_q + SumW'(stage_new) - SumW'(stage_charge_q);
      end
      if ((slot_acc && (slot_new == '1 << (CHARGE_W - 1) || slot_new == ~('1 << (CHARGE_W - 1))))
          || (stage_acc && (stage_new == '1 << (CHARGE_W - 1)
                            || stage_new == ~('1 << (CHARGE_W - 1))))) begin
        railed_q <= 1'b1;
      end
      if (track_valid_q && bank_we[track_bank][track_macro]
          && bank_waddr[track_bank][track_macro] == track_word) begin
        slot_charge_q <= slot_new;
      end
      if (track_valid_q && bank_we[track_bank][RING_STAGE_MACRO]
          && bank_waddr[track_bank][RING_STAGE_MACRO] == track_word) begin
        stage_charge_q <= stage_new;
      end
    end
  end

  a_retire_not_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    retired_count_q + retired <= dispatched_count_q);

  a_sums_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_valid_q && !railed_q && retired_count_q == dispatched_count_q
    |-> retired_sum_q == dispatched_sum_q);

  // Environment of the accumulate proof at the router: no contribution of
  // epoch (N-1) mod 2 from the drain until N changes, and none during a sweep
  logic [SYN_PER_ROW-1:0] group_previous;

  for (genvar i = 0; i < SYN_PER_ROW; i++) begin : g_group_epoch
    assign group_previous[i] = pb_core.fetch_router_valid[i] && group[i].epoch == previous_epoch;
  end

  a_no_previous_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    pb_core.seq_ingress_drain_done |-> group_previous == '0);

  a_no_contribution_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
    pb_core.seq_regs_sweep_busy |-> pb_core.fetch_router_valid == '0);

  // Drain at the queues: a contribution due at step N still queued in its
  // bank never meets a Clear of its word. One contribution at a time is
  // followed, lane 0 of an accepted group, until its bank pops it.
  localparam int unsigned AheadW = 8;
  localparam int unsigned LaneW = $clog2(RING_LANES);

  logic [  NUM_BANKS-1:0][AheadW-1:0] queued_q;
  logic [  NUM_BANKS-1:0][AheadW-1:0] queued_push;
  logic                               follow_q;
  logic [     BANK_W-1:0]             follow_bank_q;
  logic [RING_WORD_W-1:0]             follow_word_q;
  logic [     SLOT_W-1:0]             follow_slot_q;
  logic                               follow_delay16_q;
  logic                               follow_epoch_q;
  logic [     AheadW-1:0]             follow_ahead_q;
  logic [     BANK_W-1:0]             follow_bank;
  logic [     AheadW-1:0]             follow_pop;
  logic                               follow_start;

  always_comb begin
    queued_push = '0;
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      if (group_take && pb_core.fetch_router_valid[i]) begin
        queued_push[group[i].neuron[BANK_W-1:0]] = queued_push[group[i].neuron[BANK_W-1:0]] + 1'b1;
      end
    end
  end

  assign follow_bank  = follow_bank_q;
  assign follow_pop   = AheadW'(pb_core.bank_router_pop[follow_bank]);
  assign follow_start = !follow_q && group_take && pb_core.fetch_router_valid[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      follow_q <= 1'b0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        queued_q[b] <= queued_q[b] + queued_push[b] - AheadW'(pb_core.bank_router_pop[b]);
      end
      if (follow_start) follow_q <= 1'b1;
      else if (follow_q && follow_pop > follow_ahead_q) follow_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (follow_start) begin
      follow_bank_q <= group[0].neuron[BANK_W-1:0];
      follow_word_q <= group[0].neuron[NEURON_W-1:BANK_W+LaneW];
      follow_slot_q <= group[0].slot;
      follow_delay16_q <= group[0].delay16;
      follow_epoch_q <= group[0].epoch;
      follow_ahead_q   <= queued_q[group[0].neuron[BANK_W-1:0]]
                        - AheadW'(pb_core.bank_router_pop[group[0].neuron[BANK_W-1:0]]);
    end else if (follow_q) begin
      follow_ahead_q <= follow_ahead_q - follow_pop;
    end
  end

  logic [  NUM_BANKS-1:0] bank_clear;
  logic [RING_WORD_W-1:0] bank_clear_word[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_clear
    assign bank_clear[b]      = pb_core.g_bank[b].u_ring_bank.issue_rmw_clear_s0;
    assign bank_clear_word[b] = pb_core.g_bank[b].u_ring_bank.issue_rmw_clear_word_s0;
  end

  logic follow_due_now;

  assign follow_due_now = follow_slot_q == pb_core.seq_step[SLOT_W-1:0]
      && !(follow_delay16_q && follow_epoch_q == pb_core.seq_step[0]);

  a_follow_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
    follow_q |-> follow_ahead_q < queued_q[follow_bank]);

  a_clear_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    follow_q && follow_due_now && bank_clear[follow_bank]
    |-> bank_clear_word[follow_bank] != follow_word_q);

endmodule
// verilator lint_on SYNCASYNCNET
