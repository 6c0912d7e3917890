// ============================================================================
// pb_mesh_input_chk.sv : assertions for pb_mesh_input
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_input_chk
  import pb_mesh_pkg::*;
#(
    parameter  pb_mesh_port_e                 PORT    = PORT_LOCAL,
    parameter  int unsigned                   DEPTH   = LOCAL_DEPTH,
    parameter  logic          [NUM_PORTS-1:0] SUBTREE = '1,
    localparam int unsigned                   EntryW  = NUM_PORTS + FLIT_W,
    localparam int unsigned                   CountW  = $clog2(DEPTH + 2) + 1
) (
    input logic clk,
    input logic rst_n,

    // Ports, some read by one side only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 switch_input_edge,
    input logic                 link_rx_valid,
    input logic                 inject_input_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 link_rx_credit,
    input logic                 input_inject_ready,
    input logic                 input_switch_valid,
    input logic [NUM_PORTS-1:0] input_switch_req,
    input logic [NUM_PORTS-1:0] switch_input_gnt,
    input logic                 barrier_input_release,
    input logic                 input_barrier_seen,
    input logic                 regs_ctrl_flush,
    input logic                 input_regs_err_route,
    input logic                 input_regs_err_barrier_step,
    input logic                 input_regs_drop,
    input logic                 input_idle,

    // Internal
    input logic              side_active,
    input logic              write_valid,
    input logic              rx_valid_q,
    input logic              route_error,
    input logic [ DEPTH-1:0] filled_q,
    input logic [EntryW-1:0] entry_q        [DEPTH],
    input logic              head_valid,
    input logic              head_event,
    input logic              marker_take,
    input logic              head_step_match,
    input logic              pop,
    input logic              step_error,
    input logic              drop,
    input logic              hold_q
);

  localparam bit IsLocal = PORT == PORT_LOCAL;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [   CountW-1:0]             occupancy;
  logic [NUM_PORTS-1:0]             head_rest;
  logic [    DEPTH-1:0][EntryW-1:0] entries;

  // Packed copy of the buffer, for $past
  for (genvar i = 0; i < DEPTH; i++) begin : g_entries
    assign entries[i] = entry_q[i];
  end

  assign occupancy = CountW'($countones(filled_q));
  assign head_rest = input_switch_req & ~switch_input_gnt;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // A write into a full buffer breaks the credit loop on a link input and
  // the ready flop on the local input.
  a_no_write_when_full :
  assert property (write_valid |-> !filled_q[DEPTH-1]);

  a_filled_contiguous :
  assert property ((filled_q & (filled_q + 1'b1)) == '0);

  a_head_valid :
  assert property (head_valid == (filled_q[0] && side_active));

  a_pop_needs_head :
  assert property (pop |-> head_valid);

  a_occupancy_step :
  assert property (rst_n && side_active |=> occupancy == $past(
      occupancy
  ) + CountW'($past(
      write_valid
  )) - CountW'($past(
      pop
  )));

  a_idle :
  assert property (input_idle == (filled_q == '0 && !rx_valid_q));

  // Entries below the head move down by one on a pop and stay put otherwise
  for (genvar i = 1; i < DEPTH; i++) begin : g_entry
    if (i + 1 < DEPTH) begin : g_shift
      a_entry_shift :
      assert property (rst_n && side_active && pop && filled_q[i+1] |=> filled_q[i] && entries[i] == $past(
          entries[i+1]
      ));
    end

    a_entry_keep :
    assert property (rst_n && side_active && !pop && filled_q[i] |=> filled_q[i] && $stable(
        entries[i]
    ));
  end

  // ==========================================================================
  // Grant and head
  // ==========================================================================
  a_valid_head :
  assert property (input_switch_valid |-> head_valid && head_event && input_switch_req != '0
                   && !hold_q && !regs_ctrl_flush);

  a_grant_needs_valid :
  assert property (switch_input_gnt != '0 |-> input_switch_valid);

  a_grant_pending_only :
  assert property ((switch_input_gnt & ~input_switch_req) == '0);

  a_req_in_subtree :
  assert property (head_valid |-> (input_switch_req & ~SUBTREE) == '0);

  a_pop_on_last_copy :
  assert property (pop && head_event && input_switch_req != '0 && !regs_ctrl_flush
                   |-> switch_input_gnt != '0 && head_rest == '0);

  a_last_copy_pops :
  assert property (input_switch_valid && switch_input_gnt != '0 && head_rest == '0 |-> pop);

  // A sender that goes dead clears the buffer one cycle later, so the head is
  // checked as filled rather than valid
  a_partial_grant :
  assert property (rst_n && side_active && input_switch_valid && switch_input_gnt != '0 && !pop
                   |=> filled_q[0] && input_switch_req == $past(
      head_rest
  ) && entries[0][FLIT_W-1:0] == $past(
      entries[0][FLIT_W-1:0]
  ));

  a_head_stable :
  assert property (rst_n && side_active && head_valid && !pop && switch_input_gnt == '0
                   |=> filled_q[0] && $stable(
      entries[0]
  ));

  a_empty_request_drops :
  assert property (head_valid && head_event && input_switch_req == '0 && !hold_q |-> pop && drop);

  // ==========================================================================
  // Marker hold
  // ==========================================================================
  a_hold_is_seen :
  assert property (input_barrier_seen == hold_q);

  a_no_grant_holding :
  assert property (hold_q |-> switch_input_gnt == '0);

  a_holding_keeps_head :
  assert property (hold_q && !regs_ctrl_flush |-> !pop);

  a_hold_sets_on_marker :
  assert property (rst_n && !hold_q ##1 hold_q |-> $past(marker_take && head_step_match));

  a_hold_clears :
  assert property (rst_n && hold_q && (barrier_input_release || regs_ctrl_flush) |=> !hold_q);

  a_marker_pops :
  assert property (head_valid && !head_event && !hold_q |-> pop);

  a_wrong_step_marker :
  assert property (step_error == (marker_take && !head_step_match));

  // ==========================================================================
  // Flush and drops
  // ==========================================================================
  a_flush_pops :
  assert property (regs_ctrl_flush && head_valid |-> pop && drop);

  a_flush_silent :
  assert property (regs_ctrl_flush |-> switch_input_gnt == '0);

  a_drop_needs_pop :
  assert property (drop |-> pop);

  a_route_error_on_write :
  assert property (route_error |-> write_valid);

  // ==========================================================================
  // Counter pulses
  // ==========================================================================
  a_pulses_registered :
  assert property (rst_n |=> input_regs_err_route == $past(
      route_error
  ) && input_regs_err_barrier_step == $past(
      step_error
  ) && input_regs_drop == $past(
      drop
  ));

  // ==========================================================================
  // Sides
  // ==========================================================================
  if (IsLocal) begin : g_local
    a_no_credit :
    assert property (!link_rx_credit);

    a_no_route_error :
    assert property (!route_error);

    a_write_on_handshake :
    assert property (write_valid == (inject_input_valid && input_inject_ready));

    a_ready_needs_room :
    assert property (input_inject_ready |-> !filled_q[DEPTH-1]);

    a_ready_when_room :
    assert property ($past(rst_n) && !filled_q[DEPTH-1] |-> input_inject_ready);

  end else begin : g_link
    a_no_ready :
    assert property (!input_inject_ready);

    // One credit for every entry freed, one cycle after the pop
    a_credit_after_pop :
    assert property (rst_n |=> link_rx_credit == $past(pop));

    // Entries, the input register and unreturned credits never exceed the
    // sender's credits.
    a_credit_invariant :
    assert property (occupancy + CountW'(rx_valid_q) + CountW'(link_rx_credit) <= CountW'(
        LINK_DEPTH));

    a_register_from_link :
    assert property (rst_n |=> rx_valid_q == $past(link_rx_valid && side_active));

    a_not_live_clears :
    assert property (rst_n && !side_active |=> filled_q == '0 && !rx_valid_q && !link_rx_credit);

    a_edge_ignored :
    assert property (switch_input_edge |-> !side_active);
  end

endmodule
