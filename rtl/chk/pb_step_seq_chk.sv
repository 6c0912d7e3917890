// ============================================================================
// pb_step_seq_chk.sv : assertions for the step sequencer
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_step_seq_chk
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic step_req,
    input logic step_done,

    input logic [STEP_W-1:0] seq_step,
    input logic              seq_step_change,
    input logic              seq_step_inc,
    input logic              seq_ingress_drain_done,
    input logic              seq_ingress_dispatch_en,

    input logic                 seq_phase_start,
    input logic                 seq_sweep_start,
    input logic [NUM_BANKS-1:0] lane_seq_done,

    input logic              regs_seq_enable,
    input logic              regs_seq_ring_clear,
    input logic              regs_seq_step_wr,
    input logic [STEP_W-1:0] regs_seq_step_wdata,
    input logic              regs_seq_profile_pending,
    input logic              seq_regs_phase_busy,
    input logic              seq_regs_stepping,
    input logic              seq_regs_sweep_busy,
    input logic              seq_regs_ring_clear_err,
    input logic              seq_regs_step_wr_err,
    input logic              seq_regs_step_req_err,

    input logic [INFLIGHT_W-1:0] inflight_q    [2],
    input logic [INFLIGHT_W-1:0] inflight_add  [2],
    input logic [INFLIGHT_W-1:0] inflight_sub  [2],
    input logic                  accept_q,
    input logic                  accept_epoch_q,
    input logic                  early_drop_q
);

  localparam int unsigned WideW = INFLIGHT_W + 1;

  logic previous_epoch;
  assign previous_epoch = !seq_step[0];

  // ==========================================================================
  // In-flight counters
  // ==========================================================================
  for (genvar e = 0; e < 2; e++) begin : g_epoch
    a_inflight_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      WideW'(inflight_q[e]) + WideW'(inflight_add[e]) >= WideW'(inflight_sub[e]));

    a_inflight_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      WideW'(inflight_q[e]) + WideW'(inflight_add[e]) - WideW'(inflight_sub[e])
          < (WideW'(1) << INFLIGHT_W));
  end

  // ==========================================================================
  // Drain rule
  // ==========================================================================
  a_drained_at_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phase_start |-> inflight_q[previous_epoch] == '0
        && !(accept_q && accept_epoch_q == previous_epoch));

  a_drained_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_phase_busy |-> inflight_q[previous_epoch] == '0);

  a_drain_flag_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_phase_busy |-> seq_ingress_drain_done);

  a_drain_flag_clears :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_change |-> !seq_ingress_drain_done);

  // ==========================================================================
  // Phase
  // ==========================================================================
  a_phase_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phase_start |-> seq_regs_phase_busy && seq_regs_stepping && !seq_regs_sweep_busy
        && $past(
      !regs_seq_profile_pending
  ));

  a_phase_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_phase_start |=> !seq_phase_start);

  a_lanes_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n) lane_seq_done == '0 || lane_seq_done == '1);

  a_lanes_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) lane_seq_done != '0 |-> seq_regs_phase_busy);

  a_phase_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_phase_busy && lane_seq_done == '1
    |=> !seq_regs_phase_busy && seq_step_inc && seq_step == $past(
      seq_step
  ) + 1'b1);

  a_step_inc_after_phase :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_inc |-> seq_step_change && $past(
      seq_regs_phase_busy
  ) && !seq_regs_phase_busy);

  a_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_step_change |-> $stable(seq_step));

  // ==========================================================================
  // Barrier handshake
  // ==========================================================================
  // From the second sampled cycle of reset, as at the top level
  a_done_quiet_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !step_done);

  a_done_after_phase :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      step_done
  ) |-> seq_regs_stepping && !seq_regs_phase_busy);

  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_done && step_req && !early_drop_q |=> step_done);

  a_done_released :
  assert property (@(posedge clk) disable iff (!rst_n) step_done && !step_req |=> !step_done);

  a_done_early_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) step_done && early_drop_q |=> !step_done);

  // The sampled step_req of the last reset cycle is not compared, because
  // the sequencer starts from a cleared copy of it
  a_early_drop_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && $fell(
      step_req
  ) && !step_done |=> seq_regs_step_req_err);

  a_early_rise_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      step_req
  ) && step_done |=> seq_regs_step_req_err);

  a_stepping_until_done_falls :
  assert property (@(posedge clk) disable iff (!rst_n) step_done |-> seq_regs_stepping);

  // ==========================================================================
  // Register commands
  // ==========================================================================
  logic step_quiet;

  assign step_quiet = !seq_regs_stepping && inflight_q[0] == '0 && inflight_q[1] == '0
                   && !accept_q && !pb_step_seq.ingress_seq_accept;

  a_step_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_step_wr && !step_quiet |=> seq_regs_step_wr_err
        && (seq_step_inc || $stable(
      seq_step
  )));

  a_step_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_step_wr && step_quiet |=> seq_step_change && seq_step == $past(
      regs_seq_step_wdata
  ) && !seq_regs_step_wr_err);

  a_step_change_cause :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_change |-> $past(
      (seq_regs_phase_busy && lane_seq_done == '1) || (regs_seq_step_wr && step_quiet)
  ));

  a_ring_clear_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_ring_clear |=> seq_sweep_start || seq_regs_ring_clear_err || seq_regs_sweep_busy);

  a_sweep_start_legal :
  assert property (@(posedge clk) disable iff (!rst_n) seq_sweep_start |-> $past(
      !regs_seq_enable && !seq_regs_stepping
  ) && inflight_q[0] == '0 && inflight_q[1] == '0);

  a_sweep_blocks_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_sweep_busy |-> !seq_ingress_dispatch_en && !seq_phase_start);

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The step sequencer proof, as run in simulation. The in-flight contents
  // are rebuilt from the unit's inputs, which are read by upward name, and
  // the input contracts that the proof assumes are checked here instead.
  localparam int unsigned ModelW = INFLIGHT_W + 2;
  localparam int unsigned AgeW = 16;
  localparam int unsigned LaneBound = 1024;
  localparam int unsigned EgressBound = 4096;
  localparam int unsigned PendingBound = 64;
  localparam int unsigned StepBound = PendingBound + LaneBound + EgressBound + 3;

  logic              accept;
  logic              accept_epoch;
  logic              lookup;
  logic              lookup_epoch;
  logic [ModelW-1:0] lookup_length;
  logic              egress_done;
  logic [ModelW-1:0] queued_q      [2];
  logic [ModelW-1:0] pending_q     [2];
  logic [ModelW-1:0] retired       [2];
  logic [ModelW-1:0] held          [2];

  assign accept        = pb_step_seq.ingress_seq_accept;
  assign accept_epoch  = pb_step_seq.ingress_seq_accept_epoch;
  assign lookup        = pb_step_seq.ingress_seq_lookup;
  assign lookup_epoch  = pb_step_seq.ingress_seq_lookup_epoch;
  assign lookup_length = ModelW'(pb_step_seq.ingress_seq_lookup_length);
  assign egress_done   = pb_step_seq.egress_seq_done;

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      retired[e] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        retired[e] = retired[e] + ModelW'(pb_step_seq.bank_seq_retire[b][e]);
      end
      held[e] = ModelW'(accept_q && accept_epoch_q == e[0]);
    end
  end

  // Events before lookup and contributions not yet retired, per epoch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 2; e++) begin
        queued_q[e]  <= '0;
        pending_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < 2; e++) begin
        queued_q[e] <= queued_q[e] + ModelW'(accept && accept_epoch == e[0])
                     - ModelW'(lookup && lookup_epoch == e[0]);
        pending_q[e] <= pending_q[e] - retired[e]
                      + ((lookup && lookup_epoch == e[0]) ? lookup_length : '0);
      end
    end
  end

  // Input contracts
  for (genvar e = 0; e < 2; e++) begin : g_contract
    a_lookup_has_event :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup && lookup_epoch == e[0] |-> queued_q[e] != '0);

    a_retire_within_pending :
    assert property (@(posedge clk) disable iff (!rst_n) retired[e] <= pending_q[e]);

    a_counter_matches_model :
    assert property (@(posedge clk) disable iff (!rst_n)
      ModelW'(inflight_q[e]) + held[e] == queued_q[e] + pending_q[e]);
  end

  a_late_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ingress_drain_done && accept |-> accept_epoch != previous_epoch);

  // Drain
  a_model_drained_while_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_ingress_drain_done |-> queued_q[previous_epoch] + pending_q[previous_epoch] == '0
        && held[previous_epoch] == '0);

  a_model_drained_at_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phase_start |-> queued_q[previous_epoch] + pending_q[previous_epoch] == '0);

  a_model_drained_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_regs_phase_busy |-> queued_q[previous_epoch] + pending_q[previous_epoch] == '0);

  // A taken STEP write finds nothing in flight
  logic model_quiet;

  assign model_quiet = queued_q[0] + pending_q[0] == '0 && queued_q[1] + pending_q[1] == '0
                    && !accept;

  a_model_quiet_at_step_write :
  assert property (@(posedge clk) disable iff (!rst_n) seq_step_change && !seq_step_inc |-> $past(
      model_quiet
  ));

  // Done only after every lane and the egress since the phase start
  logic [NUM_BANKS-1:0] lanes_seen_q;
  logic                 egress_seen_q;
  logic                 step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_done_q <= 1'b0;
    else step_done_q <= step_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_seen_q  <= '0;
      egress_seen_q <= 1'b0;
    end else if (seq_phase_start) begin
      lanes_seen_q  <= lane_seq_done;
      egress_seen_q <= egress_done;
    end else if (step_done && !step_done_q) begin
      lanes_seen_q  <= '0;
      egress_seen_q <= 1'b0;
    end else begin
      lanes_seen_q  <= lanes_seen_q | lane_seq_done;
      egress_seen_q <= egress_seen_q | egress_done;
    end
  end

  a_done_after_lanes_and_egress :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      step_done
  ) |-> lanes_seen_q == '1 && egress_seen_q);

  // Progress. A request with the tile enabled, no sweep and the previous
  // epoch empty is followed until step_done. It is dropped when the
  // environment leaves the bounds under which the proof holds.
  logic            armed_q;
  logic            arm;
  logic            armed_epoch_q;
  logic [AgeW-1:0] age_q;
  logic [AgeW-1:0] phase_age_q;
  logic [AgeW-1:0] finish_age_q;
  logic [AgeW-1:0] pending_age_q;
  logic            bounds_kept;

  assign arm = !armed_q && step_req && !step_done && regs_seq_enable && !regs_seq_step_wr
            && !seq_regs_sweep_busy
            && queued_q[previous_epoch] + pending_q[previous_epoch] == '0
            && !(accept && accept_epoch == previous_epoch);

  assign bounds_kept = step_req && regs_seq_enable && !regs_seq_step_wr
      && pb_step_seq.bank_seq_sweep_busy == '0 && !(accept && accept_epoch == armed_epoch_q)
      && pending_age_q < AgeW'(PendingBound)
      && (phase_age_q < AgeW'(LaneBound) || lanes_seen_q == '1 || lane_seq_done == '1)
      && (finish_age_q < AgeW'(EgressBound) || egress_seen_q || egress_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q       <= 1'b0;
      armed_epoch_q <= 1'b0;
      age_q         <= '0;
      phase_age_q   <= '0;
      finish_age_q  <= '0;
      pending_age_q <= '0;
    end else if (arm) begin
      armed_q       <= 1'b1;
      armed_epoch_q <= previous_epoch;
      age_q         <= AgeW'(1);
      phase_age_q   <= '0;
      finish_age_q  <= '0;
      pending_age_q <= AgeW'(regs_seq_profile_pending);
    end else if (armed_q) begin
      if (step_done || !bounds_kept) armed_q <= 1'b0;
      if (age_q != '1) age_q <= age_q + 1'b1;
      if (!seq_regs_phase_busy) phase_age_q <= '0;
      else if (phase_age_q != '1) phase_age_q <= phase_age_q + 1'b1;
      if (seq_regs_phase_busy) finish_age_q <= '0;
      else if (lanes_seen_q == '1 && finish_age_q != '1) finish_age_q <= finish_age_q + 1'b1;
      if (!regs_seq_profile_pending) pending_age_q <= '0;
      else if (pending_age_q != '1) pending_age_q <= pending_age_q + 1'b1;
    end
  end

  a_step_done_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    armed_q && bounds_kept |-> age_q <= AgeW'(StepBound));

  // Pulses to the ring banks, as the accumulate proof assumes them. The walk
  // of the phase has written its last Clear before the increment, which the
  // ring bank checker asserts.
  logic in_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_phase_q <= 1'b0;
    else if (seq_phase_start) in_phase_q <= 1'b1;
    else if (seq_step_inc) in_phase_q <= 1'b0;
  end

  a_phase_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_phase_start |-> !in_phase_q && !seq_step_inc && !seq_regs_sweep_busy
        && pending_q[previous_epoch] == '0);

  a_step_inc_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_step_inc |-> in_phase_q && seq_step == $past(
      seq_step
  ) + 1'b1);

  a_sweep_start_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_sweep_start |-> !in_phase_q && !seq_step_inc && $past(
      !seq_regs_sweep_busy
  ) && pending_q[0] == '0 && pending_q[1] == '0);

endmodule
// verilator lint_on SYNCASYNCNET
