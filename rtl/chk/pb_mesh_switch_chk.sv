// ============================================================================
// pb_mesh_switch_chk.sv : assertions for pb_mesh_switch
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_switch_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input logic clk,
    input logic rst_n,

    input logic          [  COORD_W-1:0]                 tile_x,
    input logic          [  COORD_W-1:0]                 tile_y,
    input logic          [NUM_PORTS-1:0][MESH_TILES-1:0] switch_region,
    input logic          [NUM_LINKS-1:0]                 switch_edge,
    input logic          [NUM_PORTS-1:0]                 input_switch_valid,
    input logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] input_switch_req,
    input pb_mesh_flit_t [NUM_PORTS-1:0]                 input_switch_flit,
    input logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] switch_input_gnt,
    input logic          [NUM_LINKS-1:0]                 output_switch_ready,
    input logic          [NUM_LINKS-1:0]                 switch_output_valid,
    input pb_mesh_flit_t [NUM_LINKS-1:0]                 switch_output_flit,
    input logic                                          eject_switch_ready,
    input logic                                          switch_eject_valid,
    input pb_mesh_flit_t                                 switch_eject_flit,
    input logic          [   STEP_W-1:0]                 barrier_step,
    input logic          [NUM_PORTS-1:0]                 barrier_switch_marker_req,
    input logic          [NUM_PORTS-1:0]                 switch_barrier_marker_sent
);

  localparam int unsigned MeshUsed = MESH_X * MESH_Y;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic          [ NUM_PORTS-1:0]                ready;
  logic          [ NUM_PORTS-1:0]                valid;
  pb_mesh_flit_t [ NUM_PORTS-1:0]                flit;
  logic          [ NUM_PORTS-1:0][NUM_PORTS-1:0] column;
  logic          [ NUM_PORTS-1:0][NUM_PORTS-1:0] eligible;
  logic          [MESH_TILES-1:0]                mesh_used;
  logic          [MESH_TILES-1:0]                region_union;
  logic          [MESH_TILES-1:0]                tile_bit;
  logic                                          loaded_q;

  assign ready = {eject_switch_ready, output_switch_ready};
  assign valid = {switch_eject_valid, switch_output_valid};
  assign flit  = {switch_eject_flit, switch_output_flit};

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_column
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      assign column[o][i] = switch_input_gnt[i][o];
      assign eligible[o][i] = input_switch_valid[i] && input_switch_req[i][o] && ready[o]
                            && !barrier_switch_marker_req[o];
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    pb_mesh_flit_t expected_copy;

    always_comb begin
      expected_copy = '0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (column[o][i]) expected_copy = input_switch_flit[i];
      end
      expected_copy.mask = expected_copy.mask & switch_region[o];
    end

    a_one_input :
    assert property ($onehot0(column[o]));

    a_grant_eligible :
    assert property ((column[o] & ~eligible[o]) == '0);

    a_work_conserving :
    assert property (eligible[o] != '0 |-> column[o] != '0);

    // At most four other inputs can be served ahead of a waiting one
    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_fair
      a_round_robin_bound :
      assert property (not ((eligible[o][i] && !column[o][i]) [* NUM_PORTS]));
    end

    a_event_copy :
    assert property (column[o] != '0 |-> valid[o] && flit[o] == expected_copy);

    a_valid_source :
    assert property (valid[o] == (column[o] != '0 || switch_barrier_marker_sent[o]));

    // ========================================================================
    // Marker slot
    // ========================================================================
    a_marker_sent :
    assert property (switch_barrier_marker_sent[o] == (barrier_switch_marker_req[o] && ready[o]));

    a_marker_blocks_events :
    assert property (barrier_switch_marker_req[o] |-> column[o] == '0);

    a_marker_flit :
    assert property (switch_barrier_marker_sent[o] |-> valid[o] && flit[o].kind == FLIT_MARKER
                     && flit[o].step == barrier_step && flit[o].axon == '0 && flit[o].mask == '0);

    // The barrier drops its request on the pulse, so one marker goes out
    a_marker_once :
    assert property (switch_barrier_marker_sent[o] |=> !barrier_switch_marker_req[o]);
  end

  // ==========================================================================
  // Regions and edges
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else loaded_q <= 1'b1;
  end

  always_comb begin
    mesh_used    = '0;
    region_union = '0;
    for (int t = 0; t < MeshUsed; t++) mesh_used[t] = 1'b1;
    for (int o = 0; o < NUM_PORTS; o++) region_union = region_union | switch_region[o];
    tile_bit = MESH_TILES'(1) << (int'(tile_y) * MESH_X + int'(tile_x));
  end

  a_regions_cover :
  assert property (loaded_q |-> region_union == mesh_used);

  a_regions_disjoint :
  assert property (loaded_q |-> $countones(switch_region) == $countones(region_union));

  a_local_region :
  assert property (loaded_q |-> switch_region[PORT_LOCAL] == tile_bit);

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_edge
    a_edge_region :
    assert property (loaded_q |-> switch_edge[l] == (switch_region[l] == '0));
  end

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // Arbitration bound of the switch proof. A head counts the cycles in which
  // it could have taken an output and did not. Cycles in which the output is
  // not ready or a marker waits for it neither count nor restart the count.
  // The arbiter pointer is read from the switch by upward name.
  localparam int unsigned WaitW = $clog2(NUM_PORTS);
  localparam logic [WaitW-1:0] WaitMax = WaitW'(NUM_PORTS - 1);

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_progress
    logic [NUM_PORTS-1:0] priority_mask;
    logic [    WaitW-1:0] pointer;

    assign priority_mask = pb_mesh_switch.priority_q[o];

    // First input the arbiter serves
    always_comb begin
      pointer = '0;
      for (int i = NUM_PORTS - 1; i >= 0; i--) begin
        if (priority_mask[i]) pointer = WaitW'(i);
      end
    end

    a_priority_legal :
    assert property (priority_mask inside {5'b11111, 5'b11110, 5'b11100, 5'b11000, 5'b10000,
                                           5'b00000});

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      logic             offered;
      logic [WaitW-1:0] wait_q;
      logic [WaitW-1:0] ahead;

      assign offered = input_switch_valid[i] && input_switch_req[i][o];
      assign ahead   = WaitW'((32'(i) + NUM_PORTS - 32'(pointer)) % NUM_PORTS);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) wait_q <= '0;
        else if (!offered || column[o][i]) wait_q <= '0;
        else if (eligible[o][i]) wait_q <= wait_q + 1'b1;
      end

      a_wait_within_turn :
      assert property (offered |-> 32'(wait_q) + 32'(ahead) <= NUM_PORTS - 1);

      a_granted_by_fifth :
      assert property (eligible[o][i] && wait_q == WaitMax |-> column[o][i]);
    end
  end

endmodule
