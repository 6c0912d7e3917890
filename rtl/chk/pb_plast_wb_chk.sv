// ============================================================================
// pb_plast_wb_chk.sv : assertions for the weight writer
// ============================================================================

// disable iff reads the resets on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_wb_chk
  import pb_plast_pkg::*;
#(
    parameter  int unsigned AXI_ID_W      = 4,
    parameter  int unsigned AXI_ADDR_W    = 32,
    parameter  int unsigned AXI_DATA_W    = 64,
    parameter  int unsigned WORD_W        = 30,
    parameter  int unsigned WRITE_COUNT_W = 5,
    parameter  int unsigned LIVE_W        = 6,
    localparam int unsigned STRB_W        = AXI_DATA_W / 8,
    localparam int unsigned DROP_W        = 7
) (
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    // Update queue
    input logic sweep_wb_push,
    input logic queue_full,
    input logic queue_pop,
    input logic queue_empty,

    // Engine side
    input logic                     ar_fire,
    input logic                     issue_first,
    input logic                     restart_wait_q,
    input logic [       LIVE_W-1:0] flight_live_q,
    input logic [WRITE_COUNT_W-1:0] port_wb_write_owned,
    input logic                     w_fire,
    input logic [       WORD_W-1:0] wb_port_w_word,
    input logic                     port_wb_r_current,
    input logic                     port_wb_r_error,
    input logic                     port_drop,
    input logic [       DROP_W-1:0] wb_regs_dropped,

    // AXI4 master
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [    STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready
);

  localparam int unsigned SLOT_W = 32;
  localparam int unsigned SLOT_BYTE_W = $clog2(SLOT_W / 8);
  localparam int unsigned LANE_W = $clog2(AXI_DATA_W / SLOT_W);
  localparam logic [2:0] SIZE_SLOT = 3'(SLOT_BYTE_W);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [STRB_W-1:0] STRB_LOW = STRB_W'(8'h0F);
  localparam logic [STRB_W-1:0] STRB_HIGH = STRB_W'(8'hF0);

  // Shadow queues: reads at the port, writes the engine owes, writes handed
  // to the port
  localparam int unsigned SHADOW_DEPTH = 64;
  localparam int unsigned SHADOW_PTR_W = $clog2(SHADOW_DEPTH) + 1;
  localparam int unsigned COUNT_W = 8;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!axi_rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================
  logic               ar_hs;
  logic               aw_hs;
  logic               w_hs;
  logic               r_hs;
  logic               b_hs;
  logic               r_take;
  logic               b_take;
  logic [COUNT_W-1:0] reads_out_q;
  logic [COUNT_W-1:0] writes_out_q;
  logic [COUNT_W-1:0] aw_ahead_q;
  logic               first_in_ar_q;
  logic               after_port_reset_q;

  assign ar_hs  = m_axi_arvalid && m_axi_arready;
  assign aw_hs  = m_axi_awvalid && m_axi_awready;
  assign w_hs   = m_axi_wvalid && m_axi_wready;
  assign r_hs   = m_axi_rvalid && m_axi_rready;
  assign b_hs   = m_axi_bvalid && m_axi_bready;
  assign r_take = r_hs && reads_out_q != '0;
  assign b_take = b_hs && writes_out_q != '0;

  // Outstanding transfers, AW handshakes ahead of W, and whether the read in
  // the AR register is the first of a step
  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      reads_out_q        <= '0;
      writes_out_q       <= '0;
      aw_ahead_q         <= '0;
      first_in_ar_q      <= 1'b0;
      after_port_reset_q <= 1'b1;
    end else begin
      reads_out_q        <= reads_out_q + COUNT_W'(ar_hs) - COUNT_W'(r_take);
      writes_out_q       <= writes_out_q + COUNT_W'(aw_hs) - COUNT_W'(b_take);
      aw_ahead_q         <= aw_ahead_q + COUNT_W'(aw_hs) - COUNT_W'(w_hs);
      after_port_reset_q <= 1'b0;
      if (ar_fire) first_in_ar_q <= issue_first;
      else if (ar_hs) first_in_ar_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Port reset
  // ==========================================================================
  a_quiet_after_port_reset :
  assert property (after_port_reset_q |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_rready && !m_axi_bready);

  a_ready_after_port_reset :
  assert property (!after_port_reset_q |-> m_axi_rready && m_axi_bready);

  // ==========================================================================
  // Valid held with its payload
  // ==========================================================================
  // Checked across an engine reset too, since only axi_rst_n disables them
  a_ar_hold :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ));

  a_aw_hold :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ));

  a_w_hold :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ));

  // ==========================================================================
  // Fixed fields
  // ==========================================================================
  a_ar_fields :
  assert property (m_axi_arvalid |-> m_axi_arid == '0 && m_axi_arlen == '0
      && m_axi_arsize == SIZE_SLOT && m_axi_arburst == BURST_INCR
      && m_axi_araddr[SLOT_BYTE_W-1:0] == '0);

  a_aw_fields :
  assert property (m_axi_awvalid |-> m_axi_awid == '0 && m_axi_awlen == '0
      && m_axi_awsize == SIZE_SLOT && m_axi_awburst == BURST_INCR
      && m_axi_awaddr[SLOT_BYTE_W-1:0] == '0);

  // The lane without strobes carries zero
  a_w_fields :
  assert property (m_axi_wvalid |-> m_axi_wlast
      && (m_axi_wstrb == STRB_LOW && m_axi_wdata[AXI_DATA_W-1:SLOT_W] == '0
      || m_axi_wstrb == STRB_HIGH && m_axi_wdata[SLOT_W-1:0] == '0));

  // ==========================================================================
  // Outstanding limits
  // ==========================================================================
  a_reads_max :
  assert property (reads_out_q <= COUNT_W'(READS_MAX));

  a_writes_max :
  assert property (writes_out_q <= COUNT_W'(WRITES_MAX));

  // ==========================================================================
  // Step order
  // ==========================================================================
  a_first_alone :
  assert property (ar_hs && first_in_ar_q |-> writes_out_q == '0 && !m_axi_awvalid
      && !m_axi_wvalid && aw_ahead_q == '0);

  a_first_waits :
  assert property (ar_fire && (issue_first || restart_wait_q) |-> flight_live_q == '0
      && port_wb_write_owned == '0);

  // ==========================================================================
  // Addresses from read to write
  // ==========================================================================
  // Reads in AR order until their R beat. A current OKAY beat moves the
  // address to the writes the engine owes, which an engine reset or a drop
  // clears. A handoff moves it to the port, where AW and W take it in order.
  logic [      WORD_W-1:0] read_word_q  [SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] read_push_q;
  logic [SHADOW_PTR_W-1:0] read_pop_q;
  logic [      WORD_W-1:0] owe_word_q   [SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] owe_push_q;
  logic [SHADOW_PTR_W-1:0] owe_pop_q;
  logic [      WORD_W-1:0] hand_word_q  [SHADOW_DEPTH];
  logic [SHADOW_PTR_W-1:0] hand_push_q;
  logic [SHADOW_PTR_W-1:0] hand_aw_q;
  logic [SHADOW_PTR_W-1:0] hand_w_q;
  logic [      WORD_W-1:0] read_head;
  logic [      WORD_W-1:0] owe_head;
  logic [      WORD_W-1:0] hand_aw_head;
  logic [      LANE_W-1:0] hand_w_lane;
  logic                    owe_push;

  assign read_head = read_word_q[read_pop_q[SHADOW_PTR_W-2:0]];
  assign owe_head = owe_word_q[owe_pop_q[SHADOW_PTR_W-2:0]];
  assign hand_aw_head = hand_word_q[hand_aw_q[SHADOW_PTR_W-2:0]];
  assign hand_w_lane = hand_word_q[hand_w_q[SHADOW_PTR_W-2:0]][LANE_W-1:0];
  assign owe_push = port_wb_r_current && !port_wb_r_error;

  always_ff @(posedge clk) begin
    if (ar_hs) read_word_q[read_push_q[SHADOW_PTR_W-2:0]] <= m_axi_araddr[AXI_ADDR_W-1:SLOT_BYTE_W];
    if (owe_push) owe_word_q[owe_push_q[SHADOW_PTR_W-2:0]] <= read_head;
    if (w_fire) hand_word_q[hand_push_q[SHADOW_PTR_W-2:0]] <= wb_port_w_word;
  end

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      read_push_q <= '0;
      read_pop_q  <= '0;
      owe_push_q  <= '0;
      owe_pop_q   <= '0;
      hand_push_q <= '0;
      hand_aw_q   <= '0;
      hand_w_q    <= '0;
    end else begin
      if (ar_hs) read_push_q <= read_push_q + SHADOW_PTR_W'(1);
      if (r_take) read_pop_q <= read_pop_q + SHADOW_PTR_W'(1);
      if (!rst_n || port_drop) begin
        owe_push_q <= '0;
        owe_pop_q  <= '0;
      end else begin
        if (owe_push) owe_push_q <= owe_push_q + SHADOW_PTR_W'(1);
        if (w_fire) owe_pop_q <= owe_pop_q + SHADOW_PTR_W'(1);
      end
      if (w_fire) hand_push_q <= hand_push_q + SHADOW_PTR_W'(1);
      if (aw_hs) hand_aw_q <= hand_aw_q + SHADOW_PTR_W'(1);
      if (w_hs) hand_w_q <= hand_w_q + SHADOW_PTR_W'(1);
    end
  end

  a_current_is_taken :
  assert property (port_wb_r_current |-> r_take);

  a_shadow_room :
  assert property (read_push_q - read_pop_q <= SHADOW_PTR_W'(SHADOW_DEPTH / 2)
      && owe_push_q - owe_pop_q <= SHADOW_PTR_W'(SHADOW_DEPTH / 2)
      && hand_push_q - hand_aw_q <= SHADOW_PTR_W'(SHADOW_DEPTH / 2)
      && hand_push_q - hand_w_q <= SHADOW_PTR_W'(SHADOW_DEPTH / 2));

  a_write_to_read_slot :
  assert property (w_fire |-> owe_push_q != owe_pop_q && wb_port_w_word == owe_head);

  a_aw_to_read_slot :
  assert property (aw_hs |-> hand_aw_q != hand_push_q
      && m_axi_awaddr == {hand_aw_head, SLOT_BYTE_W'(0)});

  a_w_to_read_lane :
  assert property (w_hs |-> hand_w_q != hand_push_q
      && m_axi_wstrb == (hand_w_lane == '0 ? STRB_LOW : STRB_HIGH));

  // ==========================================================================
  // Update queue
  // ==========================================================================
  a_queue_no_push_full :
  assert property (disable iff (!rst_n) sweep_wb_push |-> !queue_full);

  a_queue_no_pop_empty :
  assert property (disable iff (!rst_n) queue_pop |-> !queue_empty);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_reads_max :
  cover property (reads_out_q == COUNT_W'(READS_MAX));
  c_writes_max :
  cover property (writes_out_q == COUNT_W'(WRITES_MAX));
  c_stray_read :
  cover property (r_hs && reads_out_q == '0);
  c_stray_write :
  cover property (b_hs && writes_out_q == '0);
  c_drop_by_port_reset :
  cover property (disable iff (!rst_n) wb_regs_dropped != '0);
  c_engine_reset_aw_without_w :
  cover property (!rst_n && aw_ahead_q != '0 && !aw_ahead_q[COUNT_W-1]);
  c_engine_reset_reads_out :
  cover property (!rst_n && reads_out_q != '0);

endmodule
// verilator lint_on SYNCASYNCNET
