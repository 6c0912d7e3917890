// ============================================================================
// pb_plast_seq_chk.sv : assertions for the plasticity sequencer
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_seq_chk
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic step_req,
    input logic step_done,

    input logic                         regs_seq_enable,
    input logic                         regs_seq_learn,
    input logic            [ MOD_W-1:0] regs_seq_modulator,
    input logic                         regs_seq_clear,
    input logic                         regs_seq_step_wr,
    input logic            [STEP_W-1:0] regs_seq_step_wdata,
    input logic                         regs_seq_hold,
    input logic            [STEP_W-1:0] seq_regs_step,
    input logic                         seq_regs_stepping,
    input logic                         seq_regs_clearing,
    input pb_plast_phase_e              seq_regs_phase,
    input logic                         seq_regs_step_cycles_valid,
    input logic            [      31:0] seq_regs_step_cycles,
    input logic                         seq_regs_step_protocol_err,
    input logic                         seq_regs_step_done,

    input logic [STEP_W-1:0] seq_tap_step,
    input logic              seq_tap_closed,
    input logic              seq_tap_read_bank,
    input logic [       1:0] seq_tap_clear,
    input logic              tap_seq_drained,

    input logic             seq_sweep_start,
    input logic             seq_sweep_learn,
    input logic [MOD_W-1:0] seq_sweep_modulator,
    input logic             sweep_seq_done,
    input logic             seq_sweep_clear_start,
    input logic             sweep_seq_clear_done,

    input logic seq_trace_pass_start,
    input logic trace_seq_pass_done,
    input logic seq_trace_clear_start,
    input logic trace_seq_clear_done,

    input logic early_drop_q
);

  localparam int unsigned CYCLES_W = $bits(seq_regs_step_cycles);
  localparam int unsigned DISABLED_LATENCY_MAX = 4;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  // From the second sampled cycle of reset
  a_done_low_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !step_done);

  a_quiet_after_reset :
  assert property (after_reset_q |-> !step_done && seq_regs_phase == PHASE_IDLE
      && seq_tap_step == '0 && seq_tap_clear == '0 && !seq_sweep_start && !seq_trace_pass_start);

  // ==========================================================================
  // Input contract
  // ==========================================================================
  a_step_write_when_quiet :
  assert property (regs_seq_step_wr |-> !seq_regs_stepping && !seq_regs_clearing);

  a_clear_when_quiet :
  assert property (regs_seq_clear |-> !seq_regs_stepping && !seq_regs_clearing);

  a_one_command :
  assert property (!(regs_seq_clear && regs_seq_step_wr));

  // ==========================================================================
  // Request
  // ==========================================================================
  logic quiet;
  logic take;

  assign quiet = !seq_regs_stepping && !seq_regs_clearing;
  // Nothing is taken in reset, whatever the inputs show there
  assign take = rst_n && quiet && step_req && !step_done && !regs_seq_hold && !regs_seq_clear
             && !regs_seq_step_wr;

  a_take_when_allowed :
  assert property (take |=> seq_regs_stepping && seq_tap_closed && !step_done);

  a_take_only_when_allowed :
  assert property ($rose(seq_regs_stepping) |-> $past(take));

  a_take_path :
  assert property (take |=> seq_regs_phase == PHASE_DRAIN);

  // Done two cycles after a request with ENABLE clear
  a_disabled_path :
  assert property (take && !regs_seq_enable |=> seq_regs_phase == PHASE_DRAIN && !step_done
      ##1 step_done);

  a_sampled_at_take :
  assert property ($rose(
      seq_regs_stepping
  ) |-> seq_sweep_learn == $past(
      regs_seq_learn && regs_seq_modulator != '0
  ) && seq_sweep_modulator == $past(
      regs_seq_modulator
  ));

  a_sample_held :
  assert property (seq_regs_stepping && $past(
      seq_regs_stepping
  ) |-> $stable(
      seq_sweep_learn
  ) && $stable(
      seq_sweep_modulator
  ));

  // ==========================================================================
  // Handshake
  // ==========================================================================
  a_done_in_step :
  assert property (step_done |-> seq_regs_stepping && !seq_tap_closed);

  a_done_held :
  assert property (step_done && step_req && !early_drop_q |=> step_done);

  a_done_released :
  assert property (step_done && !step_req |=> !step_done);

  a_done_early_pulse :
  assert property (step_done && early_drop_q |=> !step_done);

  a_step_ends_with_done :
  assert property ($fell(seq_regs_stepping) |-> $past(step_done) && !step_done);

  // The sampled step_req of the last reset cycle is not compared, because
  // the sequencer starts from a cleared copy of it
  a_early_fall_flagged :
  assert property ($past(rst_n) && $fell(step_req) && !step_done |=> seq_regs_step_protocol_err);

  a_early_rise_flagged :
  assert property ($past(rst_n) && $rose(step_req) && step_done |=> seq_regs_step_protocol_err);

  a_protocol_err_cause :
  assert property (seq_regs_step_protocol_err |-> $past(
      ($fell(step_req) && !step_done) || ($rose(step_req) && step_done)
  ));

  a_done_pulse :
  assert property (seq_regs_step_done == (step_done && !$past(step_done)));

  // ==========================================================================
  // Phases
  // ==========================================================================
  pb_plast_phase_e phase_q;
  logic            phase_step_legal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_q <= PHASE_IDLE;
    else phase_q <= seq_regs_phase;
  end

  // A step with ENABLE clear goes from the drain phase straight to done
  always_comb begin
    unique case (phase_q)
      PHASE_IDLE:  phase_step_legal = seq_regs_phase inside {PHASE_DRAIN, PHASE_CLEAR};
      PHASE_DRAIN: phase_step_legal = seq_regs_phase inside {PHASE_SWEEP, PHASE_DONE};
      PHASE_SWEEP: phase_step_legal = seq_regs_phase == PHASE_TRACE;
      PHASE_TRACE: phase_step_legal = seq_regs_phase == PHASE_DONE;
      PHASE_DONE:  phase_step_legal = seq_regs_phase == PHASE_IDLE;
      PHASE_CLEAR: phase_step_legal = seq_regs_phase == PHASE_IDLE;
      default:     phase_step_legal = 1'b0;
    endcase
  end

  // Path of the step and the running trace pass
  logic enabled_q;
  logic trace_running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enabled_q <= 1'b0;
    else if (take) enabled_q <= regs_seq_enable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) trace_running_q <= 1'b0;
    else if (trace_seq_pass_done) trace_running_q <= 1'b0;
    else if (seq_trace_pass_start) trace_running_q <= 1'b1;
  end

  a_phase_known :
  assert property (seq_regs_phase inside {PHASE_IDLE, PHASE_DRAIN, PHASE_SWEEP, PHASE_TRACE,
                                          PHASE_DONE, PHASE_CLEAR});

  a_phase_order :
  assert property (seq_regs_phase != phase_q |-> phase_step_legal);

  a_stepping_phase :
  assert property (seq_regs_stepping == (seq_regs_phase != PHASE_IDLE
      && seq_regs_phase != PHASE_CLEAR));

  a_clearing_phase :
  assert property (seq_regs_clearing == (seq_regs_phase == PHASE_CLEAR));

  a_closed_level :
  assert property (seq_tap_closed == (seq_regs_stepping && !step_done));

  a_drain_waits :
  assert property (seq_regs_phase == PHASE_DRAIN && enabled_q && !tap_seq_drained
      |=> seq_regs_phase == PHASE_DRAIN);

  a_disabled_runs_nothing :
  assert property (seq_regs_stepping && !enabled_q |-> !seq_sweep_start && !seq_trace_pass_start
      && seq_regs_phase inside {PHASE_DRAIN, PHASE_DONE});

  a_sweep_start_legal :
  assert property (seq_sweep_start |-> seq_regs_phase == PHASE_SWEEP && $past(
      seq_regs_phase == PHASE_DRAIN && tap_seq_drained
  ));

  a_sweep_started :
  assert property (seq_regs_phase == PHASE_SWEEP && $past(
      seq_regs_phase
  ) != PHASE_SWEEP |-> seq_sweep_start);

  a_trace_start_legal :
  assert property (seq_trace_pass_start |-> seq_regs_phase == PHASE_TRACE && $past(
      seq_regs_phase == PHASE_SWEEP && sweep_seq_done
  ));

  a_trace_started :
  assert property (seq_regs_phase == PHASE_TRACE && $past(
      seq_regs_phase
  ) != PHASE_TRACE |-> seq_trace_pass_start);

  // One flag clear cycle follows the pass, still shown as the trace phase
  a_trace_ends :
  assert property ((trace_running_q || seq_trace_pass_start) && trace_seq_pass_done
      |=> seq_regs_phase == PHASE_TRACE && !step_done ##1 step_done);

  // The bank of P is cleared in the cycle before step_done rises, and the
  // bank of N is left alone while the step runs
  a_bank_cleared_before_done :
  assert property ($rose(
      step_done
  ) |-> $past(
      seq_tap_clear
  ) == (2'b01 << $past(
      seq_tap_read_bank
  )));

  a_bank_of_n_kept :
  assert property (seq_regs_stepping |-> !seq_tap_clear[seq_tap_step[0]]);

  a_disabled_answered :
  assert property (take && !regs_seq_enable |-> ##[1:DISABLED_LATENCY_MAX] $rose(step_done));

  // ==========================================================================
  // Step number
  // ==========================================================================
  logic incremented_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) incremented_q <= 1'b0;
    else if (take) incremented_q <= 1'b0;
    else if ($rose(step_done)) incremented_q <= 1'b1;
  end

  a_step_views :
  assert property (seq_tap_step == seq_regs_step && seq_tap_read_bank == !seq_tap_step[0]);

  a_step_increment :
  assert property ($rose(step_done) |-> seq_tap_step == $past(seq_tap_step) + STEP_W'(1));

  a_step_once :
  assert property ($rose(step_done) |-> !incremented_q);

  a_step_each :
  assert property ($fell(seq_regs_stepping) |-> incremented_q);

  a_step_write :
  assert property (regs_seq_step_wr |=> seq_tap_step == $past(
      regs_seq_step_wdata
  ) && seq_tap_clear == 2'b11);

  a_step_stable :
  assert property (!after_reset_q && !$rose(
      step_done
  ) && !$past(
      regs_seq_step_wr
  ) |-> $stable(
      seq_tap_step
  ));

  // ==========================================================================
  // CLEAR
  // ==========================================================================
  logic sweep_cleared_q;
  logic trace_cleared_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cleared_q <= 1'b0;
      trace_cleared_q <= 1'b0;
    end else if (seq_sweep_clear_start) begin
      sweep_cleared_q <= sweep_seq_clear_done;
      trace_cleared_q <= trace_seq_clear_done;
    end else begin
      if (sweep_seq_clear_done) sweep_cleared_q <= 1'b1;
      if (trace_seq_clear_done) trace_cleared_q <= 1'b1;
    end
  end

  a_clear_taken :
  assert property (regs_seq_clear |=> seq_regs_clearing && seq_sweep_clear_start
      && seq_trace_clear_start && seq_tap_clear == 2'b11);

  a_clear_starts_legal :
  assert property (seq_sweep_clear_start || seq_trace_clear_start |-> $past(
      regs_seq_clear
  ) && seq_sweep_clear_start && seq_trace_clear_start);

  a_clear_waits :
  assert property ($fell(
      seq_regs_clearing
  ) |-> $past(
      (sweep_cleared_q || sweep_seq_clear_done) && (trace_cleared_q || trace_seq_clear_done)
  ));

  a_not_both :
  assert property (!(seq_regs_stepping && seq_regs_clearing));

  // ==========================================================================
  // Step length
  // ==========================================================================
  logic [CYCLES_W-1:0] now_q;
  logic [CYCLES_W-1:0] taken_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q      <= '0;
      taken_at_q <= '0;
    end else begin
      now_q <= now_q + CYCLES_W'(1);
      if (take) taken_at_q <= now_q;
    end
  end

  a_cycles_valid :
  assert property (seq_regs_step_cycles_valid == seq_regs_step_done);

  a_cycles_value :
  assert property (seq_regs_step_cycles_valid |-> seq_regs_step_cycles == now_q - taken_at_q);

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_disabled_step :
  cover property (take && !regs_seq_enable);

  c_enabled_step_done :
  cover property (phase_q == PHASE_TRACE && seq_regs_phase == PHASE_DONE);

  c_drain_two_cycles :
  cover property (seq_regs_phase == PHASE_DRAIN && phase_q == PHASE_DRAIN && enabled_q);

  c_sweep_done_at_start :
  cover property (seq_sweep_start && sweep_seq_done);

  c_early_drop :
  cover property (step_done && early_drop_q);

  c_rise_while_done :
  cover property ($rose(step_req) && step_done);

  c_request_held_by_apb :
  cover property (quiet && step_req && !step_done && regs_seq_hold);

  c_request_waits_for_clear :
  cover property (seq_regs_clearing && step_req);

  c_request_after_done_falls :
  cover property ($fell(step_done) && take);

  c_step_write :
  cover property (regs_seq_step_wr);

  c_clear_done_together :
  cover property (seq_regs_clearing && sweep_seq_clear_done && trace_seq_clear_done);

endmodule
// verilator lint_on SYNCASYNCNET
