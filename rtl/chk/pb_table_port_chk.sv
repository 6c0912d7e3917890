// ============================================================================
// pb_table_port_chk.sv : assertions for the table port
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_table_port_chk
  import pb_pkg::*;
#(
    parameter int unsigned AXI_ID_W  = 4,
    parameter int unsigned ROB_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input logic [AXI_ID_W-1:0] s_axi_awid,
    input logic [         7:0] s_axi_awlen,
    input logic                s_axi_awvalid,
    input logic                s_axi_awready,
    input logic                s_axi_wlast,
    input logic                s_axi_wvalid,
    input logic                s_axi_wready,
    input logic [AXI_ID_W-1:0] s_axi_bid,
    input logic [         1:0] s_axi_bresp,
    input logic                s_axi_bvalid,
    input logic                s_axi_bready,
    input logic [AXI_ID_W-1:0] s_axi_arid,
    input logic [         7:0] s_axi_arlen,
    input logic                s_axi_arvalid,
    input logic                s_axi_arready,
    input logic [AXI_ID_W-1:0] s_axi_rid,
    input logic [        63:0] s_axi_rdata,
    input logic [         1:0] s_axi_rresp,
    input logic                s_axi_rlast,
    input logic                s_axi_rvalid,
    input logic                s_axi_rready,

    input logic seq_tport_phase_busy,

    // Table owners
    input logic                                    tport_axon_req,
    input logic                                    tport_axon_we,
    input logic           [            AXON_W-2:0] tport_axon_addr,
    input pb_axon_entry_t [                   1:0] tport_axon_wdata,
    input logic                                    axon_tport_gnt,
    input logic                                    tport_syn_req,
    input logic                                    tport_syn_we,
    input logic           [         SYN_ROW_W-1:0] tport_syn_addr,
    input logic           [      SYN_ROW_BITS-1:0] tport_syn_wdata,
    input logic                                    syn_tport_gnt,
    input logic           [         NUM_BANKS-1:0] tport_nstate_req,
    input logic                                    tport_nstate_we,
    input logic           [    NSTATE_WORD_AW-1:0] tport_nstate_addr,
    input logic           [     NSTATE_DATA_W-1:0] tport_nstate_wdata,
    input logic           [         NUM_BANKS-1:0] nstate_tport_gnt,
    input logic           [         NUM_BANKS-1:0] tport_ring_req,
    input logic           [SLOT_W+RING_WORD_W-1:0] tport_ring_addr,
    input logic           [         NUM_BANKS-1:0] ring_tport_gnt,

    // Internal state
    input logic      [$clog2(ROB_DEPTH):0] rob_count,
    input logic                            rob_pop,
    input logic                            rob_alloc,
    input logic                            wr_req,
    input pb_table_e                       wr_table,
    input logic                            wr_rvalid,
    input logic                            wr_read_wait
);

  localparam int unsigned HistDepth = 32;
  localparam int unsigned HistW = $clog2(HistDepth);

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign w_fire  = s_axi_wvalid && s_axi_wready;
  assign b_fire  = s_axi_bvalid && s_axi_bready;
  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign r_fire  = s_axi_rvalid && s_axi_rready;

  // ==========================================================================
  // Burst history
  // ==========================================================================
  // Write and read bursts are kept in acceptance order, so every response
  // can be matched against its burst.
  logic [AXI_ID_W-1:0] aw_id_q    [HistDepth];
  logic [         7:0] aw_len_q   [HistDepth];
  logic [AXI_ID_W-1:0] ar_id_q    [HistDepth];
  logic [         7:0] ar_len_q   [HistDepth];

  logic [     HistW:0] aw_count_q;
  logic [     HistW:0] w_burst_q;
  logic [     HistW:0] b_count_q;
  logic [     HistW:0] ar_count_q;
  logic [     HistW:0] r_burst_q;
  logic [         7:0] w_beat_q;
  logic [         7:0] r_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_burst_q  <= '0;
      b_count_q  <= '0;
      ar_count_q <= '0;
      r_burst_q  <= '0;
      w_beat_q   <= '0;
      r_beat_q   <= '0;
    end else begin
      if (aw_fire) aw_count_q <= aw_count_q + 1'b1;
      if (b_fire) b_count_q <= b_count_q + 1'b1;
      if (ar_fire) ar_count_q <= ar_count_q + 1'b1;
      if (w_fire) begin
        w_beat_q <= s_axi_wlast ? 8'd0 : w_beat_q + 8'd1;
        if (s_axi_wlast) w_burst_q <= w_burst_q + 1'b1;
      end
      if (r_fire) begin
        r_beat_q <= s_axi_rlast ? 8'd0 : r_beat_q + 8'd1;
        if (s_axi_rlast) r_burst_q <= r_burst_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_id_q[aw_count_q[HistW-1:0]]  <= s_axi_awid;
      aw_len_q[aw_count_q[HistW-1:0]] <= s_axi_awlen;
    end
    if (ar_fire) begin
      ar_id_q[ar_count_q[HistW-1:0]]  <= s_axi_arid;
      ar_len_q[ar_count_q[HistW-1:0]] <= s_axi_arlen;
    end
  end

  logic [HistW:0] b_pending;
  logic [HistW:0] r_pending;
  logic [HistW:0] w_known;

  assign b_pending = aw_count_q - b_count_q;
  assign r_pending = ar_count_q - r_burst_q;
  assign w_known   = aw_count_q - w_burst_q;

  a_history_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_pending < (HistW + 1)'(HistDepth) && r_pending < (HistW + 1)'(HistDepth));

  // ==========================================================================
  // Reset
  // ==========================================================================
  // A reset held from time zero has no falling edge, so the flops are only
  // cleared at the first clock of it.
  a_no_transfer_in_reset :
  assert property (@(posedge clk)
    !rst_n ##1 !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_bvalid && !s_axi_rvalid);

  // The readies come from a flop set by the first edge after reset
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  a_not_ready_first_cycle :
  assert property (@(posedge clk)
    rst_n && after_reset_q |-> !s_axi_awready && !s_axi_wready && !s_axi_arready);

  // ==========================================================================
  // Write response
  // ==========================================================================
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bid
  ) && $stable(
      s_axi_bresp
  ));

  a_b_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_pending != '0);

  a_b_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> s_axi_bid == aw_id_q[b_count_q[HistW-1:0]]);

  a_b_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_bvalid |-> (w_burst_q - b_count_q) != '0);

  a_b_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bresp != 2'b01);

  // The master owes WLAST on the beat that AWLEN names. Write data can run
  // ahead of its address, and such beats are not checked.
  a_wlast_matches_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_fire && w_known != '0 && w_known <= (HistW + 1)'(HistDepth) |-> s_axi_wlast == (w_beat_q == aw_len_q[w_burst_q[HistW-1:0]]));

  // ==========================================================================
  // Read data
  // ==========================================================================
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rid
  ) && $stable(
      s_axi_rdata
  ) && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rlast
  ));

  a_r_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_pending != '0);

  a_r_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> s_axi_rid == ar_id_q[r_burst_q[HistW-1:0]]);

  a_rlast_on_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid |-> s_axi_rlast == (r_beat_q == ar_len_q[r_burst_q[HistW-1:0]]));

  a_r_error_data_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axi_rvalid && s_axi_rresp != 2'b00 |-> s_axi_rdata == '0);

  a_r_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rresp != 2'b01);

  // ==========================================================================
  // Owner requests
  // ==========================================================================
  a_axon_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_axon_req && !axon_tport_gnt |=> tport_axon_req && $stable(
      tport_axon_we
  ) && $stable(
      tport_axon_addr
  ) && (!tport_axon_we || $stable(
      tport_axon_wdata
  )));

  a_syn_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_syn_req && !syn_tport_gnt |=> tport_syn_req && $stable(
      tport_syn_we
  ) && $stable(
      tport_syn_addr
  ) && (!tport_syn_we || $stable(
      tport_syn_wdata
  )));

  a_ring_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tport_ring_req & ~ring_tport_gnt) != '0 |=> (($past(
      tport_ring_req & ~ring_tport_gnt
  ) & ~tport_ring_req) == '0) && $stable(
      tport_ring_addr
  ));

  // A neuron request is withdrawn while a phase runs and offered again after
  a_nstate_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tport_nstate_req & ~nstate_tport_gnt) != '0 |=> seq_tport_phase_busy || ((tport_nstate_req == $past(
      tport_nstate_req
  )) && $stable(
      tport_nstate_we
  ) && $stable(
      tport_nstate_addr
  ) && (!tport_nstate_we || $stable(
      tport_nstate_wdata
  ))));

  a_nstate_quiet_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_tport_phase_busy |-> tport_nstate_req == '0);

  a_nstate_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(tport_nstate_req));

  a_no_ring_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_req |-> wr_table != TABLE_RING);

  // ==========================================================================
  // Reorder buffer credits
  // ==========================================================================
  a_rob_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count <= ($clog2(
      ROB_DEPTH
  ) + 1)'(ROB_DEPTH));

  a_rob_no_alloc_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count == ($clog2(
      ROB_DEPTH
  ) + 1)'(ROB_DEPTH) |-> !rob_alloc);

  a_rob_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc && !rob_pop |=> rob_count == $past(
      rob_count
  ) + 1'b1);

  a_rob_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pop && !rob_alloc |=> rob_count == $past(
      rob_count
  ) - 1'b1);

  a_rob_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc == rob_pop |=> $stable(rob_count));

  a_rob_pop_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rob_pop |-> rob_count != '0);

  a_wr_return_expected :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rvalid |-> wr_read_wait);

endmodule
// verilator lint_on SYNCASYNCNET
