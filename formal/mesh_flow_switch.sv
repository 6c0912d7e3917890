// ============================================================================
// mesh_flow_switch.sv : mesh switch arbitration bound proof
// ============================================================================

module mesh_flow_switch
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2
) (
    input logic clk,

    input logic          [NUM_PORTS-1:0]                input_switch_valid,
    input logic          [NUM_PORTS-1:0][NUM_PORTS-1:0] input_switch_req,
    input pb_mesh_flit_t [NUM_PORTS-1:0]                input_switch_flit,
    input logic          [NUM_LINKS-1:0]                output_switch_ready,
    input logic                                         eject_switch_ready,
    input logic          [   STEP_W-1:0]                barrier_step,
    input logic          [NUM_PORTS-1:0]                barrier_switch_marker_req
);

  localparam int unsigned WaitW = $clog2(NUM_PORTS);
  localparam logic [WaitW-1:0] WaitMax = WaitW'(NUM_PORTS - 1);

  // ==========================================================================
  // Reset and position
  // ==========================================================================
  logic               rst_n = 1'b0;
  logic [COORD_W-1:0] tile_x;
  logic [COORD_W-1:0] tile_y;

  always_ff @(posedge clk) begin
    rst_n  <= 1'b1;
    tile_x <= tile_x;
    tile_y <= tile_y;
  end

  always_comb begin
    assume (32'(tile_x) < MESH_X);
    assume (32'(tile_y) < MESH_Y);
  end

  // ==========================================================================
  // Unit
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [NUM_PORTS-1:0][MESH_TILES-1:0] switch_region;
  logic          [NUM_LINKS-1:0]                 switch_edge;
  logic          [NUM_LINKS-1:0]                 switch_output_valid;
  pb_mesh_flit_t [NUM_LINKS-1:0]                 switch_output_flit;
  logic                                          switch_eject_valid;
  pb_mesh_flit_t                                 switch_eject_flit;
  logic          [NUM_PORTS-1:0]                 switch_barrier_marker_sent;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] switch_input_gnt;

  pb_mesh_switch #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_switch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tile_x                    (tile_x),
      .tile_y                    (tile_y),
      .switch_region             (switch_region),
      .switch_edge               (switch_edge),
      .input_switch_valid        (input_switch_valid),
      .input_switch_req          (input_switch_req),
      .input_switch_flit         (input_switch_flit),
      .switch_input_gnt          (switch_input_gnt),
      .output_switch_ready       (output_switch_ready),
      .switch_output_valid       (switch_output_valid),
      .switch_output_flit        (switch_output_flit),
      .eject_switch_ready        (eject_switch_ready),
      .switch_eject_valid        (switch_eject_valid),
      .switch_eject_flit         (switch_eject_flit),
      .barrier_step              (barrier_step),
      .barrier_switch_marker_req (barrier_switch_marker_req),
      .switch_barrier_marker_sent(switch_barrier_marker_sent)
  );

  // ==========================================================================
  // Waiting heads
  // ==========================================================================
  // A head counts the cycles in which it could have taken an output and did
  // not. Cycles in which the output is not ready or a marker waits for it
  // neither count nor restart the count, and no input is granted in them.
  logic [NUM_PORTS-1:0] ready;

  assign ready = {eject_switch_ready, output_switch_ready};

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_output
    logic [NUM_PORTS-1:0] priority_mask;
    logic [    WaitW-1:0] pointer;

    assign priority_mask = u_switch.priority_q[o];

    // First input the arbiter serves
    always_comb begin
      pointer = '0;
      for (int i = NUM_PORTS - 1; i >= 0; i--) begin
        if (priority_mask[i]) pointer = WaitW'(i);
      end
    end

    a_priority_legal :
    assert property (@(posedge clk) !rst_n || priority_mask == 5'b11111
        || priority_mask == 5'b11110 || priority_mask == 5'b11100 || priority_mask == 5'b11000
        || priority_mask == 5'b10000 || priority_mask == 5'b00000);

    for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
      logic             offered;
      logic             eligible;
      logic             granted;
      logic [WaitW-1:0] wait_q;
      logic [WaitW-1:0] ahead;

      assign offered = input_switch_valid[i] && input_switch_req[i][o];
      assign eligible = offered && ready[o] && !barrier_switch_marker_req[o];
      assign granted = switch_input_gnt[i][o];

      // Inputs the arbiter serves before this one
      assign ahead = WaitW'((32'(i) + NUM_PORTS - 32'(pointer)) % NUM_PORTS);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) wait_q <= '0;
        else if (!offered || granted) wait_q <= '0;
        else if (eligible) wait_q <= wait_q + 1'b1;
      end

      a_wait_within_turn :
      assert property (@(posedge clk) !rst_n || !offered || 32'(wait_q) + 32'(ahead) <= NUM_PORTS - 1);

      a_granted_by_fifth :
      assert property (@(posedge clk) !rst_n || !eligible || wait_q != WaitMax || granted);

      c_fifth :
      cover property (@(posedge clk) rst_n && eligible && wait_q == WaitMax);
    end
  end

endmodule
