// ============================================================================
// pb_mesh_input_chk.sv : assertions for pb_mesh_input
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_input_chk
  import pb_mesh_pkg::*;
#(
    parameter  pb_mesh_port_e                 PORT        = PORT_LOCAL,
    parameter  int unsigned                   DEPTH       = LOCAL_DEPTH,
    parameter  logic          [NUM_PORTS-1:0] SUBTREE     = '1,
    localparam int unsigned                   StoreDepth  = DEPTH - 1,
    localparam int unsigned                   StorePtrW   = StoreDepth > 1 ? $clog2(StoreDepth) : 1,
    localparam int unsigned                   StoreCountW = $clog2(StoreDepth + 1),
    localparam int unsigned                   EntryW      = NUM_PORTS + FLIT_W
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
    input logic [   FLIT_W-1:0] input_switch_flit,
    input logic [NUM_PORTS-1:0] switch_input_gnt,
    input logic                 barrier_input_release,
    input logic                 input_barrier_seen,
    input logic                 input_barrier_take,
    input logic                 regs_ctrl_flush,
    input logic                 input_regs_err_route,
    input logic                 input_regs_err_barrier_step,
    input logic                 input_regs_drop,
    input logic                 input_idle,

    // Internal
    input logic                   side_active,
    input logic                   write_valid,
    input logic [     FLIT_W-1:0] write_flit,
    input logic [     EntryW-1:0] write_entry,
    input logic                   rx_valid_q,
    input logic                   route_error,
    input logic                   head_filled_q,
    input logic                   head_valid,
    input logic                   head_event,
    input logic                   marker_take,
    input logic                   head_step_match,
    input logic                   pop,
    input logic                   step_error,
    input logic                   drop,
    input logic                   hold_q,
    input logic [     EntryW-1:0] store_q          [StoreDepth],
    input logic [  StorePtrW-1:0] store_read_ptr_q,
    input logic [  StorePtrW-1:0] store_write_ptr_q,
    input logic [StoreCountW-1:0] store_count_q
);

  localparam bit IsLocal = PORT == PORT_LOCAL;
  localparam int unsigned CountW = $clog2(DEPTH + 2) + 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Each check reads some fields only
  /* verilator lint_off UNUSEDSIGNAL */
  pb_mesh_flit_t                              head_flit;
  pb_mesh_flit_t                              written_flit;
  pb_mesh_flit_t                              raw_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [    CountW-1:0]             occupancy;
  logic          [ NUM_PORTS-1:0]             head_rest;
  logic          [    EntryW-1:0]             head_entry;
  logic          [    EntryW-1:0]             store_head;
  logic          [StoreDepth-1:0][EntryW-1:0] entries;
  logic          [    CountW-1:0]             pointer_gap;

  // Packed copy of the store, for $past
  for (genvar i = 0; i < StoreDepth; i++) begin : g_entries
    assign entries[i] = store_q[i];
  end

  assign head_flit = pb_mesh_flit_t'(input_switch_flit);
  assign written_flit = pb_mesh_flit_t'(write_entry[FLIT_W-1:0]);
  assign raw_flit = pb_mesh_flit_t'(write_flit);
  assign head_entry = {input_switch_req, input_switch_flit};
  assign store_head = entries[store_read_ptr_q];
  assign occupancy = CountW'(head_filled_q) + CountW'(store_count_q);
  assign head_rest = input_switch_req & ~switch_input_gnt;
  assign pointer_gap  = (CountW'(store_write_ptr_q) + CountW'(StoreDepth) - CountW'(store_read_ptr_q))
                      % CountW'(StoreDepth);

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // A write into a full buffer breaks the credit loop on a link input and
  // the ready flop on the local input.
  a_no_write_when_full :
  assert property (write_valid |-> occupancy < CountW'(DEPTH));

  a_store_behind_head :
  assert property (store_count_q != '0 |-> head_filled_q);

  a_occupancy_range :
  assert property (occupancy <= CountW'(DEPTH));

  a_pointers_in_range :
  assert property (store_read_ptr_q < StorePtrW'(StoreDepth)
                   && store_write_ptr_q < StorePtrW'(StoreDepth));

  a_pointer_gap :
  assert property (store_count_q != StoreCountW'(StoreDepth) |-> pointer_gap == CountW'(
      store_count_q
  ));

  a_head_valid :
  assert property (head_valid == (head_filled_q && side_active));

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
  assert property (input_idle == (occupancy == '0 && !rx_valid_q));

  // The head refills from the oldest store entry, or from the write when the
  // store is empty
  a_head_from_store :
  assert property (rst_n && side_active && pop && store_count_q != '0 |=> head_filled_q
                   && head_entry == $past(
      store_head
  ));

  a_head_from_write :
  assert property (rst_n && side_active && (pop || !head_filled_q) && store_count_q == '0
                   && write_valid |=> head_filled_q && head_entry == $past(
      write_entry
  ));

  // Only the entry at the write pointer is written
  for (genvar i = 0; i < StoreDepth; i++) begin : g_entry
    a_entry_keep :
    assert property (rst_n && !(write_valid && store_write_ptr_q == StorePtrW'(i)) |=> $stable(
        entries[i]
    ));
  end

  // ==========================================================================
  // Split
  // ==========================================================================
  a_marker_fields_cleared :
  assert property (write_valid && raw_flit.kind == FLIT_MARKER |-> written_flit.axon == '0
                   && written_flit.mask == '0 && write_entry[FLIT_W+:NUM_PORTS] == '0);

  a_mask_cut :
  assert property (write_valid |-> (written_flit.mask & ~raw_flit.mask) == '0);

  a_route_event_only :
  assert property (route_error |-> write_valid && raw_flit.kind == FLIT_EVENT
                   && written_flit.mask != raw_flit.mask);

  a_route_unflagged_cut :
  assert property (write_valid && raw_flit.kind == FLIT_EVENT && !route_error
                   |-> written_flit.mask == raw_flit.mask);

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

  a_partial_grant :
  assert property (rst_n && side_active && input_switch_valid && switch_input_gnt != '0 && !pop
                   |=> head_filled_q && input_switch_req == $past(
      head_rest
  ) && input_switch_flit == $past(
      input_switch_flit
  ));

  a_head_stable :
  assert property (rst_n && side_active && head_valid && !pop && switch_input_gnt == '0
                   |=> head_filled_q && $stable(
      head_entry
  ));

  a_empty_request_drops :
  assert property (head_valid && head_event && input_switch_req == '0 && !hold_q |-> pop && drop);

  a_marker_clean_at_head :
  assert property (head_valid && !head_event |-> head_flit.axon == '0 && head_flit.mask == '0);

  // ==========================================================================
  // Marker hold
  // ==========================================================================
  a_hold_is_seen :
  assert property (input_barrier_seen == hold_q);

  a_take_is_hold_set :
  assert property (input_barrier_take == (marker_take && head_step_match));

  a_take_sets_hold :
  assert property (rst_n && input_barrier_take && !barrier_input_release && !regs_ctrl_flush
                   |=> hold_q);

  a_no_grant_holding :
  assert property (hold_q |-> switch_input_gnt == '0);

  a_holding_keeps_head :
  assert property (hold_q && !regs_ctrl_flush |-> !pop);

  a_take_not_holding :
  assert property (input_barrier_take |-> !input_barrier_seen);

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
    assert property (input_inject_ready |-> occupancy < CountW'(DEPTH));

    a_ready_when_room :
    assert property ($past(rst_n) && occupancy < CountW'(DEPTH) |-> input_inject_ready);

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
    assert property (rst_n && !side_active |=> occupancy == '0 && !rx_valid_q && !link_rx_credit);

    a_edge_ignored :
    assert property (switch_input_edge |-> !side_active);
  end

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The credit and hold proofs, as run in simulation. No overflow is
  // a_no_write_when_full and a_occupancy_range, and the receiver's share of
  // the link credits is a_credit_invariant. A holding input offers nothing
  // by a_valid_head and a_no_grant_holding, keeps its head by
  // a_holding_keeps_head and a_head_stable, and its store entries by
  // a_entry_keep. Its read pointer and occupancy are checked below.
  a_hold_keeps_store :
  assert property (rst_n && side_active && hold_q && !regs_ctrl_flush |=> store_read_ptr_q == $past(
      store_read_ptr_q
  ) && occupancy == $past(
      occupancy
  ) + CountW'($past(
      write_valid
  )));

endmodule
