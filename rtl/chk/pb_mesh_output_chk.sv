// ============================================================================
// pb_mesh_output_chk.sv : assertions for pb_mesh_output
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_output_chk
  import pb_mesh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input logic          switch_output_edge,
    input logic          switch_output_valid,
    input pb_mesh_flit_t switch_output_flit,
    input logic          output_switch_ready,
    input logic          link_tx_valid,
    input pb_mesh_flit_t link_tx_flit,
    input logic          link_live_out,
    input logic          regs_ctrl_flush,
    input logic          output_regs_flit,
    input logic          output_regs_marker,
    input logic          output_regs_live,
    input logic          output_idle,

    // Internal
    input logic                live_q,
    input logic                credit_q,
    input logic [CREDIT_W-1:0] credit_count_q,
    input logic                send
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned CountW = CREDIT_W + 1;

  logic [CountW-1:0] credit_total;

  assign credit_total = CountW'(credit_count_q) + CountW'(link_tx_valid);

  // ==========================================================================
  // Credit counter
  // ==========================================================================
  a_counter_range :
  assert property (credit_count_q <= CREDIT_W'(LINK_DEPTH));

  a_counter_step :
  assert property (rst_n && live_q && !switch_output_edge |=> credit_count_q == $past(
      credit_count_q
  ) - CREDIT_W'($past(
      send
  )) + CREDIT_W'($past(
      credit_q
  )));

  a_counter_held :
  assert property (rst_n && (!live_q || switch_output_edge) |=> credit_count_q == CREDIT_W'(
      LINK_DEPTH));

  // A credit with the counter full means the receiver returned one too many
  a_no_credit_overflow :
  assert property (live_q && !switch_output_edge && credit_q && !send |-> credit_count_q < CREDIT_W'(
      LINK_DEPTH));

  // The flit in the output register still holds the credit it took
  a_in_flight :
  assert property (live_q |-> credit_total <= CountW'(LINK_DEPTH));

  // ==========================================================================
  // Handshake
  // ==========================================================================
  // Ready comes from one flop. It follows the counter and the live level
  // exactly, and FLUSH one cycle late.
  a_ready :
  assert property (rst_n |=> output_switch_ready == (credit_count_q != '0 && live_q
                                                     && !switch_output_edge && $past(
      link_live_out && !regs_ctrl_flush
  )));

  a_send_needs_ready :
  assert property (switch_output_valid |-> output_switch_ready);

  a_send :
  assert property (send == (switch_output_valid && !regs_ctrl_flush));

  a_register_valid :
  assert property (rst_n |=> link_tx_valid == ($past(send) && live_q));

  a_register_flit :
  assert property (rst_n && send |=> link_tx_flit == $past(switch_output_flit));

  a_edge_silent :
  assert property (switch_output_edge |-> !output_switch_ready && !switch_output_valid);

  // A marker granted in the first cycle of FLUSH is dropped
  a_flush_silent :
  assert property (rst_n && regs_ctrl_flush |=> !link_tx_valid && !output_switch_ready);

  a_silent_to_dead_receiver :
  assert property (!live_q |-> !link_tx_valid && !output_regs_flit && !output_regs_marker);

  // ==========================================================================
  // Live and status
  // ==========================================================================
  a_live_out :
  assert property (rst_n |=> link_live_out);

  a_live_reg :
  assert property (output_regs_live == live_q);

  a_counts :
  assert property ((output_regs_flit || output_regs_marker) == link_tx_valid
                   && !(output_regs_flit && output_regs_marker));

  a_marker_kind :
  assert property (output_regs_marker |-> link_tx_flit.kind == FLIT_MARKER);

  a_idle :
  assert property (output_idle == (!link_tx_valid && (credit_count_q == CREDIT_W'(LINK_DEPTH)
                                                      || !live_q || switch_output_edge)));

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The credit proof, as run in simulation. Its counter range is
  // a_counter_range and the sender's share of the link credits is a_in_flight.
  a_send_has_credit :
  assert property (send |-> credit_count_q != '0);

endmodule
