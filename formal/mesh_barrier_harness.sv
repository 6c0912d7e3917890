// ============================================================================
// mesh_barrier_harness.sv : marker barrier completion proof
// ============================================================================

module mesh_barrier_harness
  import pb_mesh_pkg::*;
(
    input logic clk,

    // Tile and registers
    input logic              step_done,
    input logic              regs_ctrl_run,
    input logic              regs_ctrl_tile_en,
    input logic              regs_ctrl_flush,
    input logic              regs_barrier_stop_en,
    input logic [STEP_W-1:0] regs_barrier_stop_step,
    input logic              regs_barrier_step_write,
    input logic [STEP_W-1:0] regs_barrier_step_wdata,

    // Injection, inputs, switch and ejection
    input logic                 inject_barrier_marker_pending,
    input logic [NUM_PORTS-1:0] input_barrier_seen,
    input logic [NUM_PORTS-1:0] input_barrier_take,
    input logic [NUM_LINKS-1:0] switch_edge,
    input logic [NUM_PORTS-1:0] switch_barrier_marker_sent,
    input logic                 eject_barrier_marker,
    input logic [   STEP_W-1:0] eject_barrier_marker_step
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                 step_req;
  logic                 barrier_regs_busy;
  logic [   STEP_W-1:0] barrier_step;
  logic                 barrier_regs_armed;
  logic                 barrier_regs_step_req;
  logic                 barrier_regs_step_done;
  logic                 barrier_regs_step_tile_en;
  logic [NUM_PORTS-1:0] barrier_regs_sent;
  logic                 barrier_regs_err_step_protocol;
  logic                 barrier_regs_complete;
  logic [COUNTER_W-1:0] barrier_regs_cycles;
  logic                 barrier_inject_open;
  logic                 barrier_inject_marker_req;
  logic [NUM_PORTS-1:0] barrier_switch_marker_req;
  logic                 barrier_input_release;

  pb_mesh_barrier u_barrier (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .step_req                      (step_req),
      .step_done                     (step_done),
      .regs_ctrl_run                 (regs_ctrl_run),
      .regs_ctrl_tile_en             (regs_ctrl_tile_en),
      .regs_ctrl_flush               (regs_ctrl_flush),
      .regs_barrier_stop_en          (regs_barrier_stop_en),
      .regs_barrier_stop_step        (regs_barrier_stop_step),
      .regs_barrier_step_write       (regs_barrier_step_write),
      .regs_barrier_step_wdata       (regs_barrier_step_wdata),
      .barrier_regs_busy             (barrier_regs_busy),
      .barrier_step                  (barrier_step),
      .barrier_regs_armed            (barrier_regs_armed),
      .barrier_regs_step_req         (barrier_regs_step_req),
      .barrier_regs_step_done        (barrier_regs_step_done),
      .barrier_regs_step_tile_en     (barrier_regs_step_tile_en),
      .barrier_regs_sent             (barrier_regs_sent),
      .barrier_regs_err_step_protocol(barrier_regs_err_step_protocol),
      .barrier_regs_complete         (barrier_regs_complete),
      .barrier_regs_cycles           (barrier_regs_cycles),
      .barrier_inject_open           (barrier_inject_open),
      .barrier_inject_marker_req     (barrier_inject_marker_req),
      .inject_barrier_marker_pending (inject_barrier_marker_pending),
      .input_barrier_seen            (input_barrier_seen),
      .input_barrier_take            (input_barrier_take),
      .switch_edge                   (switch_edge),
      .barrier_switch_marker_req     (barrier_switch_marker_req),
      .switch_barrier_marker_sent    (switch_barrier_marker_sent),
      .eject_barrier_marker          (eject_barrier_marker),
      .eject_barrier_marker_step     (eject_barrier_marker_step),
      .barrier_input_release         (barrier_input_release)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================
  logic       clear;
  logic       local_owed_q;
  logic [2:0] stale_count_q;
  logic       stale_taken;

  assign clear = barrier_regs_complete || regs_barrier_step_write || regs_ctrl_flush;

  // Ejection takes markers in the order the local output sent them, so a
  // marker sent before the last clear leaves ahead of the current one
  assign stale_taken = eject_barrier_marker && stale_count_q != '0;

  // Marker(S) of the current barrier sent on the local output and not yet
  // consumed. A STEP write turns it, or one sent in the cycle of the write,
  // into a stale marker that is still on its way. Flush rule: FLUSH empties
  // the ejection queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      local_owed_q  <= 1'b0;
      stale_count_q <= '0;
    end else if (regs_ctrl_flush) begin
      local_owed_q  <= 1'b0;
      stale_count_q <= '0;
    end else if (clear) begin
      local_owed_q <= 1'b0;
      stale_count_q <= stale_count_q - 3'(stale_taken)
                     + 3'(local_owed_q && !eject_barrier_marker)
                     + 3'(switch_barrier_marker_sent[PORT_LOCAL]);
    end else begin
      stale_count_q <= stale_count_q - 3'(stale_taken);
      if (switch_barrier_marker_sent[PORT_LOCAL]) local_owed_q <= 1'b1;
      else if (eject_barrier_marker && !stale_taken) local_owed_q <= 1'b0;
    end
  end

  always_comb begin
    // Marker wave rule: the switch sends a marker only on request
    assume ((switch_barrier_marker_sent & ~barrier_switch_marker_req) == '0);

    // Marker wave rule: ejection consumes only markers that the local output
    // sent, and the current one is marker(S)
    if (eject_barrier_marker) assume (stale_count_q != '0 || local_owed_q);
    if (eject_barrier_marker && !stale_taken) assume (eject_barrier_marker_step == barrier_step);

    // Ejection rule: a marker left on its way by a STEP write has no event
    // ahead of it, so it is consumed before the next step can send its own
    if (switch_barrier_marker_sent[PORT_LOCAL]) assume (stale_count_q == '0);
    if (regs_barrier_step_write) assume (stale_count_q == '0);
  end

  // Edges rule: the flags come from the straps, loaded once after reset
  logic edge_loaded_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) edge_loaded_q <= 1'b0;
    else edge_loaded_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (edge_loaded_q) assume (switch_edge == $past(switch_edge));
  end

  // ==========================================================================
  // Markers of the current barrier
  // ==========================================================================
  // Set by each output's sent pulse and by the ejection of marker(S), and
  // cleared with the unit's flags
  logic [NUM_PORTS-1:0] sent_q;
  logic                 consumed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q     <= '0;
      consumed_q <= 1'b0;
    end else if (clear) begin
      sent_q     <= '0;
      consumed_q <= 1'b0;
    end else begin
      sent_q <= sent_q | switch_barrier_marker_sent;
      consumed_q <= consumed_q || (eject_barrier_marker && !stale_taken);
    end
  end

  // ==========================================================================
  // Completion properties
  // ==========================================================================
  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    a_complete_link_sent :
    assert property (@(posedge clk) !rst_n || !barrier_regs_complete || switch_edge[l]
        || sent_q[l]);
  end

  a_complete_local_sent :
  assert property (@(posedge clk) !rst_n || !barrier_regs_complete || sent_q[PORT_LOCAL]);

  a_complete_local_consumed :
  assert property (@(posedge clk) !rst_n || !barrier_regs_complete || consumed_q);

  // Strengthening for the induction
  a_owed_after_send :
  assert property (@(posedge clk) !rst_n || !local_owed_q || (sent_q[PORT_LOCAL] && !consumed_q));

  a_stale_before_send :
  assert property (@(posedge clk) !rst_n || stale_count_q == '0
      || (!sent_q[PORT_LOCAL] && !local_owed_q && !consumed_q));

  a_consumed_after_send :
  assert property (@(posedge clk) !rst_n || !consumed_q || sent_q[PORT_LOCAL]);

  a_issued_matches :
  assert property (@(posedge clk) !rst_n || u_barrier.issued_q == sent_q);

  a_local_sent_matches :
  assert property (@(posedge clk) !rst_n || u_barrier.local_sent_q == consumed_q);

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_complete_corner :
  cover property (@(posedge clk) rst_n && barrier_regs_complete && $countones(switch_edge) == 2);

  c_complete_inner :
  cover property (@(posedge clk) rst_n && barrier_regs_complete && switch_edge == '0);

  c_stale_same_step :
  cover property (@(posedge clk) rst_n && stale_taken && eject_barrier_marker_step == barrier_step);

  c_complete_twice :
  cover property (@(posedge clk) rst_n && barrier_regs_complete && barrier_step == STEP_W'(1));

endmodule
