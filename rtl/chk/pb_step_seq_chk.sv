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

    input logic regs_seq_enable,
    input logic regs_seq_ring_clear,
    input logic regs_seq_step_wr,
    input logic regs_seq_profile_pending,
    input logic seq_regs_phase_busy,
    input logic seq_regs_stepping,
    input logic seq_regs_sweep_busy,
    input logic seq_regs_ring_clear_err,
    input logic seq_regs_step_wr_err,
    input logic seq_regs_step_req_err,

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
  a_step_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_step_wr && seq_regs_stepping |=> seq_regs_step_wr_err);

  a_step_write_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_step_wr && !seq_regs_stepping |-> seq_step_change ##1 !seq_regs_step_wr_err);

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

endmodule
// verilator lint_on SYNCASYNCNET
