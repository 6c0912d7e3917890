// ============================================================================
// mesh_hold_harness.sv : mesh input barrier hold proof
// ============================================================================

module mesh_hold_harness
  import pb_mesh_pkg::*;
#(
    parameter pb_mesh_port_e PORT = PORT_WEST
) (
    input logic clk,

    // Resets of the router under proof and of its neighbour
    input logic router_reset,
    input logic sender_reset,

    // Neighbour on the link, or injection on the local input
    input logic          flit_valid,
    input pb_mesh_flit_t flit,

    // Switch, barrier and registers
    input logic [NUM_PORTS-1:0] switch_input_gnt,
    input logic [   STEP_W-1:0] barrier_step,
    input logic                 barrier_input_release,
    input logic                 flush,
    input logic [          1:0] position
);

  localparam int unsigned MeshX = 2;
  localparam int unsigned MeshY = 2;
  localparam int unsigned ResetCycles = 4;
  localparam bit IsLocal = PORT == PORT_LOCAL;
  localparam int unsigned Depth = IsLocal ? LOCAL_DEPTH : LINK_DEPTH;
  localparam int unsigned StoreDepth = Depth - 1;
  localparam int unsigned StorePtrW = StoreDepth > 1 ? $clog2(StoreDepth) : 1;
  localparam int unsigned CountW = $clog2(LINK_DEPTH + 1) + 2;
  localparam int unsigned EntryW = NUM_PORTS + FLIT_W;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Reset rule: both routers start in reset, and every pulse lasts at least
  // 4 cycles
  logic       started_q = 1'b0;
  logic [2:0] router_low_q = '0;
  logic [2:0] sender_low_q = '0;
  logic       rst_n;
  logic       sender_rst_n;

  assign rst_n        = started_q && !router_reset;
  assign sender_rst_n = started_q && !sender_reset;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (rst_n) router_low_q <= '0;
    else if (router_low_q != 3'(ResetCycles)) router_low_q <= router_low_q + 1'b1;
    if (sender_rst_n) sender_low_q <= '0;
    else if (sender_low_q != 3'(ResetCycles)) sender_low_q <= sender_low_q + 1'b1;
  end

  always_comb begin
    if (!started_q) assume (router_reset && sender_reset);
    if (router_low_q != '0 && router_low_q < 3'(ResetCycles)) assume (router_reset);
    if (sender_low_q != '0 && sender_low_q < 3'(ResetCycles)) assume (sender_reset);
  end

  // ==========================================================================
  // Region masks
  // ==========================================================================
  // Edges rule: the router sits at one place of a 2 by 2 mesh, a strap
  logic [NUM_PORTS-1:0][MESH_TILES-1:0] region;

  always_comb begin
    region = '0;
    for (int t = 0; t < MeshX * MeshY; t++) begin
      if (t % MeshX > int'(position[0])) region[PORT_EAST][t] = 1'b1;
      else if (t % MeshX < int'(position[0])) region[PORT_WEST][t] = 1'b1;
      else if (t / MeshX > int'(position[1])) region[PORT_NORTH][t] = 1'b1;
      else if (t / MeshX < int'(position[1])) region[PORT_SOUTH][t] = 1'b1;
      else region[PORT_LOCAL][t] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (started_q) assume (position == $past(position));
  end

  // ==========================================================================
  // Switch
  // ==========================================================================
  logic                 input_switch_valid;
  logic [NUM_PORTS-1:0] input_switch_req;

  // Switch rule: only a valid head is granted, for outputs it still requests
  always_comb begin
    assume ((switch_input_gnt & ~input_switch_req) == '0);
    if (!input_switch_valid) assume (switch_input_gnt == '0);
  end

  // ==========================================================================
  // Neighbour
  // ==========================================================================
  // Link rule (cycle by cycle): the neighbour sends only against credit and
  // only while it sees this router live, and it may use a credit any time
  // after its pulse. Live levels rule: its counter is full again after
  // either router's reset.
  logic              link_credit;
  logic              router_live_q;
  logic              sender_live_q;
  logic [CountW-1:0] sender_credits_q;
  logic              link_valid;
  logic              inject_valid;
  logic              input_inject_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) router_live_q <= 1'b0;
    else router_live_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge sender_rst_n) begin
    if (!sender_rst_n) sender_live_q <= 1'b0;
    else sender_live_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge sender_rst_n) begin
    if (!sender_rst_n) sender_credits_q <= CountW'(LINK_DEPTH);
    else if (!router_live_q) sender_credits_q <= CountW'(LINK_DEPTH);
    else sender_credits_q <= sender_credits_q - CountW'(link_valid) + CountW'(link_credit);
  end

  if (IsLocal) begin : g_local_feed
    assign link_valid   = 1'b0;
    assign inject_valid = flit_valid;
  end else begin : g_link_feed
    assign link_valid   = flit_valid;
    assign inject_valid = 1'b0;

    always_comb begin
      if (flit_valid) assume (sender_live_q && router_live_q && sender_credits_q != '0);
    end
  end

  // ==========================================================================
  // Input
  // ==========================================================================
  pb_mesh_flit_t input_switch_flit;
  logic          input_barrier_seen;
  logic          input_barrier_take;
  logic          input_regs_err_route;
  logic          input_regs_err_barrier_step;
  logic          input_regs_drop;
  logic          input_idle;

  pb_mesh_input #(
      .MESH_X(MeshX),
      .MESH_Y(MeshY),
      .PORT  (PORT)
  ) u_input (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .switch_input_edge          (1'b0),
      .link_rx_valid              (link_valid),
      .link_rx_flit               (flit),
      .link_rx_credit             (link_credit),
      .link_live_in               (sender_live_q),
      .inject_input_valid         (inject_valid),
      .inject_input_flit          (flit),
      .input_inject_ready         (input_inject_ready),
      .switch_region              (region),
      .input_switch_valid         (input_switch_valid),
      .input_switch_req           (input_switch_req),
      .input_switch_flit          (input_switch_flit),
      .switch_input_gnt           (switch_input_gnt),
      .barrier_step               (barrier_step),
      .barrier_input_release      (barrier_input_release),
      .input_barrier_seen         (input_barrier_seen),
      .input_barrier_take         (input_barrier_take),
      .regs_ctrl_flush            (flush),
      .input_regs_err_route       (input_regs_err_route),
      .input_regs_err_barrier_step(input_regs_err_barrier_step),
      .input_regs_drop            (input_regs_drop),
      .input_idle                 (input_idle)
  );

  // ==========================================================================
  // Buffer view
  // ==========================================================================
  logic                              hold;
  logic                              side_active;
  logic                              pop;
  logic                              head_filled;
  logic [    EntryW-1:0]             head_entry;
  logic [ StorePtrW-1:0]             read_ptr;
  logic [    CountW-1:0]             store_count;
  logic [    CountW-1:0]             occupancy;
  logic [StoreDepth-1:0][EntryW-1:0] entries;
  logic [StoreDepth-1:0]             occupied;

  assign hold        = u_input.hold_q;
  assign side_active = u_input.side_active;
  assign pop         = u_input.pop;
  assign head_filled = u_input.head_filled_q;
  assign head_entry  = {u_input.head_pending_q, u_input.head_flit_q};
  assign read_ptr    = u_input.store_read_ptr_q;
  assign store_count = CountW'(u_input.store_count_q);
  assign occupancy   = CountW'(head_filled) + store_count;

  // Places from the read pointer onwards, as many as the store holds
  for (genvar i = 0; i < StoreDepth; i++) begin : g_entries
    assign entries[i] = u_input.store_q[i];
    assign occupied[i] = (CountW'(i) + CountW'(StoreDepth) - CountW'(read_ptr))
                       % CountW'(StoreDepth) < store_count;
  end

  // ==========================================================================
  // Snapshot of a holding cycle
  // ==========================================================================
  logic                              held_q;
  logic                              held_filled_q;
  logic [    EntryW-1:0]             held_head_q;
  logic [ StorePtrW-1:0]             held_read_ptr_q;
  logic [    CountW-1:0]             held_occupancy_q;
  logic                              held_write_q;
  logic [StoreDepth-1:0][EntryW-1:0] held_entries_q;
  logic [StoreDepth-1:0]             held_occupied_q;
  logic                              kept;

  always_ff @(posedge clk) begin
    held_q           <= rst_n && side_active && hold && !flush;
    held_filled_q    <= head_filled;
    held_head_q      <= head_entry;
    held_read_ptr_q  <= read_ptr;
    held_occupancy_q <= occupancy;
    held_write_q     <= u_input.write_valid;
    held_entries_q   <= entries;
    held_occupied_q  <= occupied;
  end

  // The buffer is compared only while the neighbour stays live, because a
  // neighbour that goes down empties it
  assign kept = held_q && rst_n && side_active;

  // ==========================================================================
  // Hold properties
  // ==========================================================================
  // Marker(S) taken in the last cycle, with no release or flush in it
  logic taken_q;
  logic hold_prev_q;

  always_ff @(posedge clk) begin
    taken_q     <= rst_n && input_barrier_take && !barrier_input_release && !flush;
    hold_prev_q <= rst_n && hold;
  end

  a_take_sets_hold :
  assert property (@(posedge clk) !rst_n || !taken_q || hold);

  a_hold_rises_on_take :
  assert property (@(posedge clk) !rst_n || !hold || hold_prev_q || taken_q);

  a_take_not_holding :
  assert property (@(posedge clk) !rst_n || !input_barrier_take || !input_barrier_seen);

  a_hold_offers_nothing :
  assert property (@(posedge clk) !rst_n || !hold || !input_switch_valid);

  a_hold_no_pop :
  assert property (@(posedge clk) !rst_n || !hold || flush || !pop);

  a_hold_head_stable :
  assert property (@(posedge clk) !kept || !held_filled_q
      || (head_filled && head_entry == held_head_q));

  a_hold_read_ptr_stable :
  assert property (@(posedge clk) !kept || read_ptr == held_read_ptr_q);

  a_hold_only_writes :
  assert property (@(posedge clk) !kept || occupancy == held_occupancy_q + CountW'(held_write_q));

  for (genvar i = 0; i < StoreDepth; i++) begin : g_store
    a_hold_entry_stable :
    assert property (@(posedge clk) !kept || !held_occupied_q[i] || entries[i] == held_entries_q[i]);
  end

  // ==========================================================================
  // Buffer invariants
  // ==========================================================================
  a_no_write_when_full :
  assert property (@(posedge clk) !rst_n || !u_input.write_valid || occupancy < CountW'(Depth));

  a_store_behind_head :
  assert property (@(posedge clk) !rst_n || store_count == '0 || head_filled);

  a_pointer_gap :
  assert property (@(posedge clk) !rst_n
      || (CountW'(u_input.store_write_ptr_q) + CountW'(StoreDepth) - CountW'(read_ptr))
         % CountW'(StoreDepth) == store_count % CountW'(StoreDepth));

  a_pointers_in_range :
  assert property (@(posedge clk) !rst_n || (read_ptr < StorePtrW'(StoreDepth)
      && u_input.store_write_ptr_q < StorePtrW'(StoreDepth)));

  a_reset_count_range :
  assert property (@(posedge clk) router_low_q <= 3'(ResetCycles) && sender_low_q <= 3'(ResetCycles));

  if (!IsLocal) begin : g_link_credits
    a_sender_credits_range :
    assert property (@(posedge clk) sender_credits_q <= CountW'(LINK_DEPTH));

    // Credits with the neighbour, on the wire and in the buffer never pass
    // the link depth while both routers are live. A flit that the neighbour
    // sends before this router has registered its live level is dropped with
    // its credit, so the sum can fall below the depth.
    a_credits_bound :
    assert property (@(posedge clk) !(rst_n && sender_rst_n && router_live_q
        && u_input.g_link_side.live_q) || sender_credits_q + CountW'(u_input.rx_valid_q)
        + occupancy + CountW'(link_credit) <= CountW'(LINK_DEPTH));
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_hold_event_waits :
  cover property (@(posedge clk) rst_n && hold && head_filled && u_input.head_event && !flush);

  c_hold_write :
  cover property (@(posedge clk) kept && held_write_q && held_filled_q);

  c_hold_full :
  cover property (@(posedge clk) rst_n && hold && occupancy == CountW'(Depth));

  c_hold_release :
  cover property (@(posedge clk) rst_n && hold && barrier_input_release && head_filled
      && u_input.head_event);

endmodule
