// ============================================================================
// step_harness.sv : step sequencer drain, counter and progress proof
// ============================================================================

module step_harness
  import pb_pkg::*;
#(
    parameter int unsigned LANE_BOUND    = 4,
    parameter int unsigned EGRESS_BOUND  = 4,
    parameter int unsigned PENDING_BOUND = 2
) (
    input logic clk,

    input logic step_req,

    input logic                  ingress_seq_accept,
    input logic                  ingress_seq_accept_epoch,
    input logic                  ingress_seq_lookup,
    input logic                  ingress_seq_lookup_epoch,
    input logic [LIST_LEN_W-1:0] ingress_seq_lookup_length,
    input logic [  RETIRE_W-1:0] bank_seq_retire          [NUM_BANKS][2],
    input logic [ NUM_BANKS-1:0] bank_seq_sweep_busy,

    input logic [NUM_BANKS-1:0] lane_seq_done,
    input logic                 egress_seq_done,

    input logic              regs_seq_enable,
    input logic              regs_seq_ring_clear,
    input logic              regs_seq_step_wr,
    input logic [STEP_W-1:0] regs_seq_step_wdata,
    input logic              regs_seq_profile_pending,

    // Chooses the request whose progress is checked
    input logic progress_pick
);

  // Wider than the unit's counters, so an underflow shows as a mismatch
  localparam int unsigned MODEL_W = INFLIGHT_W + 2;
  localparam int unsigned AGE_W = 8;

  // Request to step_done: one cycle each in DRAIN and DONE, the rest in HOLD,
  // PHASE and FINISH
  localparam int unsigned STEP_BOUND = PENDING_BOUND + LANE_BOUND + EGRESS_BOUND + 3;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                                        step_done;
  logic [                          STEP_W-1:0] seq_step;
  logic                                        seq_step_change;
  logic                                        seq_step_inc;
  logic                                        seq_ingress_drain_done;
  logic                                        seq_ingress_dispatch_en;
  logic                                        seq_phase_start;
  logic                                        seq_sweep_start;
  logic                                        seq_regs_phase_busy;
  logic                                        seq_regs_stepping;
  logic                                        seq_regs_idle;
  logic                                        seq_regs_sweep_busy;
  logic                                        seq_regs_ring_clear_err;
  logic                                        seq_regs_step_wr_err;
  logic                                        seq_regs_step_wr_taken;
  logic                                        seq_regs_step_req_err;
  logic                                        seq_regs_step_done;
  logic                                        seq_regs_phase_cycles_valid;
  logic [                                15:0] seq_regs_phase_cycles;
  logic [$clog2(2*NUM_BANKS*RING_LANES+1)-1:0] seq_regs_retired;

  pb_step_seq u_step_seq (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .step_req                   (step_req),
      .step_done                  (step_done),
      .seq_step                   (seq_step),
      .seq_step_change            (seq_step_change),
      .seq_step_inc               (seq_step_inc),
      .seq_ingress_drain_done     (seq_ingress_drain_done),
      .seq_ingress_dispatch_en    (seq_ingress_dispatch_en),
      .ingress_seq_accept         (ingress_seq_accept),
      .ingress_seq_accept_epoch   (ingress_seq_accept_epoch),
      .ingress_seq_lookup         (ingress_seq_lookup),
      .ingress_seq_lookup_epoch   (ingress_seq_lookup_epoch),
      .ingress_seq_lookup_length  (ingress_seq_lookup_length),
      .bank_seq_retire            (bank_seq_retire),
      .bank_seq_sweep_busy        (bank_seq_sweep_busy),
      .seq_phase_start            (seq_phase_start),
      .seq_sweep_start            (seq_sweep_start),
      .lane_seq_done              (lane_seq_done),
      .egress_seq_done            (egress_seq_done),
      .regs_seq_enable            (regs_seq_enable),
      .regs_seq_ring_clear        (regs_seq_ring_clear),
      .regs_seq_step_wr           (regs_seq_step_wr),
      .regs_seq_step_wdata        (regs_seq_step_wdata),
      .regs_seq_profile_pending   (regs_seq_profile_pending),
      .seq_regs_phase_busy        (seq_regs_phase_busy),
      .seq_regs_stepping          (seq_regs_stepping),
      .seq_regs_idle              (seq_regs_idle),
      .seq_regs_sweep_busy        (seq_regs_sweep_busy),
      .seq_regs_ring_clear_err    (seq_regs_ring_clear_err),
      .seq_regs_step_wr_err       (seq_regs_step_wr_err),
      .seq_regs_step_wr_taken     (seq_regs_step_wr_taken),
      .seq_regs_step_req_err      (seq_regs_step_req_err),
      .seq_regs_step_done         (seq_regs_step_done),
      .seq_regs_phase_cycles_valid(seq_regs_phase_cycles_valid),
      .seq_regs_phase_cycles      (seq_regs_phase_cycles),
      .seq_regs_retired           (seq_regs_retired)
  );

  // ==========================================================================
  // Datapath model
  // ==========================================================================
  // Events queued before lookup and contributions not yet retired, per epoch
  logic [MODEL_W-1:0] queued_q       [2];
  logic [MODEL_W-1:0] pending_q      [2];
  logic [MODEL_W-1:0] queued_next    [2];
  logic [MODEL_W-1:0] pending_next   [2];
  logic [MODEL_W-1:0] retired        [2];
  logic               previous_epoch;

  assign previous_epoch = !seq_step[0];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      retired[e] = '0;
      for (int b = 0; b < NUM_BANKS; b++) retired[e] = retired[e] + MODEL_W'(bank_seq_retire[b][e]);
      queued_next[e]  = queued_q[e];
      pending_next[e] = pending_q[e] - retired[e];
      if (ingress_seq_accept && ingress_seq_accept_epoch == e[0]) begin
        queued_next[e] = queued_next[e] + 1'b1;
      end
      if (ingress_seq_lookup && ingress_seq_lookup_epoch == e[0]) begin
        queued_next[e]  = queued_next[e] - 1'b1;
        pending_next[e] = pending_next[e] + MODEL_W'(ingress_seq_lookup_length);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q[0]  <= '0;
      queued_q[1]  <= '0;
      pending_q[0] <= '0;
      pending_q[1] <= '0;
    end else begin
      queued_q[0]  <= queued_next[0];
      queued_q[1]  <= queued_next[1];
      pending_q[0] <= pending_next[0];
      pending_q[1] <= pending_next[1];
    end
  end

  // ==========================================================================
  // Input contracts
  // ==========================================================================
  // A lookup takes a queued event, a bank retires at most one group of four,
  // and no bank retires more than was looked up. The ingress drops tag N-1
  // once the drain flag is up. The datapath never holds 2^18 contributions.
  for (genvar e = 0; e < 2; e++) begin : g_contract
    always_comb begin
      assume (!ingress_seq_lookup || ingress_seq_lookup_epoch != e[0] || queued_q[e] != '0);
      assume (retired[e] <= pending_q[e]);
      assume (queued_next[e] + pending_next[e] < MODEL_W'(2 ** INFLIGHT_W));
    end

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      always_comb assume (32'(bank_seq_retire[b][e]) <= RING_LANES);
    end
  end

  always_comb begin
    assume (!rst_n || !seq_ingress_drain_done || !ingress_seq_accept
            || ingress_seq_accept_epoch != previous_epoch);
  end

  // ==========================================================================
  // Counters and drain
  // ==========================================================================
  // The unit registers an acceptance before it joins the counter
  for (genvar e = 0; e < 2; e++) begin : g_epoch
    logic accept_held;

    assign accept_held = u_step_seq.accept_q && u_step_seq.accept_epoch_q == e[0];

    a_model_in_range :
    assert property (@(posedge clk) !rst_n || (queued_q[e] < MODEL_W'(2 ** INFLIGHT_W)
        && pending_q[e] < MODEL_W'(2 ** INFLIGHT_W)
        && queued_q[e] + pending_q[e] < MODEL_W'(2 ** INFLIGHT_W)));

    a_counter_matches :
    assert property (@(posedge clk) !rst_n
        || MODEL_W'(u_step_seq.inflight_q[e]) + MODEL_W'(accept_held)
           == queued_q[e] + pending_q[e]);
  end

  // From the drain until N changes the previous epoch stays empty
  a_drained_while_flagged :
  assert property (@(posedge clk) !rst_n || !seq_ingress_drain_done
      || (queued_q[previous_epoch] + pending_q[previous_epoch] == '0
          && !(u_step_seq.accept_q && u_step_seq.accept_epoch_q == previous_epoch)));

  a_start_in_phase :
  assert property (@(posedge clk) !rst_n || !seq_phase_start || seq_regs_phase_busy);

  a_drained_at_phase_start :
  assert property (@(posedge clk) !rst_n || !seq_phase_start
      || queued_q[previous_epoch] + pending_q[previous_epoch] == '0);

  a_drained_in_phase :
  assert property (@(posedge clk) !rst_n || !seq_regs_phase_busy
      || queued_q[previous_epoch] + pending_q[previous_epoch] == '0);

  // ==========================================================================
  // Step number
  // ==========================================================================
  // A STEP write is taken only when the unit is idle, the model holds nothing
  // in either epoch and no event is accepted in the pulse cycle. It reaches N
  // one cycle after its pulse, with the change flag, and N moves only while
  // that flag is high.
  logic              step_quiet;
  logic              counters_quiet;
  logic              step_taken_q;
  logic              step_refused_q;
  logic              counters_quiet_q;
  logic [STEP_W-1:0] step_written_q;
  logic [STEP_W-1:0] step_seen_q;

  assign step_quiet = !seq_regs_stepping && !ingress_seq_accept
                   && queued_q[0] + pending_q[0] == '0 && queued_q[1] + pending_q[1] == '0;

  assign counters_quiet = u_step_seq.inflight_q[0] == '0 && u_step_seq.inflight_q[1] == '0
                       && !u_step_seq.accept_q && !ingress_seq_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_taken_q     <= 1'b0;
      step_refused_q   <= 1'b0;
      counters_quiet_q <= 1'b0;
      step_written_q   <= '0;
      step_seen_q      <= '0;
    end else begin
      step_taken_q     <= regs_seq_step_wr && step_quiet;
      step_refused_q   <= regs_seq_step_wr && !step_quiet;
      counters_quiet_q <= counters_quiet;
      step_written_q   <= regs_seq_step_wdata;
      step_seen_q      <= seq_step;
    end
  end

  a_step_write_lands :
  assert property (@(posedge clk) !rst_n || !step_taken_q
      || (seq_step_change && seq_step == step_written_q && !seq_regs_step_wr_err));

  a_step_write_refused :
  assert property (@(posedge clk) !rst_n || !step_refused_q
      || (seq_regs_step_wr_err && (seq_step_inc || seq_step == step_seen_q)));

  a_step_write_quiet :
  assert property (@(posedge clk) !rst_n || !seq_step_change || seq_step_inc || counters_quiet_q);

  a_step_moves_on_change :
  assert property (@(posedge clk) !rst_n || seq_step_change || seq_step == step_seen_q);

  // ==========================================================================
  // Done after lanes and egress
  // ==========================================================================
  logic [NUM_BANKS-1:0] lanes_seen_q;
  logic                 egress_seen_q;
  logic                 step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_seen_q  <= '0;
      egress_seen_q <= 1'b0;
      step_done_q   <= 1'b0;
    end else begin
      step_done_q <= step_done;
      if (seq_phase_start) begin
        lanes_seen_q  <= lane_seq_done;
        egress_seen_q <= egress_seq_done;
      end else if (step_done && !step_done_q) begin
        lanes_seen_q  <= '0;
        egress_seen_q <= 1'b0;
      end else begin
        lanes_seen_q  <= lanes_seen_q | lane_seq_done;
        egress_seen_q <= egress_seen_q | egress_seq_done;
      end
    end
  end

  // The unit latches the same reports from the phase start on
  logic in_hold;
  logic in_phase;
  logic in_finish;
  logic in_done;

  // The proof reads the state by its encoding, in declaration order
  assign in_hold   = u_step_seq.state_q == 3'd2;
  assign in_phase  = u_step_seq.state_q == 3'd3;
  assign in_finish = u_step_seq.state_q == 3'd4;
  assign in_done   = u_step_seq.state_q == 3'd5;

  a_latches_match :
  assert property (@(posedge clk) !rst_n || !(seq_regs_phase_busy || in_finish) || seq_phase_start
      || (lanes_seen_q == u_step_seq.lane_done_q && egress_seen_q == u_step_seq.egress_done_q));

  a_lanes_before_finish :
  assert property (@(posedge clk) !rst_n || !in_finish || lanes_seen_q == '1);

  a_flagged_after_drain :
  assert property (@(posedge clk) !rst_n || seq_ingress_drain_done == (in_hold || in_phase));

  a_phase_state :
  assert property (@(posedge clk) !rst_n || seq_regs_phase_busy == in_phase);

  a_done_state :
  assert property (@(posedge clk) !rst_n || step_done == in_done);

  a_done_after_lanes_and_egress :
  assert property (@(posedge clk) !rst_n || !step_done || step_done_q
      || (lanes_seen_q == '1 && egress_seen_q));

  // ==========================================================================
  // Progress
  // ==========================================================================
  // A request is armed by choice when the tile is enabled, no sweep runs and
  // the previous epoch is empty. While it is armed the environment keeps the
  // handshake and the lanes and egress answer within their bounds. Requests
  // that are not armed keep every input free for the properties above.
  logic             armed_q;
  logic             arm;
  logic             armed_epoch_q;
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] phase_age_q;
  logic [AGE_W-1:0] finish_age_q;
  logic [AGE_W-1:0] pending_age_q;

  assign arm = progress_pick && !armed_q && step_req && !step_done && regs_seq_enable
            && !regs_seq_step_wr && !seq_regs_sweep_busy
            && queued_q[previous_epoch] + pending_q[previous_epoch] == '0
            && !(ingress_seq_accept && ingress_seq_accept_epoch == previous_epoch);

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
      age_q         <= AGE_W'(1);
      phase_age_q   <= '0;
      finish_age_q  <= '0;
      pending_age_q <= AGE_W'(regs_seq_profile_pending);
    end else if (armed_q) begin
      if (step_done) armed_q <= 1'b0;
      if (age_q != '1) age_q <= age_q + 1'b1;
      if (!seq_regs_phase_busy) phase_age_q <= '0;
      else if (phase_age_q != '1) phase_age_q <= phase_age_q + 1'b1;
      if (seq_regs_phase_busy) begin
        finish_age_q <= '0;
      end else if (lanes_seen_q == '1 && finish_age_q != '1) begin
        finish_age_q <= finish_age_q + 1'b1;
      end
      if (regs_seq_profile_pending) pending_age_q <= pending_age_q + 1'b1;
      else pending_age_q <= '0;
    end
  end

  // Environment of an armed request
  always_comb begin
    if (rst_n && armed_q) begin
      assume (step_req);
      assume (regs_seq_enable);
      assume (!regs_seq_step_wr);
      assume (bank_seq_sweep_busy == '0);
      assume (!ingress_seq_accept || ingress_seq_accept_epoch != armed_epoch_q);
      assume (pending_age_q < AGE_W'(PENDING_BOUND));
      assume (phase_age_q < AGE_W'(LANE_BOUND) || lanes_seen_q == '1 || lane_seq_done == '1);
      assume (finish_age_q < AGE_W'(EGRESS_BOUND) || egress_seen_q || egress_seq_done);
    end
  end

  a_step_done_in_bound :
  assert property (@(posedge clk) !rst_n || !armed_q || age_q <= AGE_W'(STEP_BOUND));

  // Time spent so far against the state reached, one bound per state
  logic in_drain;

  assign in_drain = u_step_seq.state_q == 3'd1;

  a_armed_busy :
  assert property (@(posedge clk) !rst_n || !armed_q || u_step_seq.state_q != 3'd0);

  a_armed_epoch :
  assert property (@(posedge clk) !rst_n || !armed_q || !(in_drain || in_hold || in_phase)
      || armed_epoch_q == previous_epoch);

  a_armed_drain :
  assert property (@(posedge clk) !rst_n || !armed_q || !in_drain || (age_q == AGE_W'(1)
      && phase_age_q == '0      && queued_q[previous_epoch] + pending_q[previous_epoch] == '0
      && !(u_step_seq.accept_q && u_step_seq.accept_epoch_q == previous_epoch)));

  a_armed_hold :
  assert property (@(posedge clk) !rst_n || !armed_q || !in_hold
      || (age_q <= pending_age_q + AGE_W'(1) && phase_age_q == '0));

  a_armed_phase :
  assert property (@(posedge clk) !rst_n || !armed_q || !in_phase
      || (phase_age_q <= AGE_W'(LANE_BOUND)
          && age_q <= phase_age_q + AGE_W'(PENDING_BOUND + 1)));

  a_armed_finish :
  assert property (@(posedge clk) !rst_n || !armed_q || !in_finish
      || (finish_age_q <= AGE_W'(EGRESS_BOUND)
          && age_q <= finish_age_q + AGE_W'(PENDING_BOUND + LANE_BOUND + 2)));

endmodule
