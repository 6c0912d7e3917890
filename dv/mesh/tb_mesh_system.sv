// ============================================================================
// tb_mesh_system.sv : neuron engines on a mesh of routers
// ============================================================================

module tb_mesh_system
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 1
) (
    input logic clk,
    input logic rst_n,

    // Tile that the three host ports reach
    input logic [2*COORD_W-1:0] host_tile,

    // Neuron engine table port
    input  logic [ 3:0] s_axi_awid,
    input  logic [19:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 3:0] s_axi_bid,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [ 3:0] s_axi_arid,
    input  logic [19:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [ 3:0] s_axi_rid,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready,

    // Neuron engine registers
    input  logic        core_apb_psel,
    input  logic        core_apb_penable,
    input  logic        core_apb_pwrite,
    input  logic [11:0] core_apb_paddr,
    input  logic [31:0] core_apb_pwdata,
    output logic [31:0] core_apb_prdata,
    output logic        core_apb_pready,
    output logic        core_apb_pslverr,

    // Router registers
    input  logic        mesh_apb_psel,
    input  logic        mesh_apb_penable,
    input  logic        mesh_apb_pwrite,
    input  logic [16:0] mesh_apb_paddr,
    input  logic [31:0] mesh_apb_pwdata,
    output logic [31:0] mesh_apb_prdata,
    output logic        mesh_apb_pready,
    output logic        mesh_apb_pslverr
);

  // ==========================================================================
  // Mesh size
  // ==========================================================================
  localparam int unsigned TILES = MESH_X * MESH_Y;

  // ==========================================================================
  // Tile streams and handshakes, visible to the testbench
  // ==========================================================================
  logic          [TILES-1:0]                core_router_spk_tvalid;
  logic          [TILES-1:0]                router_core_spk_tready;
  logic          [TILES-1:0][ STREAM_W-1:0] core_router_spk_tdata;
  logic          [TILES-1:0]                router_core_evt_tvalid;
  logic          [TILES-1:0]                core_router_evt_tready;
  logic          [TILES-1:0][ STREAM_W-1:0] router_core_evt_tdata;
  logic          [TILES-1:0]                router_core_step_req;
  logic          [TILES-1:0]                core_router_step_done;

  // ==========================================================================
  // Links, indexed by the sending tile and its output port
  // ==========================================================================
  logic          [TILES-1:0][NUM_LINKS-1:0] router_link_valid;
  pb_mesh_flit_t [TILES-1:0][NUM_LINKS-1:0] router_link_flit;
  logic          [TILES-1:0][NUM_LINKS-1:0] router_link_credit;
  logic          [TILES-1:0][NUM_LINKS-1:0] router_link_live;

  // ==========================================================================
  // Host port returns, one per tile
  // ==========================================================================
  logic          [TILES-1:0]                core_host_awready;
  logic          [TILES-1:0]                core_host_wready;
  logic          [TILES-1:0][          3:0] core_host_bid;
  logic          [TILES-1:0][          1:0] core_host_bresp;
  logic          [TILES-1:0]                core_host_bvalid;
  logic          [TILES-1:0]                core_host_arready;
  logic          [TILES-1:0][          3:0] core_host_rid;
  logic          [TILES-1:0][         63:0] core_host_rdata;
  logic          [TILES-1:0][          1:0] core_host_rresp;
  logic          [TILES-1:0]                core_host_rlast;
  logic          [TILES-1:0]                core_host_rvalid;
  logic          [TILES-1:0][         31:0] core_host_prdata;
  logic          [TILES-1:0]                core_host_pready;
  logic          [TILES-1:0]                core_host_pslverr;
  logic          [TILES-1:0][         31:0] router_host_prdata;
  logic          [TILES-1:0]                router_host_pready;
  logic          [TILES-1:0]                router_host_pslverr;

  assign s_axi_awready    = core_host_awready[host_tile];
  assign s_axi_wready     = core_host_wready[host_tile];
  assign s_axi_bid        = core_host_bid[host_tile];
  assign s_axi_bresp      = core_host_bresp[host_tile];
  assign s_axi_bvalid     = core_host_bvalid[host_tile];
  assign s_axi_arready    = core_host_arready[host_tile];
  assign s_axi_rid        = core_host_rid[host_tile];
  assign s_axi_rdata      = core_host_rdata[host_tile];
  assign s_axi_rresp      = core_host_rresp[host_tile];
  assign s_axi_rlast      = core_host_rlast[host_tile];
  assign s_axi_rvalid     = core_host_rvalid[host_tile];
  assign core_apb_prdata  = core_host_prdata[host_tile];
  assign core_apb_pready  = core_host_pready[host_tile];
  assign core_apb_pslverr = core_host_pslverr[host_tile];
  assign mesh_apb_prdata  = router_host_prdata[host_tile];
  assign mesh_apb_pready  = router_host_pready[host_tile];
  assign mesh_apb_pslverr = router_host_pslverr[host_tile];

  // ==========================================================================
  // Tiles
  // ==========================================================================
  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    localparam int unsigned X = tile % MESH_X;
    localparam int unsigned Y = tile / MESH_X;

    logic                          host_selected;
    logic          [NUM_LINKS-1:0] link_rx_valid;
    pb_mesh_flit_t [NUM_LINKS-1:0] link_rx_flit;
    logic          [NUM_LINKS-1:0] link_tx_credit;
    logic          [NUM_LINKS-1:0] link_live_in;
    logic          [  COORD_W-1:0] tile_x;
    logic          [  COORD_W-1:0] tile_y;

    assign host_selected = (host_tile == (2 * COORD_W)'(tile));
    assign tile_x        = COORD_W'(X);
    assign tile_y        = COORD_W'(Y);

    // Neighbour links
    // The neighbour's port facing this tile is the opposite one, two ports
    // further round N, E, S, W. Ports at the mesh edge see zeros.
    for (genvar port = 0; port < NUM_LINKS; port++) begin : g_port
      localparam int NEIGHBOUR_X = int'(X) + ((port == PORT_EAST) ? 1 : 0) - ((port == PORT_WEST) ? 1 : 0);
      localparam int NEIGHBOUR_Y = int'(Y) + ((port == PORT_NORTH) ? 1 : 0) - ((port == PORT_SOUTH) ? 1 : 0);
      localparam bit INSIDE = (NEIGHBOUR_X >= 0) && (NEIGHBOUR_X < int'(MESH_X)) &&
          (NEIGHBOUR_Y >= 0) && (NEIGHBOUR_Y < int'(MESH_Y));
      localparam int unsigned OPPOSITE = (port + 2) % NUM_LINKS;

      if (INSIDE) begin : g_inside
        localparam int unsigned NEIGHBOUR = NEIGHBOUR_Y * MESH_X + NEIGHBOUR_X;

        assign link_rx_valid[port]  = router_link_valid[NEIGHBOUR][OPPOSITE];
        assign link_rx_flit[port]   = router_link_flit[NEIGHBOUR][OPPOSITE];
        assign link_tx_credit[port] = router_link_credit[NEIGHBOUR][OPPOSITE];
        assign link_live_in[port]   = router_link_live[NEIGHBOUR][OPPOSITE];
      end else begin : g_edge
        assign link_rx_valid[port]  = 1'b0;
        assign link_rx_flit[port]   = '0;
        assign link_tx_credit[port] = 1'b0;
        assign link_live_in[port]   = 1'b0;
      end
    end

    // Neuron engine
    pb_core u_core (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axis_evt_tvalid(router_core_evt_tvalid[tile]),
        .s_axis_evt_tready(core_router_evt_tready[tile]),
        .s_axis_evt_tdata (router_core_evt_tdata[tile]),
        .m_axis_spk_tvalid(core_router_spk_tvalid[tile]),
        .m_axis_spk_tready(router_core_spk_tready[tile]),
        .m_axis_spk_tdata (core_router_spk_tdata[tile]),
        .s_axi_awid       (s_axi_awid),
        .s_axi_awaddr     (s_axi_awaddr),
        .s_axi_awlen      (s_axi_awlen),
        .s_axi_awsize     (s_axi_awsize),
        .s_axi_awburst    (s_axi_awburst),
        .s_axi_awvalid    (s_axi_awvalid & host_selected),
        .s_axi_awready    (core_host_awready[tile]),
        .s_axi_wdata      (s_axi_wdata),
        .s_axi_wstrb      (s_axi_wstrb),
        .s_axi_wlast      (s_axi_wlast),
        .s_axi_wvalid     (s_axi_wvalid & host_selected),
        .s_axi_wready     (core_host_wready[tile]),
        .s_axi_bid        (core_host_bid[tile]),
        .s_axi_bresp      (core_host_bresp[tile]),
        .s_axi_bvalid     (core_host_bvalid[tile]),
        .s_axi_bready     (s_axi_bready & host_selected),
        .s_axi_arid       (s_axi_arid),
        .s_axi_araddr     (s_axi_araddr),
        .s_axi_arlen      (s_axi_arlen),
        .s_axi_arsize     (s_axi_arsize),
        .s_axi_arburst    (s_axi_arburst),
        .s_axi_arvalid    (s_axi_arvalid & host_selected),
        .s_axi_arready    (core_host_arready[tile]),
        .s_axi_rid        (core_host_rid[tile]),
        .s_axi_rdata      (core_host_rdata[tile]),
        .s_axi_rresp      (core_host_rresp[tile]),
        .s_axi_rlast      (core_host_rlast[tile]),
        .s_axi_rvalid     (core_host_rvalid[tile]),
        .s_axi_rready     (s_axi_rready & host_selected),
        .s_apb_psel       (core_apb_psel & host_selected),
        .s_apb_penable    (core_apb_penable),
        .s_apb_pwrite     (core_apb_pwrite),
        .s_apb_paddr      (core_apb_paddr),
        .s_apb_pwdata     (core_apb_pwdata),
        .s_apb_prdata     (core_host_prdata[tile]),
        .s_apb_pready     (core_host_pready[tile]),
        .s_apb_pslverr    (core_host_pslverr[tile]),
        .step_req         (router_core_step_req[tile]),
        .step_done        (core_router_step_done[tile])
    );

    // Router
    pb_mesh_router #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y)
    ) u_router (
        .clk              (clk),
        .rst_n            (rst_n),
        .tile_x           (tile_x),
        .tile_y           (tile_y),
        .s_axis_spk_tvalid(core_router_spk_tvalid[tile]),
        .s_axis_spk_tready(router_core_spk_tready[tile]),
        .s_axis_spk_tdata (core_router_spk_tdata[tile]),
        .m_axis_evt_tvalid(router_core_evt_tvalid[tile]),
        .m_axis_evt_tready(core_router_evt_tready[tile]),
        .m_axis_evt_tdata (router_core_evt_tdata[tile]),
        .link_tx_valid    (router_link_valid[tile]),
        .link_tx_flit     (router_link_flit[tile]),
        .link_tx_credit   (link_tx_credit),
        .link_rx_valid    (link_rx_valid),
        .link_rx_flit     (link_rx_flit),
        .link_rx_credit   (router_link_credit[tile]),
        .link_live_out    (router_link_live[tile]),
        .link_live_in     (link_live_in),
        .s_apb_psel       (mesh_apb_psel & host_selected),
        .s_apb_penable    (mesh_apb_penable),
        .s_apb_pwrite     (mesh_apb_pwrite),
        .s_apb_paddr      (mesh_apb_paddr),
        .s_apb_pwdata     (mesh_apb_pwdata),
        .s_apb_prdata     (router_host_prdata[tile]),
        .s_apb_pready     (router_host_pready[tile]),
        .s_apb_pslverr    (router_host_pslverr[tile]),
        .step_req         (router_core_step_req[tile]),
        .step_done        (core_router_step_done[tile])
    );

    tb_mesh_evt_chk #(
        .TILE(tile)
    ) u_evt_chk (
        .clk       (clk),
        .rst_n     (rst_n),
        .evt_tvalid(router_core_evt_tvalid[tile]),
        .evt_tready(core_router_evt_tready[tile]),
        .evt_tdata (router_core_evt_tdata[tile])
    );
  end

endmodule
