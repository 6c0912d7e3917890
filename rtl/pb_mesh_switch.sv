// ============================================================================
// pb_mesh_switch.sv : multicast allocation, crossbar and marker slot
// ============================================================================

module pb_mesh_switch
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input logic clk,
    input logic rst_n,

    // Geometry
    input  logic [  COORD_W-1:0]                 tile_x,
    input  logic [  COORD_W-1:0]                 tile_y,
    output logic [NUM_PORTS-1:0][MESH_TILES-1:0] switch_region,
    output logic [NUM_LINKS-1:0]                 switch_edge,

    // Inputs
    input  logic          [NUM_PORTS-1:0]                input_switch_valid,
    input  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] input_switch_req,
    input  pb_mesh_flit_t [NUM_PORTS-1:0]                input_switch_flit,
    output logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] switch_input_gnt,

    // Link outputs
    input  logic          [NUM_LINKS-1:0] output_switch_ready,
    output logic          [NUM_LINKS-1:0] switch_output_valid,
    output pb_mesh_flit_t [NUM_LINKS-1:0] switch_output_flit,

    // Ejection
    input  logic          eject_switch_ready,
    output logic          switch_eject_valid,
    output pb_mesh_flit_t switch_eject_flit,

    // Barrier
    input  logic [   STEP_W-1:0] barrier_step,
    input  logic [NUM_PORTS-1:0] barrier_switch_marker_req,
    output logic [NUM_PORTS-1:0] switch_barrier_marker_sent
);

  localparam int unsigned MeshUsed = MESH_X * MESH_Y;

  // ==========================================================================
  // Region masks and edge flags
  // ==========================================================================
  logic                                    loaded_q;
  logic [   NUM_PORTS-1:0][MESH_TILES-1:0] region_next;
  logic [   NUM_PORTS-1:0][MESH_TILES-1:0] region_q;
  logic [   NUM_LINKS-1:0]                 edge_next;
  logic [   NUM_LINKS-1:0]                 edge_q;
  logic [MESH_MAX_DIM-1:0]                 column_at;
  logic [MESH_MAX_DIM-1:0]                 column_below;
  logic [MESH_MAX_DIM-1:0]                 column_above;
  logic [MESH_MAX_DIM-1:0]                 row_at;
  logic [MESH_MAX_DIM-1:0]                 row_below;
  logic [MESH_MAX_DIM-1:0]                 row_above;

  // Columns and rows on either side of this tile
  assign column_at    = MESH_MAX_DIM'(1) << tile_x;
  assign column_below = column_at - 1'b1;
  assign column_above = ~(column_below | column_at);
  assign row_at       = MESH_MAX_DIM'(1) << tile_y;
  assign row_below    = row_at - 1'b1;
  assign row_above    = ~(row_below | row_at);

  for (genvar t = 0; t < MESH_TILES; t++) begin : g_tile
    localparam int unsigned TileX = t % MESH_X;
    localparam int unsigned TileY = t / MESH_X;

    if (t < MeshUsed) begin : g_used
      assign region_next[PORT_EAST][t]  = column_above[TileX];
      assign region_next[PORT_WEST][t]  = column_below[TileX];
      assign region_next[PORT_NORTH][t] = column_at[TileX] && row_above[TileY];
      assign region_next[PORT_SOUTH][t] = column_at[TileX] && row_below[TileY];
      assign region_next[PORT_LOCAL][t] = column_at[TileX] && row_at[TileY];
    end else begin : g_unused
      for (genvar o = 0; o < NUM_PORTS; o++) begin : g_port
        assign region_next[o][t] = 1'b0;
      end
    end
  end

  // Link order west, south, east, north
  assign edge_next = {
    tile_x == '0, tile_y == '0, tile_x == COORD_W'(MESH_X - 1), tile_y == COORD_W'(MESH_Y - 1)
  };

  // The straps are static out of reset, so the masks and flags are loaded
  // once, in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (!loaded_q) loaded_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_q <= '0;
      edge_q   <= '0;
    end else if (!loaded_q) begin
      region_q <= region_next;
      edge_q   <= edge_next;
    end
  end

  assign switch_region = region_q;
  assign switch_edge   = edge_q;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  // One round-robin arbiter per output, all five in parallel. A head may win
  // any subset of its outputs in the same cycle.
  logic          [NUM_PORTS-1:0]                output_ready;
  logic          [NUM_PORTS-1:0]                marker_send;
  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] candidate;
  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] grant;
  logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] priority_q;
  logic          [NUM_PORTS-1:0]                granted;
  pb_mesh_flit_t [NUM_PORTS-1:0]                copy_flit;
  pb_mesh_flit_t                                marker_flit;

  assign output_ready = {eject_switch_ready, output_switch_ready};

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    logic [NUM_PORTS-1:0] upper;
    logic [NUM_PORTS-1:0] upper_first;
    logic [NUM_PORTS-1:0] any_first;

    // Candidates for this output
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign candidate[o][i] = input_switch_valid[i] && input_switch_req[i][o];
    end

    // Inputs at or after the pointer win first, then the lowest overall
    assign upper = candidate[o] & priority_q[o];
    assign upper_first = upper & (~upper + 1'b1);
    assign any_first = candidate[o] & (~candidate[o] + 1'b1);

    // A marker request holds off events even while the output is not ready
    assign marker_send[o] = barrier_switch_marker_req[o] && output_ready[o];
    assign grant[o] = (output_ready[o] && !barrier_switch_marker_req[o])
                    ? (upper != '0 ? upper_first : any_first) : '0;
    assign granted[o] = grant[o] != '0;

    // Priority moves to the input after the one granted
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) priority_q[o] <= '1;
      else if (granted[o]) priority_q[o] <= ~((grant[o] << 1) - 1'b1);
    end

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_gnt
      assign switch_input_gnt[i][o] = grant[o][i];
    end

    // Crossbar, with the copy cut to the output's region
    always_comb begin
      copy_flit[o] = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (grant[o][i]) copy_flit[o] = copy_flit[o] | input_switch_flit[i];
      end
      copy_flit[o].mask = copy_flit[o].mask & region_q[o];
      if (marker_send[o]) copy_flit[o] = marker_flit;
    end
  end

  // ==========================================================================
  // Marker slot
  // ==========================================================================
  always_comb begin
    marker_flit      = '0;
    marker_flit.kind = FLIT_MARKER;
    marker_flit.step = barrier_step;
  end

  assign switch_barrier_marker_sent = marker_send;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    assign switch_output_valid[l] = granted[l] || marker_send[l];
    assign switch_output_flit[l]  = copy_flit[l];
  end

  assign switch_eject_valid = granted[PORT_LOCAL] || marker_send[PORT_LOCAL];
  assign switch_eject_flit  = copy_flit[PORT_LOCAL];

endmodule
