// ============================================================================
// pb_mesh_barrier_chk.sv : assertions for the step handshake and barrier
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_barrier_chk
  import pb_mesh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic step_req,
    input logic step_done,

    input logic                 regs_ctrl_run,
    input logic                 regs_ctrl_tile_en,
    input logic                 regs_ctrl_flush,
    input logic                 regs_barrier_stop_en,
    input logic [   STEP_W-1:0] regs_barrier_stop_step,
    input logic                 regs_barrier_step_write,
    input logic [   STEP_W-1:0] regs_barrier_step_wdata,
    input logic                 barrier_regs_busy,
    input logic [   STEP_W-1:0] barrier_step,
    input logic                 barrier_regs_armed,
    input logic                 barrier_regs_step_req,
    input logic                 barrier_regs_step_done,
    input logic                 barrier_regs_step_tile_en,
    input logic [NUM_PORTS-1:0] barrier_regs_sent,
    input logic                 barrier_regs_err_step_protocol,
    input logic                 barrier_regs_complete,
    input logic [COUNTER_W-1:0] barrier_regs_cycles,

    input logic barrier_inject_open,
    input logic barrier_inject_marker_req,
    input logic inject_barrier_marker_pending,

    input logic [NUM_PORTS-1:0] input_barrier_seen,
    input logic [NUM_PORTS-1:0] input_barrier_take,
    input logic [NUM_LINKS-1:0] switch_edge,
    input logic [NUM_PORTS-1:0] barrier_switch_marker_req,
    input logic [NUM_PORTS-1:0] switch_barrier_marker_sent,
    input logic                 eject_barrier_marker,
    input logic [   STEP_W-1:0] eject_barrier_marker_step,
    input logic                 barrier_input_release,

    input logic step_start
);

  // Inputs that feed each output, one bit per input in port order
  localparam logic [NUM_PORTS-1:0][NUM_PORTS-1:0] Feeders = {
    5'b11111, 5'b10010, 5'b11011, 5'b11000, 5'b11110
  };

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

  a_reset_state :
  assert property (after_reset_q |-> !step_req && barrier_regs_armed && barrier_step == '0
      && !barrier_regs_busy && barrier_switch_marker_req == '0);

  // ==========================================================================
  // Four-phase handshake
  // ==========================================================================
  a_req_rises_after_done_low :
  assert property ($rose(step_req) |-> $past(!barrier_regs_step_done));

  a_req_holds_until_done :
  assert property (step_req && !barrier_regs_step_done |=> step_req);

  a_req_falls_on_done :
  assert property (step_req && barrier_regs_step_done |=> !step_req);

  a_busy_until_done_low :
  assert property (step_req || (barrier_regs_busy && barrier_regs_step_done) |=> barrier_regs_busy);

  a_idle_after_done_low :
  assert property (barrier_regs_busy && !step_req && !barrier_regs_step_done |=> !barrier_regs_busy);

  a_busy_has_request :
  assert property ($rose(barrier_regs_busy) |-> $rose(step_req));

  a_step_req_copy :
  assert property (barrier_regs_step_req == step_req);

  a_done_registered :
  assert property (!after_reset_q |-> barrier_regs_step_done == $past(step_done));

  a_protocol_flagged :
  assert property ($rose(
      barrier_regs_step_done
  ) && !barrier_regs_busy |=> barrier_regs_err_step_protocol);

  a_protocol_cause :
  assert property (barrier_regs_err_step_protocol |-> $past(
      $rose(barrier_regs_step_done) && !barrier_regs_busy
  ));

  // ==========================================================================
  // Step start and ARMED
  // ==========================================================================
  logic barrier_open_q;

  // From the marker request to the completion or a STEP write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) barrier_open_q <= 1'b0;
    else if (barrier_regs_complete || regs_barrier_step_write) barrier_open_q <= 1'b0;
    else if (barrier_inject_marker_req) barrier_open_q <= 1'b1;
  end

  a_start_allowed :
  assert property (step_start |-> barrier_regs_armed && regs_ctrl_run && !barrier_regs_busy
      && !barrier_regs_step_done
      && !(regs_barrier_stop_en && barrier_step == regs_barrier_stop_step));

  a_req_rises_armed :
  assert property ($rose(
      step_req
  ) |-> $past(
      barrier_regs_armed && step_start
  ) && !barrier_regs_armed);

  a_no_step_in_barrier :
  assert property ($rose(step_req) |-> !$past(barrier_open_q));

  a_tile_en_sampled :
  assert property (step_start |=> barrier_regs_step_tile_en == $past(regs_ctrl_tile_en));

  a_armed_rises :
  assert property ($rose(
      barrier_regs_armed
  ) |-> $past(
      barrier_regs_complete || regs_barrier_step_write
  ));

  a_armed_falls :
  assert property ($fell(barrier_regs_armed) |-> $past(step_start));

  // ==========================================================================
  // Marker request
  // ==========================================================================
  logic marker_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_owed_q <= 1'b0;
    else if (barrier_inject_marker_req) marker_owed_q <= 1'b0;
    else if (step_start) marker_owed_q <= 1'b1;
  end

  a_marker_once_per_step :
  assert property (barrier_inject_marker_req |-> marker_owed_q || step_start);

  a_no_start_with_marker_owed :
  assert property (step_start |-> !marker_owed_q);

  a_marker_at_start_without_tile :
  assert property (step_start && !regs_ctrl_tile_en |-> barrier_inject_marker_req);

  a_marker_on_done :
  assert property (step_req && barrier_regs_step_done |-> barrier_inject_marker_req);

  a_marker_not_pending :
  assert property (barrier_inject_marker_req |-> !inject_barrier_marker_pending);

  a_open_window :
  assert property (barrier_inject_open == (step_req && !barrier_regs_step_done));

  a_closed_at_marker :
  assert property (barrier_inject_marker_req |-> !barrier_inject_open);

  // ==========================================================================
  // Step number
  // ==========================================================================
  a_step_change_cause :
  assert property (barrier_step != $past(
      barrier_step
  ) |-> $past(
      barrier_regs_complete || regs_barrier_step_write
  ));

  a_step_write :
  assert property (regs_barrier_step_write |=> barrier_step == $past(
      regs_barrier_step_wdata
  ) && barrier_regs_armed);

  a_step_increment :
  assert property (barrier_regs_complete && !regs_barrier_step_write |=> barrier_step == $past(
      barrier_step
  ) + STEP_W'(1) && barrier_regs_armed);

  // ==========================================================================
  // Per-output requests and sent flags
  // ==========================================================================
  logic [NUM_PORTS-1:0] held;
  logic [NUM_PORTS-1:0] seen;
  logic [NUM_PORTS-1:0] edge_sent;
  logic [NUM_PORTS-1:0] sent_once_q;
  logic                 flags_clear;

  assign held        = input_barrier_seen | {1'b0, switch_edge};
  assign seen        = held | input_barrier_take;
  assign edge_sent   = {1'b0, switch_edge};
  assign flags_clear = barrier_regs_complete || regs_barrier_step_write || regs_ctrl_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sent_once_q <= '0;
    else if (barrier_input_release || regs_ctrl_flush) sent_once_q <= '0;
    else sent_once_q <= sent_once_q | switch_barrier_marker_sent;
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    a_request_after_feeders :
    assert property (barrier_switch_marker_req[o] |-> $past(&(seen | ~Feeders[o])));

    // The request rises with the last hold, so every feeder holds while it is up
    a_request_feeders_held :
    assert property (barrier_switch_marker_req[o] |-> &(held | ~Feeders[o]));

    a_request_in_one_cycle :
    assert property (&(seen | ~Feeders[o]) && !barrier_regs_sent[o] && !sent_once_q[o]
        && !switch_barrier_marker_sent[o] && !flags_clear |=> barrier_switch_marker_req[o]);

    a_no_request_when_sent :
    assert property (barrier_switch_marker_req[o] |-> !barrier_regs_sent[o] && !sent_once_q[o]);

    a_request_drops :
    assert property (switch_barrier_marker_sent[o] |=> !barrier_switch_marker_req[o]);

    a_sent_on_request :
    assert property (switch_barrier_marker_sent[o] |-> barrier_switch_marker_req[o]);
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    a_no_request_on_edge :
    assert property (switch_edge[l] |-> !barrier_switch_marker_req[l]);

    a_link_sent_flag :
    assert property (!switch_edge[l] |-> barrier_regs_sent[l] == sent_once_q[l]);
  end

  // The ejection pulse comes from a flop behind the ejection queue, so the
  // switch has sent the marker at least two cycles earlier
  a_local_sent_after_issue :
  assert property ($rose(
      barrier_regs_sent[PORT_LOCAL]
  ) |-> $past(
      eject_barrier_marker && eject_barrier_marker_step == barrier_step && sent_once_q[PORT_LOCAL]
  ));

  // A marker of another step, left behind by a STEP write, is ignored
  a_stale_marker_ignored :
  assert property (eject_barrier_marker && eject_barrier_marker_step != barrier_step
      && !barrier_regs_sent[PORT_LOCAL] |=> !barrier_regs_sent[PORT_LOCAL]);

  // ==========================================================================
  // Completion
  // ==========================================================================
  a_complete_all_sent :
  assert property (barrier_regs_complete == (&barrier_regs_sent));

  a_release_on_complete :
  assert property (barrier_input_release == (barrier_regs_complete || regs_barrier_step_write));

  a_flags_clear :
  assert property (flags_clear |=> barrier_regs_sent == edge_sent && barrier_switch_marker_req == '0);

  a_flush_keeps_step :
  assert property (regs_ctrl_flush && !regs_barrier_step_write && !barrier_regs_complete
      |=> $stable(
      barrier_step
  ) && ($stable(
      barrier_regs_armed
  ) || $past(
      step_start
  )));

  // ==========================================================================
  // Barrier length
  // ==========================================================================
  logic                 length_run_q;
  logic [COUNTER_W-1:0] length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_run_q <= 1'b0;
      length_q     <= '0;
    end else if (barrier_inject_marker_req) begin
      length_run_q <= 1'b1;
      length_q     <= COUNTER_W'(1);
    end else if (barrier_regs_complete || regs_barrier_step_write) begin
      length_run_q <= 1'b0;
    end else if (length_run_q && length_q != '1) begin
      length_q <= length_q + COUNTER_W'(1);
    end
  end

  a_length_on_complete :
  assert property (barrier_regs_complete && length_run_q && !barrier_inject_marker_req
      |=> barrier_regs_cycles == $past(
      length_q
  ));

  a_length_held :
  assert property (!barrier_regs_complete |=> $stable(barrier_regs_cycles));

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The barrier proof, as run in simulation. Every link output has sent the
  // marker or is an edge by a_complete_all_sent and a_link_sent_flag, and the
  // local output has sent it by a_local_sent_after_issue.
  logic consumed_q;

  // Marker(S) consumed at ejection since the flags last cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) consumed_q <= 1'b0;
    else if (barrier_input_release || regs_ctrl_flush) consumed_q <= 1'b0;
    else if (eject_barrier_marker && eject_barrier_marker_step == barrier_step) consumed_q <= 1'b1;
  end

  a_complete_after_ejection :
  assert property (barrier_regs_complete |-> consumed_q);

endmodule
// verilator lint_on SYNCASYNCNET
