// ============================================================================
// pb_table_port.sv : AXI4 slave to the table owners
// ============================================================================

module pb_table_port
  import pb_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_ADDR_W = 20
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [          63:0] s_axi_wdata,
    input  logic [           7:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [          63:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    input logic seq_tport_phase_busy,

    // Axon table
    output logic                        tport_axon_req,
    output logic                        tport_axon_we,
    output logic           [AXON_W-2:0] tport_axon_addr,
    output pb_axon_entry_t [       1:0] tport_axon_wdata,
    input  logic                        axon_tport_gnt,
    input  logic                        axon_tport_rvalid,
    input  pb_axon_entry_t [       1:0] axon_tport_rdata,

    // Synapse table
    output logic                    tport_syn_req,
    output logic                    tport_syn_we,
    output logic [   SYN_ROW_W-1:0] tport_syn_addr,
    output logic [SYN_ROW_BITS-1:0] tport_syn_wdata,
    input  logic                    syn_tport_gnt,
    input  logic                    syn_tport_rvalid,
    input  logic [SYN_ROW_BITS-1:0] syn_tport_rdata,

    // Neuron state, one request per lane
    output logic [     NUM_BANKS-1:0] tport_nstate_req,
    output logic                      tport_nstate_we,
    output logic [NSTATE_WORD_AW-1:0] tport_nstate_addr,
    output logic [ NSTATE_DATA_W-1:0] tport_nstate_wdata,
    input  logic [     NUM_BANKS-1:0] nstate_tport_gnt,
    input  logic [     NUM_BANKS-1:0] nstate_tport_rvalid,
    input  logic [ NSTATE_DATA_W-1:0] nstate_tport_rdata [NUM_BANKS],

    // Ring, one request per bank
    output logic [         NUM_BANKS-1:0] tport_ring_req,
    output logic [SLOT_W+RING_WORD_W-1:0] tport_ring_addr,
    input  logic [         NUM_BANKS-1:0] ring_tport_gnt,
    input  logic [         NUM_BANKS-1:0] ring_tport_rvalid,
    input  logic [       RING_DATA_W-1:0] ring_tport_rdata [NUM_BANKS]
);

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned AxonAddrW = AXON_W - 1;
  localparam int unsigned RingAddrW = SLOT_W + RING_WORD_W;
  localparam int unsigned WordW01 = (AxonAddrW > SYN_ROW_W) ? AxonAddrW : SYN_ROW_W;
  localparam int unsigned WordW23 = (NSTATE_WORD_AW > RingAddrW) ? NSTATE_WORD_AW : RingAddrW;
  localparam int unsigned WordW = (WordW01 > WordW23) ? WordW01 : WordW23;
  localparam int unsigned WdataW = NSTATE_DATA_W;
  localparam int unsigned AxonDataW = 2 * AXON_ENTRY_W;

  // Reorder depth 8 covers grant plus read latency at one beat a cycle
  localparam int unsigned RobDepth = 8;
  localparam int unsigned TagW = $clog2(RobDepth);
  localparam int unsigned ReturnDepth = 2 * RobDepth;

  // ==========================================================================
  // Port ready
  // ==========================================================================
  // Low in reset and set by the first clock edge after it, so no ready is a
  // function of rst_n and every ready is low in the first cycle after reset.
  logic port_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_ready_q <= 1'b0;
    else port_ready_q <= 1'b1;
  end

  // ==========================================================================
  // Write path
  // ==========================================================================
  logic                      aw_beat_valid;
  logic                      aw_beat_ready;
  logic      [ AXI_ID_W-1:0] aw_beat_id;
  logic                      aw_beat_last;
  logic                      aw_beat_slverr;
  logic                      aw_beat_decerr;
  pb_table_e                 aw_beat_table;
  logic      [    WordW-1:0] aw_beat_word;
  logic      [   BANK_W-1:0] aw_beat_lane;
  logic                      aw_beat_half;
  logic      [          7:0] aw_beat_bytes;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [          1:0] aw_beat_quad;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                      wr_req;
  logic                      wr_we;
  pb_table_e                 wr_table;
  logic      [    WordW-1:0] wr_word;
  logic      [NUM_BANKS-1:0] wr_lanes;
  logic      [   WdataW-1:0] wr_wdata;
  logic                      wr_gnt;
  logic                      wr_rvalid;
  logic      [   WdataW-1:0] wr_rdata;

  pb_table_port_dec #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .WORD_W    (WordW)
  ) u_aw_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_ready     (port_ready_q),
      .axi_valid      (s_axi_awvalid),
      .axi_ready      (s_axi_awready),
      .axi_id         (s_axi_awid),
      .axi_addr       (s_axi_awaddr),
      .axi_len        (s_axi_awlen),
      .axi_size       (s_axi_awsize),
      .axi_burst      (s_axi_awburst),
      .dec_beat_valid (aw_beat_valid),
      .dec_beat_ready (aw_beat_ready),
      .dec_beat_id    (aw_beat_id),
      .dec_beat_last  (aw_beat_last),
      .dec_beat_slverr(aw_beat_slverr),
      .dec_beat_decerr(aw_beat_decerr),
      .dec_beat_table (aw_beat_table),
      .dec_beat_word  (aw_beat_word),
      .dec_beat_lane  (aw_beat_lane),
      .dec_beat_half  (aw_beat_half),
      .dec_beat_quad  (aw_beat_quad),
      .dec_beat_bytes (aw_beat_bytes)
  );

  pb_table_port_wr #(
      .AXI_ID_W(AXI_ID_W),
      .WORD_W  (WordW)
  ) u_wr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .port_ready          (port_ready_q),
      .seq_tport_phase_busy(seq_tport_phase_busy),
      .dec_beat_valid      (aw_beat_valid),
      .dec_beat_ready      (aw_beat_ready),
      .dec_beat_id         (aw_beat_id),
      .dec_beat_last       (aw_beat_last),
      .dec_beat_slverr     (aw_beat_slverr),
      .dec_beat_decerr     (aw_beat_decerr),
      .dec_beat_table      (aw_beat_table),
      .dec_beat_word       (aw_beat_word),
      .dec_beat_lane       (aw_beat_lane),
      .dec_beat_half       (aw_beat_half),
      .dec_beat_bytes      (aw_beat_bytes),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .wr_req              (wr_req),
      .wr_we               (wr_we),
      .wr_table            (wr_table),
      .wr_word             (wr_word),
      .wr_lanes            (wr_lanes),
      .wr_wdata            (wr_wdata),
      .wr_gnt              (wr_gnt),
      .wr_rvalid           (wr_rvalid),
      .wr_rdata            (wr_rdata)
  );

  // ==========================================================================
  // Read path
  // ==========================================================================
  logic                      ar_beat_valid;
  logic                      ar_beat_ready;
  logic      [ AXI_ID_W-1:0] ar_beat_id;
  logic                      ar_beat_last;
  logic                      ar_beat_slverr;
  logic                      ar_beat_decerr;
  pb_table_e                 ar_beat_table;
  logic      [    WordW-1:0] ar_beat_word;
  logic      [   BANK_W-1:0] ar_beat_lane;
  logic                      ar_beat_half;
  logic      [          1:0] ar_beat_quad;
  logic      [          7:0] ar_beat_bytes;

  logic                      rd_req;
  pb_table_e                 rd_table;
  logic      [    WordW-1:0] rd_word;
  logic      [NUM_BANKS-1:0] rd_lanes;
  logic      [     TagW-1:0] rd_tag;
  logic      [NUM_BANKS-1:0] rd_gnt;

  logic                      axon_rd_rvalid;
  logic      [     TagW-1:0] axon_rd_rtag     [        1];
  logic                      syn_rd_rvalid;
  logic      [     TagW-1:0] syn_rd_rtag      [        1];
  logic      [NUM_BANKS-1:0] nstate_rd_rvalid;
  logic      [     TagW-1:0] nstate_rd_rtag   [NUM_BANKS];
  logic      [NUM_BANKS-1:0] ring_rd_rvalid;
  logic      [     TagW-1:0] ring_rd_rtag     [NUM_BANKS];

  pb_table_port_dec #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .WORD_W    (WordW)
  ) u_ar_dec (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_ready     (port_ready_q),
      .axi_valid      (s_axi_arvalid),
      .axi_ready      (s_axi_arready),
      .axi_id         (s_axi_arid),
      .axi_addr       (s_axi_araddr),
      .axi_len        (s_axi_arlen),
      .axi_size       (s_axi_arsize),
      .axi_burst      (s_axi_arburst),
      .dec_beat_valid (ar_beat_valid),
      .dec_beat_ready (ar_beat_ready),
      .dec_beat_id    (ar_beat_id),
      .dec_beat_last  (ar_beat_last),
      .dec_beat_slverr(ar_beat_slverr),
      .dec_beat_decerr(ar_beat_decerr),
      .dec_beat_table (ar_beat_table),
      .dec_beat_word  (ar_beat_word),
      .dec_beat_lane  (ar_beat_lane),
      .dec_beat_half  (ar_beat_half),
      .dec_beat_quad  (ar_beat_quad),
      .dec_beat_bytes (ar_beat_bytes)
  );

  pb_table_port_rd #(
      .AXI_ID_W (AXI_ID_W),
      .WORD_W   (WordW),
      .ROB_DEPTH(RobDepth)
  ) u_rd (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_beat_valid (ar_beat_valid),
      .dec_beat_ready (ar_beat_ready),
      .dec_beat_id    (ar_beat_id),
      .dec_beat_last  (ar_beat_last),
      .dec_beat_slverr(ar_beat_slverr),
      .dec_beat_decerr(ar_beat_decerr),
      .dec_beat_table (ar_beat_table),
      .dec_beat_word  (ar_beat_word),
      .dec_beat_lane  (ar_beat_lane),
      .dec_beat_half  (ar_beat_half),
      .dec_beat_quad  (ar_beat_quad),
      .dec_beat_bytes (ar_beat_bytes),
      .rd_req         (rd_req),
      .rd_table       (rd_table),
      .rd_word        (rd_word),
      .rd_lanes       (rd_lanes),
      .rd_tag         (rd_tag),
      .rd_gnt         (rd_gnt),
      .axon_rvalid    (axon_rd_rvalid),
      .axon_rtag      (axon_rd_rtag[0]),
      .axon_rdata     (axon_tport_rdata),
      .syn_rvalid     (syn_rd_rvalid),
      .syn_rtag       (syn_rd_rtag[0]),
      .syn_rdata      (syn_tport_rdata),
      .nstate_rvalid  (nstate_rd_rvalid),
      .nstate_rtag    (nstate_rd_rtag),
      .nstate_rdata   (nstate_tport_rdata),
      .ring_rvalid    (ring_rd_rvalid),
      .ring_rtag      (ring_rd_rtag),
      .ring_rdata     (ring_tport_rdata),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready)
  );

  // ==========================================================================
  // Owner arbiters
  // ==========================================================================
  logic                   axon_rd_gnt;
  logic                   axon_wr_gnt;
  logic                   axon_wr_rvalid;
  logic [  AxonDataW-1:0] axon_wdata;
  logic                   syn_rd_gnt;
  logic                   syn_wr_gnt;
  logic                   syn_wr_rvalid;
  logic [  NUM_BANKS-1:0] nstate_rd_gnt;
  logic [  NUM_BANKS-1:0] nstate_wr_gnt;
  logic [  NUM_BANKS-1:0] nstate_wr_rvalid;
  logic [  NUM_BANKS-1:0] ring_rd_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  NUM_BANKS-1:0] ring_wr_gnt;
  logic [  NUM_BANKS-1:0] ring_wr_rvalid;
  logic                   ring_we;
  logic [RING_DATA_W-1:0] ring_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  pb_table_port_arb #(
      .PORTS       (1),
      .ADDR_W      (AxonAddrW),
      .DATA_W      (AxonDataW),
      .TAG_W       (TagW),
      .RETURN_DEPTH(ReturnDepth)
  ) u_axon_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (1'b0),
      .rd_req      (rd_req && rd_table == TABLE_AXON),
      .rd_addr     (rd_word[AxonAddrW-1:0]),
      .rd_lanes    (rd_lanes[0]),
      .rd_tag      (rd_tag),
      .rd_gnt      (axon_rd_gnt),
      .rd_rvalid   (axon_rd_rvalid),
      .rd_rtag     (axon_rd_rtag),
      .wr_req      (wr_req && wr_table == TABLE_AXON),
      .wr_we       (wr_we),
      .wr_addr     (wr_word[AxonAddrW-1:0]),
      .wr_wdata    (wr_wdata[AxonDataW-1:0]),
      .wr_lanes    (wr_lanes[0]),
      .wr_gnt      (axon_wr_gnt),
      .wr_rvalid   (axon_wr_rvalid),
      .owner_req   (tport_axon_req),
      .owner_we    (tport_axon_we),
      .owner_addr  (tport_axon_addr),
      .owner_wdata (axon_wdata),
      .owner_gnt   (axon_tport_gnt),
      .owner_rvalid(axon_tport_rvalid)
  );

  assign tport_axon_wdata = axon_wdata;

  pb_table_port_arb #(
      .PORTS       (1),
      .ADDR_W      (SYN_ROW_W),
      .DATA_W      (SYN_ROW_BITS),
      .TAG_W       (TagW),
      .RETURN_DEPTH(ReturnDepth)
  ) u_syn_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (1'b0),
      .rd_req      (rd_req && rd_table == TABLE_SYN),
      .rd_addr     (rd_word[SYN_ROW_W-1:0]),
      .rd_lanes    (rd_lanes[0]),
      .rd_tag      (rd_tag),
      .rd_gnt      (syn_rd_gnt),
      .rd_rvalid   (syn_rd_rvalid),
      .rd_rtag     (syn_rd_rtag),
      .wr_req      (wr_req && wr_table == TABLE_SYN),
      .wr_we       (wr_we),
      .wr_addr     (wr_word[SYN_ROW_W-1:0]),
      .wr_wdata    (wr_wdata[SYN_ROW_BITS-1:0]),
      .wr_lanes    (wr_lanes[0]),
      .wr_gnt      (syn_wr_gnt),
      .wr_rvalid   (syn_wr_rvalid),
      .owner_req   (tport_syn_req),
      .owner_we    (tport_syn_we),
      .owner_addr  (tport_syn_addr),
      .owner_wdata (tport_syn_wdata),
      .owner_gnt   (syn_tport_gnt),
      .owner_rvalid(syn_tport_rvalid)
  );

  // Neuron words are never requested while a phase runs
  pb_table_port_arb #(
      .PORTS       (NUM_BANKS),
      .ADDR_W      (NSTATE_WORD_AW),
      .DATA_W      (NSTATE_DATA_W),
      .TAG_W       (TagW),
      .RETURN_DEPTH(ReturnDepth)
  ) u_nstate_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (seq_tport_phase_busy),
      .rd_req      (rd_req && rd_table == TABLE_NEURON),
      .rd_addr     (rd_word[NSTATE_WORD_AW-1:0]),
      .rd_lanes    (rd_lanes),
      .rd_tag      (rd_tag),
      .rd_gnt      (nstate_rd_gnt),
      .rd_rvalid   (nstate_rd_rvalid),
      .rd_rtag     (nstate_rd_rtag),
      .wr_req      (wr_req && wr_table == TABLE_NEURON),
      .wr_we       (wr_we),
      .wr_addr     (wr_word[NSTATE_WORD_AW-1:0]),
      .wr_wdata    (wr_wdata[NSTATE_DATA_W-1:0]),
      .wr_lanes    (wr_lanes),
      .wr_gnt      (nstate_wr_gnt),
      .wr_rvalid   (nstate_wr_rvalid),
      .owner_req   (tport_nstate_req),
      .owner_we    (tport_nstate_we),
      .owner_addr  (tport_nstate_addr),
      .owner_wdata (tport_nstate_wdata),
      .owner_gnt   (nstate_tport_gnt),
      .owner_rvalid(nstate_tport_rvalid)
  );

  // The ring is read only, so the write side of its arbiter stays idle
  pb_table_port_arb #(
      .PORTS       (NUM_BANKS),
      .ADDR_W      (RingAddrW),
      .DATA_W      (RING_DATA_W),
      .TAG_W       (TagW),
      .RETURN_DEPTH(ReturnDepth)
  ) u_ring_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .block       (1'b0),
      .rd_req      (rd_req && rd_table == TABLE_RING),
      .rd_addr     (rd_word[RingAddrW-1:0]),
      .rd_lanes    (rd_lanes),
      .rd_tag      (rd_tag),
      .rd_gnt      (ring_rd_gnt),
      .rd_rvalid   (ring_rd_rvalid),
      .rd_rtag     (ring_rd_rtag),
      .wr_req      (1'b0),
      .wr_we       (1'b0),
      .wr_addr     ('0),
      .wr_wdata    ('0),
      .wr_lanes    ('0),
      .wr_gnt      (ring_wr_gnt),
      .wr_rvalid   (ring_wr_rvalid),
      .owner_req   (tport_ring_req),
      .owner_we    (ring_we),
      .owner_addr  (tport_ring_addr),
      .owner_wdata (ring_wdata),
      .owner_gnt   (ring_tport_gnt),
      .owner_rvalid(ring_tport_rvalid)
  );

  // ==========================================================================
  // Grant and return steering
  // ==========================================================================
  // Queue heads hold no valid table while empty, so the requests gate them
  always_comb begin
    rd_gnt = '0;
    if (rd_req) begin
      case (rd_table)
        TABLE_AXON:   rd_gnt = NUM_BANKS'(axon_rd_gnt);
        TABLE_SYN:    rd_gnt = NUM_BANKS'(syn_rd_gnt);
        TABLE_NEURON: rd_gnt = nstate_rd_gnt;
        default:      rd_gnt = ring_rd_gnt;
      endcase
    end
  end

  always_comb begin
    wr_gnt = 1'b0;
    if (wr_req) begin
      case (wr_table)
        TABLE_AXON:   wr_gnt = axon_wr_gnt;
        TABLE_SYN:    wr_gnt = syn_wr_gnt;
        TABLE_NEURON: wr_gnt = |nstate_wr_gnt;
        default:      wr_gnt = 1'b0;
      endcase
    end
  end

  // The write engine has one read outstanding, so at most one return is set
  always_comb begin
    wr_rvalid = axon_wr_rvalid || syn_wr_rvalid || (|nstate_wr_rvalid);
    wr_rdata  = '0;
    if (axon_wr_rvalid) wr_rdata = WdataW'(axon_tport_rdata);
    if (syn_wr_rvalid) wr_rdata = WdataW'(syn_tport_rdata);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (nstate_wr_rvalid[b]) wr_rdata = nstate_tport_rdata[b];
    end
  end

endmodule
