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
  // Edges
  // ==========================================================================
  logic [NUM_LINKS-1:0] link_edge;

  // Written west first, so bit l is link l
  assign link_edge = {
    tile_x == '0, tile_y == '0, 32'(tile_x) == MESH_X - 1, 32'(tile_y) == MESH_Y - 1
  };

  // ==========================================================================
  // Step order
  // ==========================================================================
  // Each output carries flits of one step, starting from S after reset or a
  // STEP write, and its marker moves it to the next. FLUSH discards flits of
  // any step, so the order is not followed again until the next STEP write.
  // A STEP write with traffic still inside the router is not followed either.
  // Nor is it followed once a link brings a flit out of that order, because
  // a neighbour at another step passes its flits through this router.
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
    assign rx_out_of_step[l] = link_rx_valid[l] && link_rx_flit[l].step != rx_step_q[l];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_on_q <= 1'b1;
    end else if (regs_barrier_step_write) begin
      order_on_q <= router_regs_empty && !regs_ctrl_flush;
    end else if (regs_ctrl_flush || rx_out_of_step != '0) begin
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
  logic [NUM_LINKS-1:0]                   live_q;
  logic [NUM_LINKS-1:0][OutstandingW-1:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= '0;
      outstanding_q <= '0;
    end else begin
      live_q <= link_live_in;
      for (int unsigned l = 0; l < NUM_LINKS; l++) begin
        if (!live_q[l]) begin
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
    assert property (live_q[l] |-> $signed(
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

endmodule
// verilator lint_on SYNCASYNCNET
