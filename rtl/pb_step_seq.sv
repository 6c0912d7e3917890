// ============================================================================
// pb_step_seq.sv : step handshake, epoch drain and phase control
// ============================================================================

module pb_step_seq
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Barrier
    input  logic step_req,
    output logic step_done,

    // Step number and tag window
    output logic [STEP_W-1:0] seq_step,
    output logic              seq_step_change,
    output logic              seq_step_inc,
    output logic              seq_ingress_drain_done,
    output logic              seq_ingress_dispatch_en,

    // In-flight accounting
    input logic                  ingress_seq_accept,
    input logic                  ingress_seq_accept_epoch,
    input logic                  ingress_seq_lookup,
    input logic                  ingress_seq_lookup_epoch,
    input logic [LIST_LEN_W-1:0] ingress_seq_lookup_length,
    input logic [  RETIRE_W-1:0] bank_seq_retire          [NUM_BANKS][2],
    input logic [ NUM_BANKS-1:0] bank_seq_sweep_busy,

    // Phase
    output logic                 seq_phase_start,
    output logic                 seq_sweep_start,
    input  logic [NUM_BANKS-1:0] lane_seq_done,
    input  logic                 egress_seq_done,

    // Registers
    input  logic                                        regs_seq_enable,
    input  logic                                        regs_seq_ring_clear,
    input  logic                                        regs_seq_step_wr,
    input  logic [                          STEP_W-1:0] regs_seq_step_wdata,
    input  logic                                        regs_seq_profile_pending,
    output logic                                        seq_regs_phase_busy,
    output logic                                        seq_regs_stepping,
    output logic                                        seq_regs_idle,
    output logic                                        seq_regs_sweep_busy,
    output logic                                        seq_regs_ring_clear_err,
    output logic                                        seq_regs_step_wr_err,
    output logic                                        seq_regs_step_wr_taken,
    output logic                                        seq_regs_step_req_err,
    output logic                                        seq_regs_step_done,
    output logic                                        seq_regs_phase_cycles_valid,
    output logic [                                15:0] seq_regs_phase_cycles,
    output logic [$clog2(2*NUM_BANKS*RING_LANES+1)-1:0] seq_regs_retired
);

  localparam int unsigned RetiredW = $clog2(2 * NUM_BANKS * RING_LANES + 1);
  localparam int unsigned BankRetiredW = $clog2(NUM_BANKS * RING_LANES + 1);
  localparam int unsigned PhaseCyclesW = 16;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_HOLD,
    SEQ_PHASE,
    SEQ_FINISH,
    SEQ_DONE
  } seq_state_e;

  seq_state_e                    state_q;
  seq_state_e                    state_next;
  logic       [      STEP_W-1:0] step_q;

  // ==========================================================================
  // In-flight counters
  // ==========================================================================
  logic       [  INFLIGHT_W-1:0] inflight_q      [2];
  logic       [BankRetiredW-1:0] retired_epoch   [2];
  logic       [  INFLIGHT_W-1:0] inflight_add    [2];
  logic       [  INFLIGHT_W-1:0] inflight_sub    [2];
  logic                          accept_q;
  logic                          accept_epoch_q;
  logic                          previous_epoch;
  logic                          accept_previous;
  logic                          inflight_empty;
  logic                          drain_ok;

  // The acceptance comes straight from the event port's tag compare, so it
  // is registered before it joins the counter adders. Until then the drain
  // and empty tests see it as a separate term.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q       <= 1'b0;
      accept_epoch_q <= 1'b0;
    end else begin
      accept_q <= ingress_seq_accept;
      if (ingress_seq_accept) accept_epoch_q <= ingress_seq_accept_epoch;
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < 2; e++) begin
      retired_epoch[e] = '0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        retired_epoch[e] = retired_epoch[e] + BankRetiredW'(bank_seq_retire[b][e]);
      end
      inflight_add[e] = '0;
      inflight_sub[e] = INFLIGHT_W'(retired_epoch[e]);
      if (accept_q && (accept_epoch_q == e[0])) begin
        inflight_add[e] = inflight_add[e] + 1'b1;
      end
      if (ingress_seq_lookup && (ingress_seq_lookup_epoch == e[0])) begin
        inflight_add[e] = inflight_add[e] + INFLIGHT_W'(ingress_seq_lookup_length);
        inflight_sub[e] = inflight_sub[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q[0] <= '0;
      inflight_q[1] <= '0;
    end else begin
      inflight_q[0] <= inflight_q[0] + inflight_add[0] - inflight_sub[0];
      inflight_q[1] <= inflight_q[1] + inflight_add[1] - inflight_sub[1];
    end
  end

  // The counter is two cycles behind acceptance, so an event of the drained
  // epoch accepted in this or the previous cycle holds the drain off.
  assign previous_epoch = !step_q[0];
  assign accept_previous = (ingress_seq_accept && (ingress_seq_accept_epoch == previous_epoch))
                        || (accept_q && (accept_epoch_q == previous_epoch));
  assign drain_ok = (inflight_q[previous_epoch] == '0) && !accept_previous;
  assign inflight_empty = (inflight_q[0] == '0) && (inflight_q[1] == '0)
                       && !ingress_seq_accept && !accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_regs_retired <= '0;
    end else begin
      seq_regs_retired <= RetiredW'(retired_epoch[0]) + RetiredW'(retired_epoch[1]);
    end
  end

  // ==========================================================================
  // Ring sweep
  // ==========================================================================
  // Armed from reset and from an accepted ring clear until a bank reports the
  // sweep, so no request slips in before the banks raise their busy flags.
  logic sweep_armed_q;
  logic sweep_active;
  logic ring_clear_ok;
  logic sweep_start_q;
  logic ring_clear_err_q;

  assign sweep_active  = sweep_armed_q || (|bank_seq_sweep_busy);
  assign ring_clear_ok = !regs_seq_enable && (state_q == SEQ_IDLE) && inflight_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_armed_q    <= 1'b1;
      sweep_start_q    <= 1'b0;
      ring_clear_err_q <= 1'b0;
    end else begin
      sweep_start_q    <= regs_seq_ring_clear && ring_clear_ok && !sweep_active;
      ring_clear_err_q <= regs_seq_ring_clear && !ring_clear_ok;
      if (regs_seq_ring_clear && ring_clear_ok && !sweep_active) begin
        sweep_armed_q <= 1'b1;
      end else if (|bank_seq_sweep_busy) begin
        sweep_armed_q <= 1'b0;
      end
    end
  end

  assign seq_sweep_start         = sweep_start_q;
  assign seq_regs_ring_clear_err = ring_clear_err_q;
  assign seq_regs_sweep_busy     = sweep_active;

  // Dispatch goes on while a step runs, even with ENABLE cleared, because the
  // drain of that step may still wait for queued events tagged N-1.
  assign seq_ingress_dispatch_en = (regs_seq_enable || (state_q != SEQ_IDLE)) && !sweep_active;

  // ==========================================================================
  // Barrier handshake
  // ==========================================================================
  logic step_req_q;
  logic step_done_q;
  logic early_drop_q;
  logic step_req_err_q;
  logic request_take;
  logic request_fall;
  logic request_rise;

  assign request_take = (state_q == SEQ_IDLE) && step_req && regs_seq_enable && !sweep_active
                     && !regs_seq_step_wr;
  assign request_fall = step_req_q && !step_req && !step_done_q;
  assign request_rise = !step_req_q && step_req && step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_req_q     <= 1'b0;
      step_req_err_q <= 1'b0;
    end else begin
      step_req_q     <= step_req;
      step_req_err_q <= request_fall || request_rise;
    end
  end

  // A request dropped before step_done still completes its step, and then
  // step_done is high for exactly one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_drop_q <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      early_drop_q <= 1'b0;
    end else if (request_fall) begin
      early_drop_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Step state
  // ==========================================================================
  logic                 lanes_done;
  logic [NUM_BANKS-1:0] lane_done_q;
  logic                 egress_done_q;

  assign lanes_done = &(lane_done_q | lane_seq_done);

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SEQ_IDLE: begin
        if (request_take) state_next = SEQ_DRAIN;
      end
      SEQ_DRAIN: begin
        if (drain_ok) state_next = regs_seq_profile_pending ? SEQ_HOLD : SEQ_PHASE;
      end
      SEQ_HOLD: begin
        if (!regs_seq_profile_pending) state_next = SEQ_PHASE;
      end
      SEQ_PHASE: begin
        if (lanes_done) state_next = SEQ_FINISH;
      end
      SEQ_FINISH: begin
        if (egress_done_q || egress_seq_done) state_next = SEQ_DONE;
      end
      SEQ_DONE: begin
        if (early_drop_q || !step_req) state_next = SEQ_IDLE;
      end
      default: state_next = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      state_q <= state_next;
    end
  end

  logic phase_enter;
  logic phase_leave;

  assign phase_enter = (state_q != SEQ_PHASE) && (state_next == SEQ_PHASE);
  assign phase_leave = (state_q == SEQ_PHASE) && lanes_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_done_q   <= '0;
      egress_done_q <= 1'b0;
    end else if (phase_enter) begin
      lane_done_q   <= '0;
      egress_done_q <= 1'b0;
    end else begin
      lane_done_q <= lane_done_q | lane_seq_done;
      if (egress_seq_done) egress_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Phase pulses and levels
  // ==========================================================================
  logic phase_start_q;
  logic phase_busy_q;
  logic drain_done_q;
  logic step_done_rise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_start_q    <= 1'b0;
      phase_busy_q     <= 1'b0;
      step_done_q      <= 1'b0;
      step_done_rise_q <= 1'b0;
    end else begin
      phase_start_q <= phase_enter;
      if (phase_enter) begin
        phase_busy_q <= 1'b1;
      end else if (phase_leave) begin
        phase_busy_q <= 1'b0;
      end
      step_done_q      <= (state_next == SEQ_DONE);
      step_done_rise_q <= (state_q != SEQ_DONE) && (state_next == SEQ_DONE);
    end
  end

  assign seq_phase_start     = phase_start_q;
  assign seq_regs_phase_busy = phase_busy_q;
  assign step_done           = step_done_q;
  assign seq_regs_step_done  = step_done_rise_q;

  // ==========================================================================
  // Step number
  // ==========================================================================
  logic step_wr_ok;
  logic step_change_q;
  logic step_inc_q;
  logic step_wr_err_q;

  // A write is refused while anything is in flight, including an event accepted
  // in the pulse cycle. Contributions carry their epoch but not their step, so
  // a new N would send them to other slots.
  assign step_wr_ok = regs_seq_step_wr && (state_q == SEQ_IDLE) && inflight_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      step_change_q <= 1'b0;
      step_inc_q    <= 1'b0;
      step_wr_err_q <= 1'b0;
    end else begin
      step_change_q <= phase_leave || step_wr_ok;
      step_inc_q    <= phase_leave;
      step_wr_err_q <= regs_seq_step_wr && !step_wr_ok;
      if (phase_leave) begin
        step_q <= step_q + 1'b1;
      end else if (step_wr_ok) begin
        step_q <= regs_seq_step_wdata;
      end
    end
  end

  // Tag N-1 is late from the cycle after the drain until N changes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_done_q <= 1'b0;
    end else if (phase_leave || step_wr_ok) begin
      drain_done_q <= 1'b0;
    end else if ((state_q == SEQ_DRAIN) && drain_ok) begin
      drain_done_q <= 1'b1;
    end
  end

  // A STEP write reaches every consumer from the N register one cycle after its
  // pulse, so no path runs from the register file through here to another unit.
  assign seq_step               = step_q;
  assign seq_step_change        = step_change_q;
  assign seq_step_inc           = step_inc_q;
  assign seq_ingress_drain_done = drain_done_q;
  assign seq_regs_step_wr_err   = step_wr_err_q;
  assign seq_regs_step_wr_taken = step_wr_ok;
  assign seq_regs_step_req_err  = step_req_err_q;

  // ==========================================================================
  // Status and phase length
  // ==========================================================================
  logic [PhaseCyclesW-1:0] phase_count_q;
  logic                    phase_cycles_valid_q;
  logic [PhaseCyclesW-1:0] phase_cycles_q;
  logic                    idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_count_q        <= '0;
      phase_cycles_valid_q <= 1'b0;
      phase_cycles_q       <= '0;
      idle_q               <= 1'b0;
    end else begin
      if (phase_enter) begin
        phase_count_q <= PhaseCyclesW'(1);
      end else if (phase_busy_q && !(&phase_count_q)) begin
        phase_count_q <= phase_count_q + 1'b1;
      end
      phase_cycles_valid_q <= phase_leave;
      if (phase_leave) phase_cycles_q <= phase_count_q;
      idle_q <= (state_next == SEQ_IDLE) && !sweep_active && inflight_empty;
    end
  end

  assign seq_regs_stepping           = (state_q != SEQ_IDLE);
  assign seq_regs_idle               = idle_q;
  assign seq_regs_phase_cycles_valid = phase_cycles_valid_q;
  assign seq_regs_phase_cycles       = phase_cycles_q;

endmodule
