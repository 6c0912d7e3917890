// ============================================================================
// pb_mesh_router_chk.sv : port-level assertions for the mesh router
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_router_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    input logic s_axis_spk_tready,

    input logic                m_axis_evt_tvalid,
    input logic                m_axis_evt_tready,
    input logic [STREAM_W-1:0] m_axis_evt_tdata,

    input logic          [NUM_LINKS-1:0] link_tx_valid,
    input pb_mesh_flit_t [NUM_LINKS-1:0] link_tx_flit,
    input logic          [NUM_LINKS-1:0] link_tx_credit,
    input logic          [NUM_LINKS-1:0] link_rx_valid,
    // Only the kind and step of an incoming flit are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_mesh_flit_t [NUM_LINKS-1:0] link_rx_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NUM_LINKS-1:0] link_rx_credit,
    input logic          [NUM_LINKS-1:0] link_live_out,
    input logic          [NUM_LINKS-1:0] link_live_in,

    input logic step_req,

    // Control and ejection, read from inside the router
    input logic              regs_ctrl_tile_en,
    input logic              regs_ctrl_flush,
    input logic              regs_barrier_step_write,
    input logic [STEP_W-1:0] regs_barrier_step_wdata,
    input logic              router_regs_empty,
    input logic              eject_barrier_marker
);

  // Outstanding flits need one bit beyond LINK_DEPTH and a sign
  localparam int unsigned OutstandingW = CREDIT_W + 2;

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

  a_quiet_after_reset :
  assert property (after_reset_q |-> link_tx_valid == '0 && link_rx_credit == '0
      && link_live_out == '0 && !m_axis_evt_tvalid && !s_axis_spk_tready && !step_req);

  // ==========================================================================
  // Edges and live levels
  // ==========================================================================
  logic [NUM_LINKS-1:0] link_edge;
  logic [NUM_LINKS-1:0] live_q;
  logic [NUM_LINKS-1:0] live_drop;

  // Written west first, so bit l is link l
  assign link_edge = {
    tile_x == '0, tile_y == '0, 32'(tile_x) == MESH_X - 1, 32'(tile_y) == MESH_Y - 1
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_q <= '0;
    else live_q <= link_live_in;
  end

  // Links whose registered level falls at the next clock
  assign live_drop = live_q & ~link_live_in & ~link_edge;

  // ==========================================================================
  // Step order
  // ==========================================================================
  // Each output carries flits of one step, starting from S after reset or a
  // STEP write, and its marker moves it to the next. FLUSH discards flits of
  // any step, so the order is not followed again until the next STEP write.
  // A STEP write with traffic still inside the router is not followed either.
  // Nor is it followed once a link brings a flit out of that order, because
  // a neighbour at another step passes its flits through this router, or
  // once the registered live level of a neighbour falls, because the flits
  // and markers in the output register towards it and in the input from it
  // are lost. Edge inputs are ignored, whatever they carry.
  logic                                          order_on_q;
  logic              [NUM_LINKS-1:0][STEP_W-1:0] link_step_q;
  logic              [NUM_LINKS-1:0][STEP_W-1:0] rx_step_q;
  logic              [NUM_LINKS-1:0]             rx_out_of_step;
  logic              [   STEP_W-1:0]             port_step_q;
  logic                                          port_held_q;
  // The axon is not part of the order
  /* verilator lint_off UNUSEDSIGNAL */
  pb_mesh_evt_beat_t                             port_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign port_beat = m_axis_evt_tdata;

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_rx_step
    assign rx_out_of_step[l] = link_rx_valid[l] && !link_edge[l]
                             && link_rx_flit[l].step != rx_step_q[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_on_q <= 1'b1;
    end else if (regs_barrier_step_write) begin
      order_on_q <= router_regs_empty && !regs_ctrl_flush && live_drop == '0;
    end else if (regs_ctrl_flush || rx_out_of_step != '0 || live_drop != '0) begin
      order_on_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_step_q <= '0;
    end else if (regs_barrier_step_write) begin
      rx_step_q <= {NUM_LINKS{regs_barrier_step_wdata}};
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (link_rx_valid[l] && link_rx_flit[l].kind == FLIT_MARKER) begin
          rx_step_q[l] <= rx_step_q[l] + STEP_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_step_q <= '0;
      port_step_q <= '0;
    end else if (regs_barrier_step_write) begin
      link_step_q <= {NUM_LINKS{regs_barrier_step_wdata}};
      port_step_q <= regs_barrier_step_wdata;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (link_tx_valid[l] && link_tx_flit[l].kind == FLIT_MARKER) begin
          link_step_q[l] <= link_step_q[l] + STEP_W'(1);
        end
      end
      if (eject_barrier_marker) port_step_q <= port_step_q + STEP_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_held_q <= 1'b0;
    else port_held_q <= m_axis_evt_tvalid && !m_axis_evt_tready;
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_order
    a_link_step_order :
    assert property (order_on_q && link_tx_valid[l] |-> link_tx_flit[l].step == link_step_q[l]);

    a_marker_fields_zero :
    assert property (link_tx_valid[l] && link_tx_flit[l].kind == FLIT_MARKER
        |-> link_tx_flit[l].mask == '0 && link_tx_flit[l].axon == '0);
  end

  // A beat is checked in its first cycle on the port. A marker behind it can
  // be consumed around it later, while TILE_EN is clear.
  a_port_step_order :
  assert property (order_on_q && m_axis_evt_tvalid && !port_held_q |-> port_beat.tag == port_step_q);

  // ==========================================================================
  // Credits
  // ==========================================================================
  // An edge output ignores its credit input, so only links are counted
  logic [NUM_LINKS-1:0][OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (!live_q[l] || link_edge[l]) begin
          outstanding_q[l] <= '0;
        end else begin
          outstanding_q[l] <= outstanding_q[l] + OutstandingW'(link_tx_valid[l])
                            - OutstandingW'(link_tx_credit[l]);
        end
      end
    end
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_credit
    a_outstanding_within_depth :
    assert property (live_q[l] && !link_edge[l] |-> $signed(
        outstanding_q[l]
    ) >= 0 && $signed(
        outstanding_q[l]
    ) <= $signed(
        OutstandingW'(LINK_DEPTH)
    ));

    a_silent_to_dead_receiver :
    assert property (!live_q[l] |-> !link_tx_valid[l]);

    a_silent_on_edge :
    assert property (link_edge[l] |-> !link_tx_valid[l]);
  end

  // ==========================================================================
  // Event port
  // ==========================================================================
  a_beat_stable :
  assert property (m_axis_evt_tvalid && !m_axis_evt_tready |=> m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ));

  // A new beat is loaded only while the tile takes part
  a_new_beat_with_tile :
  assert property (m_axis_evt_tvalid && !port_held_q |-> $past(
      regs_ctrl_tile_en && !regs_ctrl_flush
  ));

  a_reserved_zero :
  assert property (m_axis_evt_tvalid |-> port_beat.reserved == '0);

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The flit flow and marker order proofs, as run in simulation. One event is
  // watched at a time, from its write into an input, through the flits ahead
  // of it and its grants, to its copies on the link registers. It is followed
  // by its place in the input buffer, so flits with equal contents do not
  // confuse it. Unit signals are read by upward name.
  localparam int unsigned PlaceW = $clog2(LINK_DEPTH + 1);

  typedef struct packed {
    logic [NUM_PORTS-1:0] req;
    pb_mesh_flit_t        flit;
  } flow_entry_t;

  // Regions and subtrees from the interface tables
  logic [NUM_PORTS-1:0][MESH_TILES-1:0] flow_region;
  logic [NUM_PORTS-1:0][MESH_TILES-1:0] flow_subtree;

  always_comb begin
    flow_region = '0;
    for (int t = 0; t < MESH_X * MESH_Y; t++) begin
      if (t % MESH_X > int'(tile_x)) flow_region[PORT_EAST][t] = 1'b1;
      else if (t % MESH_X < int'(tile_x)) flow_region[PORT_WEST][t] = 1'b1;
      else if (t / MESH_X > int'(tile_y)) flow_region[PORT_NORTH][t] = 1'b1;
      else if (t / MESH_X < int'(tile_y)) flow_region[PORT_SOUTH][t] = 1'b1;
      else flow_region[PORT_LOCAL][t] = 1'b1;
    end

    flow_subtree[PORT_WEST] = flow_region[PORT_EAST] | flow_region[PORT_NORTH]
                            | flow_region[PORT_SOUTH] | flow_region[PORT_LOCAL];
    flow_subtree[PORT_EAST] = flow_region[PORT_WEST] | flow_region[PORT_NORTH]
                            | flow_region[PORT_SOUTH] | flow_region[PORT_LOCAL];
    flow_subtree[PORT_SOUTH] = flow_region[PORT_NORTH] | flow_region[PORT_LOCAL];
    flow_subtree[PORT_NORTH] = flow_region[PORT_SOUTH] | flow_region[PORT_LOCAL];
    flow_subtree[PORT_LOCAL] = '1;
  end

  // Inputs
  logic          [NUM_PORTS-1:0]                flow_write;
  pb_mesh_flit_t [NUM_PORTS-1:0]                flow_write_flit;
  flow_entry_t   [NUM_PORTS-1:0]                flow_write_entry;
  logic          [NUM_PORTS-1:0]                flow_pop;
  logic          [NUM_PORTS-1:0]                flow_active;
  logic          [NUM_PORTS-1:0][   PlaceW-1:0] flow_occupancy;
  logic          [NUM_PORTS-1:0]                flow_head_filled;
  pb_mesh_flit_t [NUM_PORTS-1:0]                flow_head_flit;
  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] flow_head_pending;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flow_input
    if (p == PORT_LOCAL) begin : g_local
      assign flow_write[p] = pb_mesh_router.u_local_input.write_valid;
      assign flow_write_flit[p] = pb_mesh_router.u_local_input.write_flit;
      assign flow_write_entry[p] = pb_mesh_router.u_local_input.write_entry;
      assign flow_pop[p] = pb_mesh_router.u_local_input.pop;
      assign flow_active[p] = pb_mesh_router.u_local_input.side_active;
      assign flow_occupancy[p]    = PlaceW'(pb_mesh_router.u_local_input.store_count_q)
                                  + PlaceW'(pb_mesh_router.u_local_input.head_filled_q);
      assign flow_head_filled[p] = pb_mesh_router.u_local_input.head_filled_q;
      assign flow_head_flit[p] = pb_mesh_router.u_local_input.head_flit_q;
      assign flow_head_pending[p] = pb_mesh_router.u_local_input.head_pending_q;
    end else begin : g_link
      assign flow_write[p] = pb_mesh_router.g_link_input[p].u_input.write_valid;
      assign flow_write_flit[p] = pb_mesh_router.g_link_input[p].u_input.write_flit;
      assign flow_write_entry[p] = pb_mesh_router.g_link_input[p].u_input.write_entry;
      assign flow_pop[p] = pb_mesh_router.g_link_input[p].u_input.pop;
      assign flow_active[p] = pb_mesh_router.g_link_input[p].u_input.side_active;
      assign flow_occupancy[p]    = PlaceW'(pb_mesh_router.g_link_input[p].u_input.store_count_q)
                                  + PlaceW'(pb_mesh_router.g_link_input[p].u_input.head_filled_q);
      assign flow_head_filled[p] = pb_mesh_router.g_link_input[p].u_input.head_filled_q;
      assign flow_head_flit[p] = pb_mesh_router.g_link_input[p].u_input.head_flit_q;
      assign flow_head_pending[p] = pb_mesh_router.g_link_input[p].u_input.head_pending_q;
    end
  end

  // Outputs, where the local copy leaves as it enters ejection
  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] flow_gnt;
  pb_mesh_flit_t [NUM_PORTS-1:0]                flow_copy;
  logic          [NUM_PORTS-1:0]                flow_leave;
  pb_mesh_flit_t [NUM_PORTS-1:0]                flow_leave_flit;

  assign flow_gnt = pb_mesh_router.switch_input_gnt;
  assign flow_copy = {pb_mesh_router.switch_eject_flit, pb_mesh_router.switch_output_flit};
  assign flow_leave = {pb_mesh_router.switch_eject_valid && !regs_ctrl_flush, link_tx_valid};
  assign flow_leave_flit = {pb_mesh_router.switch_eject_flit, link_tx_flit};

  // Watched event
  logic                          watch_q;
  logic          [   PORT_W-1:0] watch_input_q;
  flow_entry_t                   watch_entry_q;
  logic          [   PlaceW-1:0] watch_ahead_q;
  logic          [NUM_PORTS-1:0] watch_granted_q;
  logic          [   PORT_W-1:0] pick_q;
  logic                          watch_start;
  logic                          watch_at_head;
  logic          [NUM_PORTS-1:0] watch_gnt;
  logic          [NUM_LINKS-1:0] copy_due_q;
  pb_mesh_flit_t [NUM_LINKS-1:0] copy_flit_q;

  assign watch_start = !watch_q && flow_write[pick_q]
                     && flow_write_entry[pick_q].flit.kind == FLIT_EVENT;
  assign watch_at_head = watch_q && watch_ahead_q == '0 && flow_active[watch_input_q];
  assign watch_gnt = watch_at_head ? flow_gnt[watch_input_q] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q <= '0;
      watch_q <= 1'b0;
      watch_granted_q <= '0;
    end else begin
      pick_q <= (pick_q == PORT_W'(NUM_PORTS - 1)) ? '0 : pick_q + 1'b1;
      if (watch_start) begin
        watch_q <= 1'b1;
        watch_input_q <= pick_q;
        watch_entry_q <= flow_write_entry[pick_q];
        watch_ahead_q <= flow_occupancy[pick_q] - PlaceW'(flow_pop[pick_q]);
        watch_granted_q <= '0;
      end else if (watch_q) begin
        if (!flow_active[watch_input_q] || (watch_at_head && flow_pop[watch_input_q])) begin
          watch_q <= 1'b0;
        end else if (flow_pop[watch_input_q]) begin
          watch_ahead_q <= watch_ahead_q - 1'b1;
        end
        watch_granted_q <= watch_granted_q | watch_gnt;
      end
    end
  end

  // Copies on the link registers one cycle after their grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_due_q <= '0;
    end else begin
      copy_due_q  <= watch_gnt[NUM_LINKS-1:0] & link_live_in & ~{NUM_LINKS{regs_ctrl_flush}};
      copy_flit_q <= flow_copy[NUM_LINKS-1:0];
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flow_write
    pb_mesh_flit_t expected_write;

    always_comb begin
      expected_write = '0;
      expected_write.kind = flow_write_flit[p].kind;
      expected_write.step = flow_write_flit[p].step;
      expected_write.axon = flow_write_flit[p].axon;
      expected_write.mask = flow_write_flit[p].mask & flow_subtree[p];
    end

    a_flow_written :
    assert property (watch_start && pick_q == PORT_W'(p)
        |-> flow_write_entry[p].flit == expected_write);
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_flow_output
    pb_mesh_flit_t expected_copy;

    always_comb begin
      expected_copy = watch_entry_q.flit;
      expected_copy.mask = watch_entry_q.flit.mask & flow_region[o];
    end

    a_flow_route :
    assert property (watch_q |-> watch_entry_q.req[o] == (expected_copy.mask != '0));

    a_flow_copy :
    assert property (watch_gnt[o] |-> flow_copy[o] == expected_copy);

    if (o < NUM_LINKS) begin : g_link
      a_flow_on_link :
      assert property (copy_due_q[o] |-> link_tx_valid[o] && link_tx_flit[o] == copy_flit_q[o]);
    end
  end

  // Flits ahead of it leave first, and it leaves once every copy is granted
  a_flow_at_head :
  assert property (watch_at_head |-> flow_head_filled[watch_input_q]
      && flow_head_flit[watch_input_q] == watch_entry_q.flit
      && flow_head_pending[watch_input_q] == (watch_entry_q.req & ~watch_granted_q));

  a_flow_once :
  assert property ((watch_gnt & watch_granted_q) == '0);

  a_flow_leaves_whole :
  assert property (watch_at_head && flow_pop[watch_input_q] && !regs_ctrl_flush
      |-> (watch_granted_q | watch_gnt) == watch_entry_q.req);

  // Steps around the marker, followed while the link traffic keeps to the
  // barrier protocol, as order_on_q above but kept apart here
  logic                             marker_order_q;
  logic [NUM_LINKS-1:0][STEP_W-1:0] marker_rx_step_q;
  logic [NUM_LINKS-1:0]             marker_rx_out;
  logic [NUM_PORTS-1:0]             marker_left_q;
  logic [NUM_PORTS-1:0][STEP_W-1:0] marker_step_q;
  logic [   STEP_W-1:0]             marker_s;

  assign marker_s = pb_mesh_router.barrier_step;

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_marker_rx
    assign marker_rx_out[l] = link_rx_valid[l] && !link_edge[l]
                            && link_rx_flit[l].step != marker_rx_step_q[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_order_q <= 1'b1;
      marker_rx_step_q <= '0;
      marker_left_q <= '0;
    end else if (regs_barrier_step_write) begin
      marker_order_q <= router_regs_empty && !regs_ctrl_flush;
      marker_rx_step_q <= {NUM_LINKS{regs_barrier_step_wdata}};
      marker_left_q <= '0;
    end else begin
      if (regs_ctrl_flush || marker_rx_out != '0 || live_drop != '0) begin
        marker_order_q <= 1'b0;
      end
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (link_rx_valid[l] && link_rx_flit[l].kind == FLIT_MARKER) begin
          marker_rx_step_q[l] <= marker_rx_step_q[l] + STEP_W'(1);
        end
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (regs_ctrl_flush) marker_left_q[o] <= 1'b0;
        else if (flow_leave[o] && flow_leave_flit[o].kind == FLIT_MARKER) begin
          marker_left_q[o] <= 1'b1;
          marker_step_q[o] <= flow_leave_flit[o].step;
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_marker_order
    logic leave_event;

    assign leave_event = flow_leave[o] && flow_leave_flit[o].kind == FLIT_EVENT;

    a_marker_closes_step :
    assert property (marker_order_q && leave_event && marker_left_q[o]
        |-> flow_leave_flit[o].step != marker_step_q[o]);

    a_marker_opens_step :
    assert property (marker_order_q && leave_event && flow_leave_flit[o].step == marker_s + 1'b1
        |-> marker_left_q[o] && marker_step_q[o] == marker_s);
  end

endmodule
// verilator lint_on SYNCASYNCNET
