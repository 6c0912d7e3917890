// ============================================================================
// mesh_flow_harness.sv : mesh router flit flow and order proof
// ============================================================================

module mesh_flow_harness
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter int unsigned TILE_X = 0,
    parameter int unsigned TILE_Y = 0
) (
    input logic clk,

    // Neighbours, one per link
    input logic          [NUM_LINKS-1:0]             neighbour_live,
    input logic          [NUM_LINKS-1:0]             neighbour_send,
    input pb_mesh_flit_t [NUM_LINKS-1:0]             neighbour_flit,
    input logic          [NUM_LINKS-1:0]             neighbour_credit,
    input logic          [NUM_LINKS-1:0]             neighbour_quiet,
    input logic          [NUM_LINKS-1:0][STEP_W-1:0] neighbour_step_reload,

    // Injection and tile
    input logic          inject_valid,
    input pb_mesh_flit_t inject_flit,
    input logic          tile_step_done,
    input logic          tile_evt_ready,

    // Register file
    input logic              ctrl_run,
    input logic              ctrl_tile_en,
    input logic              ctrl_flush,
    input logic              step_write,
    input logic [STEP_W-1:0] step_wdata
);

  localparam int unsigned MeshUsed = MESH_X * MESH_Y;
  localparam int unsigned LiveLowMin = 5;
  localparam int unsigned AgeW = 3;
  localparam int unsigned OwedW = CREDIT_W + 2;
  localparam int unsigned Watched = 2;

  // Mask bits a neighbour may set, every tile and the first bit that stands
  // for no tile
  localparam logic [MESH_TILES-1:0] MaskUsed = (MESH_TILES'(1) << (MeshUsed + 1)) - 1'b1;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Position
  // ==========================================================================
  logic [COORD_W-1:0] tile_x;
  logic [COORD_W-1:0] tile_y;

  assign tile_x = COORD_W'(TILE_X);
  assign tile_y = COORD_W'(TILE_Y);

  // ==========================================================================
  // Regions, subtrees and edges from the interface tables
  // ==========================================================================
  logic [NUM_PORTS-1:0][MESH_TILES-1:0] region;
  logic [NUM_PORTS-1:0][MESH_TILES-1:0] subtree;
  logic [NUM_LINKS-1:0]                 edge_port;

  always_comb begin
    region = '0;
    for (int t = 0; t < MeshUsed; t++) begin
      if (t % MESH_X > 32'(tile_x)) region[PORT_EAST][t] = 1'b1;
      else if (t % MESH_X < 32'(tile_x)) region[PORT_WEST][t] = 1'b1;
      else if (t / MESH_X > 32'(tile_y)) region[PORT_NORTH][t] = 1'b1;
      else if (t / MESH_X < 32'(tile_y)) region[PORT_SOUTH][t] = 1'b1;
      else region[PORT_LOCAL][t] = 1'b1;
    end

    subtree[PORT_WEST] = region[PORT_EAST] | region[PORT_NORTH] | region[PORT_SOUTH]
                       | region[PORT_LOCAL];
    subtree[PORT_EAST] = region[PORT_WEST] | region[PORT_NORTH] | region[PORT_SOUTH]
                       | region[PORT_LOCAL];
    subtree[PORT_SOUTH] = region[PORT_NORTH] | region[PORT_LOCAL];
    subtree[PORT_NORTH] = region[PORT_SOUTH] | region[PORT_LOCAL];
    subtree[PORT_LOCAL] = region[PORT_EAST] | region[PORT_WEST] | region[PORT_NORTH]
                        | region[PORT_SOUTH] | region[PORT_LOCAL];

    edge_port[PORT_NORTH] = 32'(tile_y) == MESH_Y - 1;
    edge_port[PORT_EAST] = 32'(tile_x) == MESH_X - 1;
    edge_port[PORT_SOUTH] = tile_y == '0;
    edge_port[PORT_WEST] = tile_x == '0;
  end

  // ==========================================================================
  // Design under proof
  // ==========================================================================
  // The router without injection and the register file
  logic                                          regs_ctrl_run;
  logic                                          regs_ctrl_tile_en;
  logic                                          regs_ctrl_flush;
  logic                                          step_req;
  logic                                          step_done;

  logic          [NUM_LINKS-1:0]                 link_tx_valid;
  pb_mesh_flit_t [NUM_LINKS-1:0]                 link_tx_flit;
  logic          [NUM_LINKS-1:0]                 link_tx_credit;
  logic          [NUM_LINKS-1:0]                 link_rx_valid;
  pb_mesh_flit_t [NUM_LINKS-1:0]                 link_rx_flit;
  logic          [NUM_LINKS-1:0]                 link_rx_credit;
  logic          [NUM_LINKS-1:0]                 link_live_out;
  logic          [NUM_LINKS-1:0]                 link_live_in;

  logic                                          inject_input_valid;
  pb_mesh_flit_t                                 inject_input_flit;
  logic                                          input_inject_ready;

  logic          [NUM_PORTS-1:0][MESH_TILES-1:0] switch_region;
  logic          [NUM_LINKS-1:0]                 switch_edge;
  logic          [NUM_PORTS-1:0]                 input_switch_valid;
  logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] input_switch_req;
  pb_mesh_flit_t [NUM_PORTS-1:0]                 input_switch_flit;
  logic          [NUM_PORTS-1:0][ NUM_PORTS-1:0] switch_input_gnt;
  logic          [NUM_PORTS-1:0]                 input_barrier_seen;
  logic          [NUM_PORTS-1:0]                 input_barrier_take;
  logic          [NUM_PORTS-1:0]                 input_idle;
  logic          [NUM_PORTS-1:0]                 input_credit;
  logic          [NUM_PORTS-1:0]                 input_ready;
  logic                                          barrier_input_release;

  logic          [NUM_LINKS-1:0]                 output_switch_ready;
  logic          [NUM_LINKS-1:0]                 switch_output_valid;
  pb_mesh_flit_t [NUM_LINKS-1:0]                 switch_output_flit;
  logic          [NUM_LINKS-1:0]                 output_idle;

  logic          [   STEP_W-1:0]                 barrier_step;
  logic                                          barrier_busy;
  logic                                          barrier_step_done;
  logic                                          barrier_inject_open;
  logic                                          barrier_inject_marker_req;
  logic          [NUM_PORTS-1:0]                 barrier_switch_marker_req;
  logic          [NUM_PORTS-1:0]                 switch_barrier_marker_sent;

  logic                                          eject_switch_ready;
  logic                                          switch_eject_valid;
  pb_mesh_flit_t                                 switch_eject_flit;
  logic                                          eject_barrier_marker;
  logic          [   STEP_W-1:0]                 eject_barrier_marker_step;
  logic                                          eject_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    localparam bit IsLocal = p == PORT_LOCAL;

    pb_mesh_input #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y),
        .PORT  (pb_mesh_port_e'(p))
    ) u_input (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .switch_input_edge          (IsLocal ? 1'b0 : switch_edge[p%NUM_LINKS]),
        .link_rx_valid              (IsLocal ? 1'b0 : link_rx_valid[p%NUM_LINKS]),
        .link_rx_flit               (IsLocal ? '0 : link_rx_flit[p%NUM_LINKS]),
        .link_rx_credit             (input_credit[p]),
        .link_live_in               (IsLocal ? 1'b0 : link_live_in[p%NUM_LINKS]),
        .inject_input_valid         (IsLocal ? inject_input_valid : 1'b0),
        .inject_input_flit          (IsLocal ? inject_input_flit : '0),
        .input_inject_ready         (input_ready[p]),
        .switch_region              (switch_region),
        .input_switch_valid         (input_switch_valid[p]),
        .input_switch_req           (input_switch_req[p]),
        .input_switch_flit          (input_switch_flit[p]),
        .switch_input_gnt           (switch_input_gnt[p]),
        .barrier_step               (barrier_step),
        .barrier_input_release      (barrier_input_release),
        .input_barrier_seen         (input_barrier_seen[p]),
        .input_barrier_take         (input_barrier_take[p]),
        .regs_ctrl_flush            (regs_ctrl_flush),
        .input_regs_err_route       (),
        .input_regs_err_barrier_step(),
        .input_regs_drop            (),
        .input_idle                 (input_idle[p])
    );
  end

  assign link_rx_credit     = input_credit[NUM_LINKS-1:0];
  assign input_inject_ready = input_ready[PORT_LOCAL];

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

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_output
    pb_mesh_output u_output (
        .clk                (clk),
        .rst_n              (rst_n),
        .switch_output_edge (switch_edge[l]),
        .switch_output_valid(switch_output_valid[l]),
        .switch_output_flit (switch_output_flit[l]),
        .output_switch_ready(output_switch_ready[l]),
        .link_tx_valid      (link_tx_valid[l]),
        .link_tx_flit       (link_tx_flit[l]),
        .link_tx_credit     (link_tx_credit[l]),
        .link_live_in       (link_live_in[l]),
        .link_live_out      (link_live_out[l]),
        .regs_ctrl_flush    (regs_ctrl_flush),
        .output_regs_flit   (),
        .output_regs_marker (),
        .output_regs_live   (),
        .output_idle        (output_idle[l])
    );
  end

  pb_mesh_eject u_eject (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .switch_eject_valid       (switch_eject_valid),
      .switch_eject_flit        (switch_eject_flit),
      .eject_switch_ready       (eject_switch_ready),
      .m_axis_evt_tvalid        (),
      .m_axis_evt_tready        (tile_evt_ready),
      .m_axis_evt_tdata         (),
      .regs_ctrl_tile_en        (regs_ctrl_tile_en),
      .regs_ctrl_flush          (regs_ctrl_flush),
      .eject_barrier_marker     (eject_barrier_marker),
      .eject_barrier_marker_step(eject_barrier_marker_step),
      .eject_regs_event         (),
      .eject_regs_sink          (),
      .eject_idle               (eject_idle)
  );

  pb_mesh_barrier u_barrier (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .step_req                      (step_req),
      .step_done                     (step_done),
      .regs_ctrl_run                 (regs_ctrl_run),
      .regs_ctrl_tile_en             (regs_ctrl_tile_en),
      .regs_ctrl_flush               (regs_ctrl_flush),
      .regs_barrier_stop_en          (1'b0),
      .regs_barrier_stop_step        ('0),
      .regs_barrier_step_write       (step_write),
      .regs_barrier_step_wdata       (step_wdata),
      .barrier_regs_busy             (barrier_busy),
      .barrier_step                  (barrier_step),
      .barrier_regs_armed            (),
      .barrier_regs_step_req         (),
      .barrier_regs_step_done        (barrier_step_done),
      .barrier_regs_step_tile_en     (),
      .barrier_regs_sent             (),
      .barrier_regs_err_step_protocol(),
      .barrier_regs_complete         (),
      .barrier_regs_cycles           (),
      .barrier_inject_open           (barrier_inject_open),
      .barrier_inject_marker_req     (barrier_inject_marker_req),
      .inject_barrier_marker_pending (1'b0),
      .input_barrier_seen            (input_barrier_seen),
      .input_barrier_take            (input_barrier_take),
      .switch_edge                   (switch_edge),
      .barrier_switch_marker_req     (barrier_switch_marker_req),
      .switch_barrier_marker_sent    (switch_barrier_marker_sent),
      .eject_barrier_marker          (eject_barrier_marker),
      .eject_barrier_marker_step     (eject_barrier_marker_step),
      .barrier_input_release         (barrier_input_release)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Control, as the recovery procedure allows
  // ==========================================================================
  // From FLUSH until the STEP write the router is in recovery, and the
  // neighbours that have set their own FLUSH send nothing until then.
  logic                 run_q;
  logic                 tile_en_q;
  logic                 flush_q;
  logic                 recovery_q;
  logic [NUM_LINKS-1:0] quiet_q;
  logic [NUM_LINKS-1:0] quiet_prev_q;
  logic                 router_empty;

  assign router_empty = (&input_idle) && (&output_idle) && eject_idle && !inject_input_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q        <= 1'b0;
      tile_en_q    <= 1'b0;
      flush_q      <= 1'b0;
      recovery_q   <= 1'b0;
      quiet_q      <= '0;
      quiet_prev_q <= '0;
    end else begin
      run_q        <= ctrl_run;
      tile_en_q    <= ctrl_tile_en;
      flush_q      <= ctrl_flush;
      recovery_q   <= (recovery_q || ctrl_flush) && !step_write;
      quiet_q      <= step_write ? '0 : quiet_q | ({NUM_LINKS{flush_q}} & neighbour_quiet);
      quiet_prev_q <= quiet_q;
    end
  end

  assign regs_ctrl_run     = run_q;
  assign regs_ctrl_tile_en = tile_en_q;
  assign regs_ctrl_flush   = flush_q;

  // Recovery steps 1 to 3 and 5 to 7, TILE_EN changes and STEP writes
  always_comb begin
    if (rst_n) begin
      assume (!ctrl_flush || flush_q || (!run_q && !barrier_busy && !barrier_step_done));
      assume (ctrl_flush || !flush_q || (router_empty && (&(quiet_prev_q | edge_port))));
      assume (!ctrl_run || (!ctrl_flush && !recovery_q));
      assume (ctrl_tile_en == tile_en_q || (!run_q && !barrier_busy));
      assume (!step_write || (recovery_q && !flush_q && !run_q && !barrier_busy && router_empty));
    end else begin
      assume (!step_write);
    end
  end

  // ==========================================================================
  // Tile handshake
  // ==========================================================================
  logic step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_done_q <= 1'b0;
    else step_done_q <= tile_step_done;
  end

  assign step_done = step_done_q;

  // step_done rises only on a request and falls only once it has ended
  always_comb begin
    assume (step_done_q || !tile_step_done || step_req);
    assume (!step_done_q || tile_step_done || !step_req);
  end

  // ==========================================================================
  // Neighbours
  // ==========================================================================
  // Each neighbour is a router that sends against its own credit count and
  // returns a credit for every flit it took. A fall of its live level is its
  // reset, which lasts long enough to absorb the flits and credits in flight.
  logic [NUM_LINKS-1:0]             live_q;
  logic [NUM_LINKS-1:0]             live_prev_q;
  logic [NUM_LINKS-1:0][  AgeW-1:0] low_age_q;
  logic [NUM_LINKS-1:0][CREDIT_W:0] send_credit_q;
  logic [NUM_LINKS-1:0][ OwedW-1:0] owed_q;
  logic [NUM_LINKS-1:0][STEP_W-1:0] neighbour_step_q;
  logic [NUM_LINKS-1:0]             in_step;
  logic                             broken_q;

  assign link_live_in = live_q;

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_neighbour
    logic [STEP_W-1:0] step_ahead;
    logic              send_marker;

    // A neighbour after a reset passes on flits of any step until the next
    // recovery, otherwise it is at S or has moved on to S + 1
    assign step_ahead = neighbour_step_q[l] - barrier_step;
    assign in_step[l] = broken_q || step_ahead <= STEP_W'(1);

    assign link_rx_valid[l] = neighbour_send[l] && live_q[l] && live_prev_q[l]
                            && link_live_out[l] && send_credit_q[l] != '0 && !edge_port[l]
                            && !quiet_q[l] && in_step[l];

    always_comb begin
      link_rx_flit[l] = neighbour_flit[l];
      link_rx_flit[l].mask = neighbour_flit[l].mask & MaskUsed;
      if (!broken_q) link_rx_flit[l].step = neighbour_step_q[l];
    end

    assign send_marker = link_rx_valid[l] && link_rx_flit[l].kind == FLIT_MARKER;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[l]           <= 1'b0;
        live_prev_q[l]      <= 1'b0;
        low_age_q[l]        <= AgeW'(LiveLowMin);
        send_credit_q[l]    <= (CREDIT_W + 1)'(LINK_DEPTH);
        owed_q[l]           <= '0;
        neighbour_step_q[l] <= '0;
      end else begin
        live_q[l]      <= neighbour_live[l] && !edge_port[l];
        live_prev_q[l] <= live_q[l];
        if (live_q[l]) low_age_q[l] <= '0;
        else if (low_age_q[l] != AgeW'(LiveLowMin)) low_age_q[l] <= low_age_q[l] + 1'b1;

        if (!live_q[l]) begin
          send_credit_q[l] <= (CREDIT_W + 1)'(LINK_DEPTH);
          owed_q[l]        <= '0;
        end else begin
          send_credit_q[l] <= send_credit_q[l] + (CREDIT_W + 1)'(link_rx_credit[l])
                            - (CREDIT_W + 1)'(link_rx_valid[l]);
          owed_q[l] <= owed_q[l] + OwedW'(link_tx_valid[l]) - OwedW'(link_tx_credit[l]);
        end

        if (step_write) neighbour_step_q[l] <= step_wdata;
        else if (!live_q[l] && live_prev_q[l]) neighbour_step_q[l] <= neighbour_step_reload[l];
        else if (send_marker) neighbour_step_q[l] <= neighbour_step_q[l] + 1'b1;
      end
    end

    // A credit goes back no earlier than the cycle after its flit
    assign link_tx_credit[l] = neighbour_credit[l] && owed_q[l] != '0 && live_q[l] && !edge_port[l];

    // Reset of at least four cycles, and the first cycle after it
    always_comb begin
      if (rst_n) assume (!neighbour_live[l] || live_q[l] || low_age_q[l] == AgeW'(LiveLowMin));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) broken_q <= 1'b0;
    else if (step_write) broken_q <= 1'b0;
    else if ((live_prev_q & ~live_q) != '0) broken_q <= 1'b1;
  end

  // ==========================================================================
  // Injection
  // ==========================================================================
  // Events of step S from spikes taken while the handshake is open, then
  // marker(S) behind them. FLUSH discards both.
  logic          inject_events_q;
  logic          inject_marker_q;
  logic          inject_marker;
  logic          inject_take;
  pb_mesh_flit_t inject_build;
  logic          inject_allowed;

  assign inject_marker = inject_flit.kind == FLIT_MARKER;

  always_comb begin
    inject_build = inject_flit;
    inject_build.step = barrier_step;
    inject_build.mask = '0;
    for (int t = 0; t < MeshUsed; t++) inject_build.mask[t] = inject_flit.mask[t];
    if (inject_marker) begin
      inject_build.axon = '0;
      inject_build.mask = '0;
    end
  end

  assign inject_allowed = inject_marker ? inject_marker_q
                                          : (inject_events_q && inject_build.mask != '0);
  assign inject_input_valid = inject_valid && inject_allowed && !flush_q;
  assign inject_input_flit = inject_build;
  assign inject_take = inject_input_valid && input_inject_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_events_q <= 1'b0;
      inject_marker_q <= 1'b0;
    end else if (flush_q || (inject_take && inject_marker)) begin
      inject_events_q <= 1'b0;
      inject_marker_q <= 1'b0;
    end else begin
      if (barrier_inject_open) inject_events_q <= 1'b1;
      if (barrier_inject_marker_req) inject_marker_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Departures
  // ==========================================================================
  // A link copy leaves on its link register, the local copy as it enters
  // ejection
  logic          [NUM_PORTS-1:0] leave;
  pb_mesh_flit_t [NUM_PORTS-1:0] leave_flit;
  logic          [NUM_PORTS-1:0] leave_event;
  logic          [NUM_PORTS-1:0] leave_marker;
  logic                          flow_empty;

  assign leave = {switch_eject_valid && !flush_q, link_tx_valid};
  assign leave_flit = {switch_eject_flit, link_tx_flit};

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_leave
    assign leave_event[o]  = leave[o] && leave_flit[o].kind == FLIT_EVENT;
    assign leave_marker[o] = leave[o] && leave_flit[o].kind == FLIT_MARKER;
  end

  assign flow_empty = (&input_idle) && link_tx_valid == '0;

  // ==========================================================================
  // Watched flits
  // ==========================================================================
  // Two event flits are told apart by the top bits of their axon, which no
  // other flit sets, and the second is not written before the first. Two
  // bits rather than a whole axon keep the solver off the data path.
  function automatic logic watched(pb_mesh_flit_t flit, int w);
    return flit.kind == FLIT_EVENT && flit.axon[AXON_W-1] && flit.axon[AXON_W-2] == w[0];
  endfunction

  logic [NUM_PORTS-1:0] write_flit;
  pb_mesh_flit_t [NUM_PORTS-1:0] write_data;

  assign write_flit = {inject_take, link_rx_valid};
  assign write_data = {inject_input_flit, link_rx_flit};

  logic          [Watched-1:0]                sent_q;
  logic          [Watched-1:0][NUM_PORTS-1:0] start;
  logic          [Watched-1:0][   PORT_W-1:0] input_q;
  pb_mesh_flit_t [Watched-1:0]                flit_q;
  logic          [Watched-1:0][NUM_PORTS-1:0] route;
  logic          [Watched-1:0][NUM_PORTS-1:0] left_q;
  logic          [Watched-1:0][NUM_PORTS-1:0] excused_q;
  logic          [Watched-1:0][NUM_PORTS-1:0] leave_watched;

  for (genvar w = 0; w < Watched; w++) begin : g_watch
    logic          [NUM_PORTS-1:0] drop;
    pb_mesh_flit_t [NUM_PORTS-1:0] expected;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_start
      assign start[w][p] = write_flit[p] && watched(write_data[p], w);
    end

    always_comb begin
      if (rst_n) begin
        m_watch_once :
        assume ((start[w] & (start[w] - 1'b1)) == '0 && (!sent_q[w] || start[w] == '0));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sent_q[w] <= 1'b0;
      else if (start[w] != '0) sent_q[w] <= 1'b1;
    end

    always_ff @(posedge clk) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (start[w][p]) begin
          input_q[w] <= PORT_W'(p);
          flit_q[w]  <= write_data[p];
        end
      end
    end

    // Cut by the input's subtree, then by each output's region
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_route
      always_comb begin
        expected[o] = flit_q[w];
        expected[o].mask = flit_q[w].mask & subtree[input_q[w]] & region[o];
      end

      assign route[w][o] = expected[o].mask != '0;
      assign leave_watched[w][o] = leave[o] && watched(leave_flit[o], w);

      a_flow_on_route :
      assert property (@(posedge clk) !rst_n || !leave_watched[w][o] || (sent_q[w] && route[w][o]));

      a_flow_copy :
      assert property (@(posedge clk) !rst_n || !leave_watched[w][o] || leave_flit[o] == expected[o]);

      a_flow_once :
      assert property (@(posedge clk) !rst_n || !leave_watched[w][o] || !left_q[w][o]);

      a_flow_delivered :
      assert property (@(posedge clk) !rst_n || !sent_q[w] || !flow_empty
          || left_q[w][o] == route[w][o] || excused_q[w][o]);
    end

    // FLUSH, or a neighbour going not live, drops what it finds
    always_comb begin
      drop = '0;
      if (flush_q) drop = '1;
      for (int l = 0; l < NUM_LINKS; l++) begin
        if (!live_q[l] && !edge_port[l]) begin
          drop[l] = 1'b1;
          if (input_q[w] == PORT_W'(l)) drop = '1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        left_q[w]    <= '0;
        excused_q[w] <= '0;
      end else begin
        left_q[w] <= left_q[w] | leave_watched[w];
        if (sent_q[w]) excused_q[w] <= excused_q[w] | drop;
      end
    end
  end

  // The second follows the first
  always_comb begin
    if (rst_n) begin
      m_watch_after : assume (start[1] == '0 || sent_q[0] || start[0] != '0);
    end
  end

  // ==========================================================================
  // Order within one input and output
  // ==========================================================================
  logic same_input;

  assign same_input = sent_q[0] && sent_q[1] && input_q[0] == input_q[1];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_order
    a_flow_order :
    assert property (@(posedge clk) !rst_n || !leave_watched[1][o] || !same_input
        || !route[0][o] || excused_q[0][o] || left_q[0][o]);
  end

  // ==========================================================================
  // Steps around the marker
  // ==========================================================================
  // Followed from the last STEP write or FLUSH, while no neighbour has been
  // reset since the last recovery
  logic [NUM_PORTS-1:0]             marker_left_q;
  logic [NUM_PORTS-1:0][STEP_W-1:0] marker_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_left_q <= '0;
    end else if (flush_q || step_write) begin
      marker_left_q <= '0;
    end else begin
      marker_left_q <= marker_left_q | leave_marker;
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (leave_marker[o]) marker_step_q[o] <= leave_flit[o].step;
    end
  end

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_marker
    a_marker_closes_step :
    assert property (@(posedge clk) !rst_n || broken_q || !leave_event[o] || !marker_left_q[o]
        || leave_flit[o].step != marker_step_q[o]);

    a_marker_opens_step :
    assert property (@(posedge clk) !rst_n || broken_q || !leave_event[o]
        || leave_flit[o].step != barrier_step + 1'b1
        || (marker_left_q[o] && marker_step_q[o] == barrier_step));
  end

  // ==========================================================================
  // Covers
  // ==========================================================================
  logic [NUM_PORTS-1:0] multicast;
  logic [NUM_PORTS-1:0] next_step_leave;

  assign multicast = route[0];

  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_next_step
    assign next_step_leave[o] = leave_event[o] && marker_left_q[o]
                              && leave_flit[o].step == marker_step_q[o] + 1'b1;
  end

  c_watch_link :
  cover property (@(posedge clk) rst_n && leave_watched[0][NUM_LINKS-1:0] != '0);

  c_watch_local :
  cover property (@(posedge clk) rst_n && leave_watched[0][PORT_LOCAL]);

  c_watch_multicast_delivered :
  cover property (@(posedge clk) rst_n && sent_q[0] && flow_empty && (multicast & (multicast - 1'b1)) != '0
      && left_q[0] == multicast && (excused_q[0] & multicast) == '0);

  c_order_pair :
  cover property (@(posedge clk) rst_n && same_input && (leave_watched[1] & left_q[0]) != '0);

  c_next_step_after_marker :
  cover property (@(posedge clk) rst_n && !broken_q && next_step_leave != '0);

  c_recovery :
  cover property (@(posedge clk) rst_n && step_write);

endmodule
