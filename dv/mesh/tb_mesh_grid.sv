// ============================================================================
// tb_mesh_grid.sv : routers wired into a mesh with tile models
// ============================================================================

module tb_mesh_grid
  import pb_mesh_pkg::*;
#(
    parameter  int unsigned MESH_X      = 3,
    parameter  int unsigned MESH_Y      = 3,
    localparam int unsigned TILES       = MESH_X * MESH_Y,
    localparam int unsigned TILE_W      = $clog2(MESH_TILES),
    localparam int unsigned APB_ADDR_W  = 17,
    localparam int unsigned MESH_ADDR_W = APB_ADDR_W + TILE_W
) (
    input logic             clk,
    input logic [TILES-1:0] router_rst_n,
    input logic [TILES-1:0] tile_rst_n,

    // APB of every router, tile number above the router's address
    input  logic                   s_apb_psel,
    input  logic                   s_apb_penable,
    input  logic                   s_apb_pwrite,
    input  logic [MESH_ADDR_W-1:0] s_apb_paddr,
    input  logic [           31:0] s_apb_pwdata,
    output logic [           31:0] s_apb_prdata,
    output logic                   s_apb_pready,
    output logic                   s_apb_pslverr,

    // Tile model settings, 8 or 16 bits per tile
    input logic [ TILES*8-1:0] spike_stall,
    input logic [ TILES*8-1:0] event_stall,
    input logic [   TILES-1:0] event_block,
    input logic [ TILES*8-1:0] phase_cycles,
    input logic [   TILES-1:0] contract_check,
    input logic [   TILES-1:0] step_load,
    input logic [  STEP_W-1:0] step_load_value,
    input logic [TILES*16-1:0] spike_tail,

    // Ports of a tile driven by the test instead of its model or neighbours
    input logic          [    TILES-1:0] spike_force,
    input logic                          spike_force_tvalid,
    input logic          [ STREAM_W-1:0] spike_force_tdata,
    input logic          [    TILES-1:0] link_force,
    input logic          [NUM_LINKS-1:0] link_force_rx_valid,
    input pb_mesh_flit_t                 link_force_rx_flit,
    input logic          [NUM_LINKS-1:0] link_force_tx_credit,
    input logic          [NUM_LINKS-1:0] link_force_live_in,
    input logic                          link_check,

    output logic [     31:0] cycle,
    output logic [TILES-1:0] step_req,
    output logic [TILES-1:0] step_done,
    output logic [TILES-1:0] spk_tvalid,
    output logic [TILES-1:0] spk_tready,
    output logic [TILES-1:0] evt_tvalid,
    output logic [TILES-1:0] evt_tready
);

  // ==========================================================================
  // Geometry
  // ==========================================================================
  function automatic int neighbour_of(int tile, int port);
    int x = tile % MESH_X;
    int y = tile / MESH_X;
    case (port)
      PORT_NORTH: return (y + 1 < MESH_Y) ? tile + MESH_X : -1;
      PORT_EAST:  return (x + 1 < MESH_X) ? tile + 1 : -1;
      PORT_SOUTH: return (y > 0) ? tile - MESH_X : -1;
      default:    return (x > 0) ? tile - 1 : -1;
    endcase
  endfunction

  function automatic logic [MESH_TILES-1:0] region_of(int tile, int port);
    logic [MESH_TILES-1:0] region = '0;
    int x = tile % MESH_X;
    int y = tile / MESH_X;
    for (int other = 0; other < TILES; other++) begin
      int ox = other % MESH_X;
      int oy = other / MESH_X;
      case (port)
        PORT_NORTH: region[other] = ox == x && oy > y;
        PORT_EAST:  region[other] = ox > x;
        PORT_SOUTH: region[other] = ox == x && oy < y;
        PORT_WEST:  region[other] = ox < x;
        default:    region[other] = ox == x && oy == y;
      endcase
    end
    return region;
  endfunction

  // N and S face each other, and so do E and W
  function automatic int opposite_of(int port);
    return (port + 2) % NUM_LINKS;
  endfunction

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Router ports, by tile
  // ==========================================================================
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_tx_valid;
  pb_mesh_flit_t [ TILES-1:0][NUM_LINKS-1:0]       link_tx_flit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_tx_credit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_rx_valid;
  pb_mesh_flit_t [ TILES-1:0][NUM_LINKS-1:0]       link_rx_flit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_rx_credit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_live_out;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       link_live_in;

  logic          [ TILES-1:0][NUM_LINKS-1:0]       wire_rx_valid;
  pb_mesh_flit_t [ TILES-1:0][NUM_LINKS-1:0]       wire_rx_flit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       wire_tx_credit;
  logic          [ TILES-1:0][NUM_LINKS-1:0]       wire_live_in;

  logic          [ TILES-1:0]                      router_spk_tvalid;
  logic          [ TILES-1:0][ STREAM_W-1:0]       router_spk_tdata;
  logic          [ TILES-1:0][ STREAM_W-1:0]       tile_spk_tdata;
  logic          [ TILES-1:0][ STREAM_W-1:0]       evt_tdata;

  logic          [ TILES-1:0]                      apb_psel;
  logic          [ TILES-1:0][         31:0]       apb_prdata;
  logic          [ TILES-1:0]                      apb_pready;
  logic          [ TILES-1:0]                      apb_pslverr;

  logic          [ TILES-1:0][NUM_LINKS-1:0][31:0] link_event_count;
  logic          [ TILES-1:0][NUM_LINKS-1:0][31:0] link_marker_count;

  // ==========================================================================
  // APB decode
  // ==========================================================================
  logic          [TILE_W-1:0]                      apb_tile;
  logic                                            apb_hit;

  assign apb_tile = s_apb_paddr[MESH_ADDR_W-1:APB_ADDR_W];
  assign apb_hit  = 32'(apb_tile) < TILES;

  always_comb begin
    s_apb_prdata  = '0;
    s_apb_pready  = s_apb_psel && s_apb_penable;
    s_apb_pslverr = 1'b1;
    if (apb_hit) begin
      s_apb_prdata  = apb_prdata[apb_tile];
      s_apb_pready  = apb_pready[apb_tile];
      s_apb_pslverr = apb_pslverr[apb_tile];
    end
  end

  // ==========================================================================
  // Tiles
  // ==========================================================================
  for (genvar t = 0; t < TILES; t++) begin : g_tile
    localparam int X = t % MESH_X;
    localparam int Y = t / MESH_X;

    assign apb_psel[t] = s_apb_psel && 32'(apb_tile) == t;

    // Links, edge inputs tied low
    for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
      localparam int NEIGHBOUR = neighbour_of(t, l);
      localparam int FACING = opposite_of(l);

      if (NEIGHBOUR >= 0) begin : g_wired
        assign wire_rx_valid[t][l]  = link_tx_valid[NEIGHBOUR][FACING];
        assign wire_rx_flit[t][l]   = link_tx_flit[NEIGHBOUR][FACING];
        assign wire_tx_credit[t][l] = link_rx_credit[NEIGHBOUR][FACING];
        assign wire_live_in[t][l]   = link_live_out[NEIGHBOUR][FACING];
      end else begin : g_edge
        assign wire_rx_valid[t][l]  = 1'b0;
        assign wire_rx_flit[t][l]   = '0;
        assign wire_tx_credit[t][l] = 1'b0;
        assign wire_live_in[t][l]   = 1'b0;
      end

      assign link_rx_valid[t][l]  = link_force[t] ? link_force_rx_valid[l] : wire_rx_valid[t][l];
      assign link_rx_flit[t][l]   = link_force[t] ? link_force_rx_flit : wire_rx_flit[t][l];
      assign link_tx_credit[t][l] = link_force[t] ? link_force_tx_credit[l] : wire_tx_credit[t][l];
      assign link_live_in[t][l]   = link_force[t] ? link_force_live_in[l] : wire_live_in[t][l];

      // Flits sent, for throughput
      initial begin
        link_event_count[t][l]  = '0;
        link_marker_count[t][l] = '0;
      end
      always @(posedge clk) begin
        if (link_tx_valid[t][l] && link_tx_flit[t][l].kind == FLIT_EVENT) begin
          link_event_count[t][l] <= link_event_count[t][l] + 1;
        end
        if (link_tx_valid[t][l] && link_tx_flit[t][l].kind == FLIT_MARKER) begin
          link_marker_count[t][l] <= link_marker_count[t][l] + 1;
        end
      end

      if (NEIGHBOUR >= 0) begin : g_check
        tb_mesh_link_chk #(
            .TILE  (t),
            .PORT  (l),
            .REGION(region_of(t, l))
        ) u_link_chk (
            .clk          (clk),
            .enable       (link_check && !link_force[t] && !link_force[NEIGHBOUR]),
            .sender_live  (link_live_out[t][l]),
            .receiver_live(link_live_out[NEIGHBOUR][FACING]),
            .link_valid   (link_tx_valid[t][l]),
            .link_flit    (link_tx_flit[t][l]),
            .link_credit  (link_rx_credit[NEIGHBOUR][FACING])
        );
      end
    end

    pb_mesh_router #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_router (
        .clk              (clk),
        .rst_n            (router_rst_n[t]),
        .tile_x           (COORD_W'(X)),
        .tile_y           (COORD_W'(Y)),
        .s_axis_spk_tvalid(router_spk_tvalid[t]),
        .s_axis_spk_tready(spk_tready[t]),
        .s_axis_spk_tdata (router_spk_tdata[t]),
        .m_axis_evt_tvalid(evt_tvalid[t]),
        .m_axis_evt_tready(evt_tready[t]),
        .m_axis_evt_tdata (evt_tdata[t]),
        .link_tx_valid    (link_tx_valid[t]),
        .link_tx_flit     (link_tx_flit[t]),
        .link_tx_credit   (link_tx_credit[t]),
        .link_rx_valid    (link_rx_valid[t]),
        .link_rx_flit     (link_rx_flit[t]),
        .link_rx_credit   (link_rx_credit[t]),
        .link_live_out    (link_live_out[t]),
        .link_live_in     (link_live_in[t]),
        .s_apb_psel       (apb_psel[t]),
        .s_apb_penable    (s_apb_penable),
        .s_apb_pwrite     (s_apb_pwrite),
        .s_apb_paddr      (s_apb_paddr[APB_ADDR_W-1:0]),
        .s_apb_pwdata     (s_apb_pwdata),
        .s_apb_prdata     (apb_prdata[t]),
        .s_apb_pready     (apb_pready[t]),
        .s_apb_pslverr    (apb_pslverr[t]),
        .step_req         (step_req[t]),
        .step_done        (step_done[t])
    );

    tb_mesh_evt_chk #(
        .TILE(t)
    ) u_evt_chk (
        .clk       (clk),
        .rst_n     (router_rst_n[t]),
        .evt_tvalid(evt_tvalid[t]),
        .evt_tready(evt_tready[t]),
        .evt_tdata (evt_tdata[t])
    );

    // Spike port, from the model or the test
    assign router_spk_tvalid[t] = spike_force[t] ? spike_force_tvalid : spk_tvalid[t];
    assign router_spk_tdata[t]  = spike_force[t] ? spike_force_tdata : tile_spk_tdata[t];

    tb_mesh_tile #(
        .TILE(t)
    ) u_tile (
        .clk              (clk),
        .rst_n            (tile_rst_n[t]),
        .cycle            (cycle),
        .spike_stall      (spike_stall[t*8+:8]),
        .event_stall      (event_stall[t*8+:8]),
        .event_block      (event_block[t]),
        .phase_cycles     (phase_cycles[t*8+:8]),
        .contract_check   (contract_check[t]),
        .step_load        (step_load[t]),
        .step_load_value  (step_load_value),
        .spike_tail       (spike_tail[t*16+:16]),
        .step_req         (step_req[t]),
        .step_done        (step_done[t]),
        .m_axis_spk_tvalid(spk_tvalid[t]),
        .m_axis_spk_tready(spk_tready[t] && !spike_force[t]),
        .m_axis_spk_tdata (tile_spk_tdata[t]),
        .s_axis_evt_tvalid(evt_tvalid[t]),
        .s_axis_evt_tready(evt_tready[t]),
        .s_axis_evt_tdata (evt_tdata[t])
    );
  end

endmodule
