// ============================================================================
// tb_plast_tile.sv : neuron engine and plasticity engine in one tile
// ============================================================================

module tb_plast_tile (
    input logic clk,
    input logic core_rst_n,
    input logic plast_rst_n,
    input logic plast_axi_rst_n,

    // Neuron engine event ingress
    input  logic        s_axis_evt_tvalid,
    output logic        s_axis_evt_tready,
    input  logic [31:0] s_axis_evt_tdata,

    // Neuron engine spike egress
    output logic        m_axis_spk_tvalid,
    input  logic        m_axis_spk_tready,
    output logic [31:0] m_axis_spk_tdata,

    // Table port owner, high for the host port
    input logic host_axi_select,

    // Host port onto the neuron engine's table port
    input  logic [ 3:0] host_axi_awid,
    input  logic [19:0] host_axi_awaddr,
    input  logic [ 7:0] host_axi_awlen,
    input  logic [ 2:0] host_axi_awsize,
    input  logic [ 1:0] host_axi_awburst,
    input  logic        host_axi_awvalid,
    output logic        host_axi_awready,
    input  logic [63:0] host_axi_wdata,
    input  logic [ 7:0] host_axi_wstrb,
    input  logic        host_axi_wlast,
    input  logic        host_axi_wvalid,
    output logic        host_axi_wready,
    output logic [ 3:0] host_axi_bid,
    output logic [ 1:0] host_axi_bresp,
    output logic        host_axi_bvalid,
    input  logic        host_axi_bready,
    input  logic [ 3:0] host_axi_arid,
    input  logic [19:0] host_axi_araddr,
    input  logic [ 7:0] host_axi_arlen,
    input  logic [ 2:0] host_axi_arsize,
    input  logic [ 1:0] host_axi_arburst,
    input  logic        host_axi_arvalid,
    output logic        host_axi_arready,
    output logic [ 3:0] host_axi_rid,
    output logic [63:0] host_axi_rdata,
    output logic [ 1:0] host_axi_rresp,
    output logic        host_axi_rlast,
    output logic        host_axi_rvalid,
    input  logic        host_axi_rready,

    // Neuron engine registers
    input  logic        core_apb_psel,
    input  logic        core_apb_penable,
    input  logic        core_apb_pwrite,
    input  logic [11:0] core_apb_paddr,
    input  logic [31:0] core_apb_pwdata,
    output logic [31:0] core_apb_prdata,
    output logic        core_apb_pready,
    output logic        core_apb_pslverr,

    // Plasticity engine registers
    input  logic        plast_apb_psel,
    input  logic        plast_apb_penable,
    input  logic        plast_apb_pwrite,
    input  logic [19:0] plast_apb_paddr,
    input  logic [31:0] plast_apb_pwdata,
    output logic [31:0] plast_apb_prdata,
    output logic        plast_apb_pready,
    output logic        plast_apb_pslverr,

    // Shared timestep barrier
    input  logic step_req,
    output logic core_step_done,
    output logic plast_step_done
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned STREAM_W = pb_pkg::STREAM_W;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned CORE_ADDR_W = 20;
  localparam int unsigned PLAST_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned COUNT_W = 10;

  // ==========================================================================
  // Taps, whose readies the test watches
  // ==========================================================================
  logic                    bcast_plast_pre_tvalid;
  logic                    plast_bcast_pre_tready;
  logic [    STREAM_W-1:0] bcast_plast_pre_tdata;
  logic                    bcast_plast_post_tvalid;
  logic                    plast_bcast_post_tready;
  logic [    STREAM_W-1:0] bcast_plast_post_tdata;

  // ==========================================================================
  // Plasticity engine master
  // ==========================================================================
  logic [    AXI_ID_W-1:0] plast_arb_awid;
  logic [PLAST_ADDR_W-1:0] plast_arb_awaddr;
  logic [             7:0] plast_arb_awlen;
  logic [             2:0] plast_arb_awsize;
  logic [             1:0] plast_arb_awburst;
  logic                    plast_arb_awvalid;
  logic                    arb_plast_awready;
  logic [  AXI_DATA_W-1:0] plast_arb_wdata;
  logic [  AXI_STRB_W-1:0] plast_arb_wstrb;
  logic                    plast_arb_wlast;
  logic                    plast_arb_wvalid;
  logic                    arb_plast_wready;
  logic                    arb_plast_bvalid;
  logic                    plast_arb_bready;
  logic [    AXI_ID_W-1:0] plast_arb_arid;
  logic [PLAST_ADDR_W-1:0] plast_arb_araddr;
  logic [             7:0] plast_arb_arlen;
  logic [             2:0] plast_arb_arsize;
  logic [             1:0] plast_arb_arburst;
  logic                    plast_arb_arvalid;
  logic                    arb_plast_arready;
  logic                    arb_plast_rvalid;
  logic                    plast_arb_rready;

  // ==========================================================================
  // Neuron engine table port
  // ==========================================================================
  logic [    AXI_ID_W-1:0] arb_core_awid;
  logic [ CORE_ADDR_W-1:0] arb_core_awaddr;
  logic [             7:0] arb_core_awlen;
  logic [             2:0] arb_core_awsize;
  logic [             1:0] arb_core_awburst;
  logic                    arb_core_awvalid;
  logic                    core_arb_awready;
  logic [  AXI_DATA_W-1:0] arb_core_wdata;
  logic [  AXI_STRB_W-1:0] arb_core_wstrb;
  logic                    arb_core_wlast;
  logic                    arb_core_wvalid;
  logic                    core_arb_wready;
  logic [    AXI_ID_W-1:0] core_arb_bid;
  logic [             1:0] core_arb_bresp;
  logic                    core_arb_bvalid;
  logic                    arb_core_bready;
  logic [    AXI_ID_W-1:0] arb_core_arid;
  logic [ CORE_ADDR_W-1:0] arb_core_araddr;
  logic [             7:0] arb_core_arlen;
  logic [             2:0] arb_core_arsize;
  logic [             1:0] arb_core_arburst;
  logic                    arb_core_arvalid;
  logic                    core_arb_arready;
  logic [    AXI_ID_W-1:0] core_arb_rid;
  logic [  AXI_DATA_W-1:0] core_arb_rdata;
  logic [             1:0] core_arb_rresp;
  logic                    core_arb_rlast;
  logic                    core_arb_rvalid;
  logic                    arb_core_rready;

  // ==========================================================================
  // Broadcast of the neuron engine's streams
  // ==========================================================================
  // A beat goes to a tap in the first cycle it is offered, whether or not the
  // neuron engine or the spike receiver takes it then, and only once however
  // long it waits. The waiting flags are on the engine's reset: its taps take
  // nothing while it is low and in the first cycle after, so a beat that is
  // offered across that reset still reaches the engine at most once.
  logic                    evt_waiting_q;
  logic                    spk_waiting_q;

  always_ff @(posedge clk or negedge plast_rst_n) begin
    if (!plast_rst_n) begin
      evt_waiting_q <= 1'b0;
      spk_waiting_q <= 1'b0;
    end else begin
      evt_waiting_q <= s_axis_evt_tvalid & ~s_axis_evt_tready;
      spk_waiting_q <= m_axis_spk_tvalid & ~m_axis_spk_tready;
    end
  end

  assign bcast_plast_pre_tvalid = s_axis_evt_tvalid & ~evt_waiting_q;
  assign bcast_plast_pre_tdata = s_axis_evt_tdata;
  assign bcast_plast_post_tvalid = m_axis_spk_tvalid & ~spk_waiting_q;
  assign bcast_plast_post_tdata = m_axis_spk_tdata;

  // ==========================================================================
  // Table port switch
  // ==========================================================================
  // A plain one-owner switch, not an AXI4 arbiter. The test gives the port
  // to the host only while the engine's writer is idle, and back only while
  // the host has nothing offered or outstanding, which the assertion below
  // holds it to. The engine's address keeps its low 20 bits, the size of the
  // table port.
  assign arb_core_awid = host_axi_select ? host_axi_awid : plast_arb_awid;
  assign arb_core_awaddr = host_axi_select ? host_axi_awaddr : plast_arb_awaddr[CORE_ADDR_W-1:0];
  assign arb_core_awlen = host_axi_select ? host_axi_awlen : plast_arb_awlen;
  assign arb_core_awsize = host_axi_select ? host_axi_awsize : plast_arb_awsize;
  assign arb_core_awburst = host_axi_select ? host_axi_awburst : plast_arb_awburst;
  assign arb_core_awvalid = host_axi_select ? host_axi_awvalid : plast_arb_awvalid;
  assign arb_core_wdata = host_axi_select ? host_axi_wdata : plast_arb_wdata;
  assign arb_core_wstrb = host_axi_select ? host_axi_wstrb : plast_arb_wstrb;
  assign arb_core_wlast = host_axi_select ? host_axi_wlast : plast_arb_wlast;
  assign arb_core_wvalid = host_axi_select ? host_axi_wvalid : plast_arb_wvalid;
  assign arb_core_bready = host_axi_select ? host_axi_bready : plast_arb_bready;
  assign arb_core_arid = host_axi_select ? host_axi_arid : plast_arb_arid;
  assign arb_core_araddr = host_axi_select ? host_axi_araddr : plast_arb_araddr[CORE_ADDR_W-1:0];
  assign arb_core_arlen = host_axi_select ? host_axi_arlen : plast_arb_arlen;
  assign arb_core_arsize = host_axi_select ? host_axi_arsize : plast_arb_arsize;
  assign arb_core_arburst = host_axi_select ? host_axi_arburst : plast_arb_arburst;
  assign arb_core_arvalid = host_axi_select ? host_axi_arvalid : plast_arb_arvalid;
  assign arb_core_rready = host_axi_select ? host_axi_rready : plast_arb_rready;

  assign host_axi_awready = host_axi_select & core_arb_awready;
  assign host_axi_wready = host_axi_select & core_arb_wready;
  assign host_axi_bid = core_arb_bid;
  assign host_axi_bresp = core_arb_bresp;
  assign host_axi_bvalid = host_axi_select & core_arb_bvalid;
  assign host_axi_arready = host_axi_select & core_arb_arready;
  assign host_axi_rid = core_arb_rid;
  assign host_axi_rdata = core_arb_rdata;
  assign host_axi_rresp = core_arb_rresp;
  assign host_axi_rlast = core_arb_rlast;
  assign host_axi_rvalid = host_axi_select & core_arb_rvalid;

  assign arb_plast_awready = ~host_axi_select & core_arb_awready;
  assign arb_plast_wready = ~host_axi_select & core_arb_wready;
  assign arb_plast_bvalid = ~host_axi_select & core_arb_bvalid;
  assign arb_plast_arready = ~host_axi_select & core_arb_arready;
  assign arb_plast_rvalid = ~host_axi_select & core_arb_rvalid;

  // ==========================================================================
  // Transfers outstanding on each side of the switch
  // ==========================================================================
  logic               host_ar_taken;
  logic               host_r_last_taken;
  logic               host_aw_taken;
  logic               host_b_taken;
  logic               plast_ar_taken;
  logic               plast_r_last_taken;
  logic               plast_aw_taken;
  logic               plast_b_taken;
  logic               host_select_q;
  logic [COUNT_W-1:0] host_reads_q;
  logic [COUNT_W-1:0] host_writes_q;
  logic [COUNT_W-1:0] plast_reads_q;
  logic [COUNT_W-1:0] plast_writes_q;
  logic               host_quiet;
  logic               plast_quiet;

  assign host_ar_taken      = host_axi_arvalid & host_axi_arready;
  assign host_r_last_taken  = host_axi_rvalid & host_axi_rready & host_axi_rlast;
  assign host_aw_taken      = host_axi_awvalid & host_axi_awready;
  assign host_b_taken       = host_axi_bvalid & host_axi_bready;
  assign plast_ar_taken     = plast_arb_arvalid & arb_plast_arready;
  assign plast_r_last_taken = arb_plast_rvalid & plast_arb_rready & core_arb_rlast;
  assign plast_aw_taken     = plast_arb_awvalid & arb_plast_awready;
  assign plast_b_taken      = arb_plast_bvalid & plast_arb_bready;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      host_select_q <= 1'b1;
      host_reads_q  <= '0;
      host_writes_q <= '0;
    end else begin
      host_select_q <= host_axi_select;
      host_reads_q  <= host_reads_q + COUNT_W'(host_ar_taken) - COUNT_W'(host_r_last_taken);
      host_writes_q <= host_writes_q + COUNT_W'(host_aw_taken) - COUNT_W'(host_b_taken);
    end
  end

  always_ff @(posedge clk or negedge plast_axi_rst_n) begin
    if (!plast_axi_rst_n) begin
      plast_reads_q  <= '0;
      plast_writes_q <= '0;
    end else begin
      plast_reads_q  <= plast_reads_q + COUNT_W'(plast_ar_taken) - COUNT_W'(plast_r_last_taken);
      plast_writes_q <= plast_writes_q + COUNT_W'(plast_aw_taken) - COUNT_W'(plast_b_taken);
    end
  end

  assign host_quiet = !host_axi_arvalid && !host_axi_awvalid && !host_axi_wvalid &&
      host_reads_q == '0 && host_writes_q == '0;
  assign plast_quiet = !plast_arb_arvalid && !plast_arb_awvalid && !plast_arb_wvalid &&
      plast_reads_q == '0 && plast_writes_q == '0;

  always_ff @(posedge clk) begin
    if (core_rst_n && host_axi_select != host_select_q) begin
      assert (host_select_q ? host_quiet : plast_quiet)
      else
        $error(
            "table port switched away from the %s with a transfer offered or outstanding",
            host_select_q ? "host" : "plasticity engine"
        );
    end
  end

  // Engine addresses beyond the table port
  always_ff @(posedge clk) begin
    if (plast_axi_rst_n) begin
      assert (!plast_arb_arvalid || plast_arb_araddr[PLAST_ADDR_W-1:CORE_ADDR_W] == '0)
      else $error("engine read address %08h lies beyond the table port", plast_arb_araddr);
      assert (!plast_arb_awvalid || plast_arb_awaddr[PLAST_ADDR_W-1:CORE_ADDR_W] == '0)
      else $error("engine write address %08h lies beyond the table port", plast_arb_awaddr);
    end
  end

  // ==========================================================================
  // Neuron engine
  // ==========================================================================
  pb_core u_core (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .s_axis_evt_tvalid(s_axis_evt_tvalid),
      .s_axis_evt_tready(s_axis_evt_tready),
      .s_axis_evt_tdata (s_axis_evt_tdata),
      .m_axis_spk_tvalid(m_axis_spk_tvalid),
      .m_axis_spk_tready(m_axis_spk_tready),
      .m_axis_spk_tdata (m_axis_spk_tdata),
      .s_axi_awid       (arb_core_awid),
      .s_axi_awaddr     (arb_core_awaddr),
      .s_axi_awlen      (arb_core_awlen),
      .s_axi_awsize     (arb_core_awsize),
      .s_axi_awburst    (arb_core_awburst),
      .s_axi_awvalid    (arb_core_awvalid),
      .s_axi_awready    (core_arb_awready),
      .s_axi_wdata      (arb_core_wdata),
      .s_axi_wstrb      (arb_core_wstrb),
      .s_axi_wlast      (arb_core_wlast),
      .s_axi_wvalid     (arb_core_wvalid),
      .s_axi_wready     (core_arb_wready),
      .s_axi_bid        (core_arb_bid),
      .s_axi_bresp      (core_arb_bresp),
      .s_axi_bvalid     (core_arb_bvalid),
      .s_axi_bready     (arb_core_bready),
      .s_axi_arid       (arb_core_arid),
      .s_axi_araddr     (arb_core_araddr),
      .s_axi_arlen      (arb_core_arlen),
      .s_axi_arsize     (arb_core_arsize),
      .s_axi_arburst    (arb_core_arburst),
      .s_axi_arvalid    (arb_core_arvalid),
      .s_axi_arready    (core_arb_arready),
      .s_axi_rid        (core_arb_rid),
      .s_axi_rdata      (core_arb_rdata),
      .s_axi_rresp      (core_arb_rresp),
      .s_axi_rlast      (core_arb_rlast),
      .s_axi_rvalid     (core_arb_rvalid),
      .s_axi_rready     (arb_core_rready),
      .s_apb_psel       (core_apb_psel),
      .s_apb_penable    (core_apb_penable),
      .s_apb_pwrite     (core_apb_pwrite),
      .s_apb_paddr      (core_apb_paddr),
      .s_apb_pwdata     (core_apb_pwdata),
      .s_apb_prdata     (core_apb_prdata),
      .s_apb_pready     (core_apb_pready),
      .s_apb_pslverr    (core_apb_pslverr),
      .step_req         (step_req),
      .step_done        (core_step_done)
  );

  // ==========================================================================
  // Plasticity engine
  // ==========================================================================
  pb_plast u_plast (
      .clk               (clk),
      .rst_n             (plast_rst_n),
      .axi_rst_n         (plast_axi_rst_n),
      .s_axis_pre_tvalid (bcast_plast_pre_tvalid),
      .s_axis_pre_tready (plast_bcast_pre_tready),
      .s_axis_pre_tdata  (bcast_plast_pre_tdata),
      .s_axis_post_tvalid(bcast_plast_post_tvalid),
      .s_axis_post_tready(plast_bcast_post_tready),
      .s_axis_post_tdata (bcast_plast_post_tdata),
      .m_axi_awid        (plast_arb_awid),
      .m_axi_awaddr      (plast_arb_awaddr),
      .m_axi_awlen       (plast_arb_awlen),
      .m_axi_awsize      (plast_arb_awsize),
      .m_axi_awburst     (plast_arb_awburst),
      .m_axi_awvalid     (plast_arb_awvalid),
      .m_axi_awready     (arb_plast_awready),
      .m_axi_wdata       (plast_arb_wdata),
      .m_axi_wstrb       (plast_arb_wstrb),
      .m_axi_wlast       (plast_arb_wlast),
      .m_axi_wvalid      (plast_arb_wvalid),
      .m_axi_wready      (arb_plast_wready),
      .m_axi_bid         (core_arb_bid),
      .m_axi_bresp       (core_arb_bresp),
      .m_axi_bvalid      (arb_plast_bvalid),
      .m_axi_bready      (plast_arb_bready),
      .m_axi_arid        (plast_arb_arid),
      .m_axi_araddr      (plast_arb_araddr),
      .m_axi_arlen       (plast_arb_arlen),
      .m_axi_arsize      (plast_arb_arsize),
      .m_axi_arburst     (plast_arb_arburst),
      .m_axi_arvalid     (plast_arb_arvalid),
      .m_axi_arready     (arb_plast_arready),
      .m_axi_rid         (core_arb_rid),
      .m_axi_rdata       (core_arb_rdata),
      .m_axi_rresp       (core_arb_rresp),
      .m_axi_rlast       (core_arb_rlast),
      .m_axi_rvalid      (arb_plast_rvalid),
      .m_axi_rready      (plast_arb_rready),
      .s_apb_psel        (plast_apb_psel),
      .s_apb_penable     (plast_apb_penable),
      .s_apb_pwrite      (plast_apb_pwrite),
      .s_apb_paddr       (plast_apb_paddr),
      .s_apb_pwdata      (plast_apb_pwdata),
      .s_apb_prdata      (plast_apb_prdata),
      .s_apb_pready      (plast_apb_pready),
      .s_apb_pslverr     (plast_apb_pslverr),
      .step_req          (step_req),
      .step_done         (plast_step_done)
  );

endmodule
