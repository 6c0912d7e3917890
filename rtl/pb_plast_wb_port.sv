// ============================================================================
// pb_plast_wb_port.sv : writer AXI4 channels on the port reset
// ============================================================================

module pb_plast_wb_port
  import pb_plast_pkg::*;
#(
    parameter  int unsigned AXI_ID_W          = 4,
    parameter  int unsigned AXI_ADDR_W        = 32,
    parameter  int unsigned AXI_DATA_W        = 64,
    parameter  int unsigned SLOT_W            = 32,
    parameter  int unsigned WRITE_QUEUE_DEPTH = 2,
    localparam int unsigned SLOT_BYTES        = SLOT_W / 8,
    localparam int unsigned SLOT_BYTE_W       = $clog2(SLOT_BYTES),
    localparam int unsigned WORD_W            = AXI_ADDR_W - SLOT_BYTE_W,
    localparam int unsigned STRB_W            = AXI_DATA_W / 8,
    localparam int unsigned READ_COUNT_W      = $clog2(READS_MAX + 1),
    localparam int unsigned WRITE_COUNT_W     = $clog2(WRITES_MAX + WRITE_QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic axi_rst_n,

    // Reads from the engine
    input  logic              wb_port_ar_valid,
    output logic              port_wb_ar_ready,
    input  logic [WORD_W-1:0] wb_port_ar_word,

    // Writes from the engine
    input  logic              wb_port_w_valid,
    output logic              port_wb_w_ready,
    input  logic [WORD_W-1:0] wb_port_w_word,
    input  logic [SLOT_W-1:0] wb_port_w_slot,

    // Transfers the engine expects
    input logic [ READ_COUNT_W-1:0] wb_port_reads_expected,
    input logic [WRITE_COUNT_W-1:0] wb_port_writes_expected,

    // Responses to the engine
    output logic                  port_wb_r_current,
    output logic                  port_wb_r_error,
    output logic [AXI_DATA_W-1:0] port_wb_r_data,
    output logic                  port_wb_b_current,
    output logic                  port_wb_b_error,
    output logic                  port_wb_r_stray,
    output logic                  port_wb_b_stray,

    // Port state
    output logic                     port_wb_live,
    output logic [ READ_COUNT_W-1:0] port_wb_read_owned,
    output logic [WRITE_COUNT_W-1:0] port_wb_write_owned,

    // Write address
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,

    // Write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [    STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // Write response, one ID, so bid is not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // Read address
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,

    // Read data, single beats, so rid and rlast are not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam int unsigned LANE_W = $clog2(AXI_DATA_W / SLOT_W);
  localparam int unsigned QUEUE_PTR_W = $clog2(WRITE_QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = $clog2(WRITE_QUEUE_DEPTH + 1);

  // One beat of one slot, ID 0
  localparam logic [7:0] AXI_LEN_ONE = 8'd0;
  localparam logic [2:0] AXI_SIZE_SLOT = 3'(SLOT_BYTE_W);
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [SLOT_BYTES-1:0] SLOT_STRB = '1;

  if (WRITE_QUEUE_DEPTH < 2 || (WRITE_QUEUE_DEPTH & (WRITE_QUEUE_DEPTH - 1)) != 0)
  begin : g_depth_check
    $error("pb_plast_wb_port: WRITE_QUEUE_DEPTH must be a power of two of at least 2");
  end

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                     live_q;

  logic                     ar_valid_q;
  logic [       WORD_W-1:0] ar_word_q;
  logic [ READ_COUNT_W-1:0] read_owned_q;
  logic                     ar_free;
  logic                     ar_room;
  logic                     ar_load;
  logic                     r_fire;
  logic                     r_stray;
  logic                     r_take;

  logic [       WORD_W-1:0] queue_word_q     [WRITE_QUEUE_DEPTH];
  logic [       SLOT_W-1:0] queue_slot_q     [WRITE_QUEUE_DEPTH];
  logic [  QUEUE_PTR_W-1:0] queue_push_ptr_q;
  logic [  QUEUE_PTR_W-1:0] queue_aw_ptr_q;
  logic [  QUEUE_PTR_W-1:0] queue_w_ptr_q;
  logic [QUEUE_COUNT_W-1:0] aw_pending_q;
  logic [QUEUE_COUNT_W-1:0] w_pending_q;
  logic                     queue_push;
  logic                     aw_caught_up;
  logic                     w_caught_up;

  logic                     aw_valid_q;
  logic [       WORD_W-1:0] aw_word_q;
  logic [WRITE_COUNT_W-1:0] aw_owned_q;
  logic                     aw_free;
  logic                     aw_room;
  logic                     aw_load;
  logic [       WORD_W-1:0] aw_word;

  logic                     w_valid_q;
  logic [   AXI_DATA_W-1:0] w_data_q;
  logic [       STRB_W-1:0] w_strb_q;
  logic                     w_free;
  logic                     w_load;
  logic [       SLOT_W-1:0] w_slot;
  logic [       LANE_W-1:0] w_lane;

  logic [WRITE_COUNT_W-1:0] write_owned_q;
  logic                     b_fire;
  logic                     b_stray;
  logic                     b_take;

  // ==========================================================================
  // Port state after reset
  // ==========================================================================
  // Low in reset and in the first cycle after it. It gates the handshakes
  // with the engine and drives RREADY and BREADY.
  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) live_q <= 1'b0;
    else live_q <= 1'b1;
  end

  // ==========================================================================
  // Read address
  // ==========================================================================
  // A read is owned by the port from its load into the AR register until its
  // R beat. The count of owned reads is the limit, so an AR handshake never
  // takes the reads in flight past READS_MAX, and an R beat frees its place
  // for a load in the same cycle.
  assign r_fire = m_axi_rvalid && live_q;
  assign r_stray = r_fire && read_owned_q == READ_COUNT_W'(ar_valid_q);
  assign r_take = r_fire && !r_stray;

  assign ar_free = !ar_valid_q || m_axi_arready;
  assign ar_room = read_owned_q != READ_COUNT_W'(READS_MAX) || r_take;
  assign port_wb_ar_ready = live_q && ar_free && ar_room;
  assign ar_load = wb_port_ar_valid && port_wb_ar_ready;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      ar_valid_q   <= 1'b0;
      read_owned_q <= '0;
    end else begin
      if (ar_free) ar_valid_q <= ar_load;
      if (ar_load && !r_take) read_owned_q <= read_owned_q + READ_COUNT_W'(1);
      if (r_take && !ar_load) read_owned_q <= read_owned_q - READ_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) ar_word_q <= '0;
    else if (ar_load) ar_word_q <= wb_port_ar_word;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // Beats of reads loaded before an engine reset are the oldest the port
  // owns, because responses return in order. While the port owns more reads
  // than the engine expects, the beat at the head is one of them.
  assign port_wb_r_current = r_take && read_owned_q <= wb_port_reads_expected;
  assign port_wb_r_error = m_axi_rresp[1];
  assign port_wb_r_data = m_axi_rdata;
  assign port_wb_r_stray = r_stray;

  // ==========================================================================
  // Write queue
  // ==========================================================================
  // A write is taken from the engine only in a cycle in which its AW or its
  // W register loads it, and the queue keeps it for the other channel. The
  // port therefore holds only writes that have started, and an engine reset
  // leaves none behind that has not. AW and W read the queue through their
  // own pointers and take a new write straight from the engine once they
  // have caught up.
  assign aw_caught_up = aw_pending_q == '0;
  assign w_caught_up = w_pending_q == '0;
  assign port_wb_w_ready = live_q && aw_pending_q != QUEUE_COUNT_W'(WRITE_QUEUE_DEPTH)
      && w_pending_q != QUEUE_COUNT_W'(WRITE_QUEUE_DEPTH)
      && (aw_caught_up && aw_free && aw_room || w_caught_up && w_free);
  assign queue_push = wb_port_w_valid && port_wb_w_ready;

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_word_q[queue_push_ptr_q] <= wb_port_w_word;
      queue_slot_q[queue_push_ptr_q] <= wb_port_w_slot;
    end
  end

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      queue_push_ptr_q <= '0;
      queue_aw_ptr_q   <= '0;
      queue_w_ptr_q    <= '0;
      aw_pending_q     <= '0;
      w_pending_q      <= '0;
    end else begin
      if (queue_push) queue_push_ptr_q <= queue_push_ptr_q + QUEUE_PTR_W'(1);
      if (aw_load) queue_aw_ptr_q <= queue_aw_ptr_q + QUEUE_PTR_W'(1);
      if (w_load) queue_w_ptr_q <= queue_w_ptr_q + QUEUE_PTR_W'(1);
      if (queue_push && !aw_load) aw_pending_q <= aw_pending_q + QUEUE_COUNT_W'(1);
      if (aw_load && !queue_push) aw_pending_q <= aw_pending_q - QUEUE_COUNT_W'(1);
      if (queue_push && !w_load) w_pending_q <= w_pending_q + QUEUE_COUNT_W'(1);
      if (w_load && !queue_push) w_pending_q <= w_pending_q - QUEUE_COUNT_W'(1);
    end
  end

  // ==========================================================================
  // Write address
  // ==========================================================================
  // Limit on AW loads, as for reads
  assign aw_free = !aw_valid_q || m_axi_awready;
  assign aw_room = aw_owned_q != WRITE_COUNT_W'(WRITES_MAX) || b_take;
  assign aw_load = aw_free && aw_room && (!aw_caught_up || queue_push);
  assign aw_word = aw_caught_up ? wb_port_w_word : queue_word_q[queue_aw_ptr_q];

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      aw_valid_q <= 1'b0;
      aw_owned_q <= '0;
    end else begin
      if (aw_free) aw_valid_q <= aw_load;
      if (aw_load && !b_take) aw_owned_q <= aw_owned_q + WRITE_COUNT_W'(1);
      if (b_take && !aw_load) aw_owned_q <= aw_owned_q - WRITE_COUNT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) aw_word_q <= '0;
    else if (aw_load) aw_word_q <= aw_word;
  end

  // ==========================================================================
  // Write data
  // ==========================================================================
  assign w_free = !w_valid_q || m_axi_wready;
  assign w_load = w_free && (!w_caught_up || queue_push);
  assign w_slot = w_caught_up ? wb_port_w_slot : queue_slot_q[queue_w_ptr_q];
  assign w_lane = w_caught_up ? wb_port_w_word[LANE_W-1:0]
      : queue_word_q[queue_w_ptr_q][LANE_W-1:0];

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) w_valid_q <= 1'b0;
    else if (w_free) w_valid_q <= w_load;
  end

  // Slot in its own lane, zero in the other
  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      w_data_q <= '0;
      w_strb_q <= '0;
    end else if (w_load) begin
      w_data_q <= AXI_DATA_W'(w_slot) << (SLOT_W * w_lane);
      w_strb_q <= STRB_W'(SLOT_STRB) << (SLOT_BYTES * w_lane);
    end
  end

  // ==========================================================================
  // Write response
  // ==========================================================================
  // A write is owned from its handoff until its B beat. Stale responses are
  // told apart from current ones as for reads.
  assign b_fire  = m_axi_bvalid && live_q;
  assign b_stray = b_fire && aw_owned_q == WRITE_COUNT_W'(aw_valid_q);
  assign b_take  = b_fire && !b_stray;

  always_ff @(posedge clk or negedge axi_rst_n) begin
    if (!axi_rst_n) begin
      write_owned_q <= '0;
    end else begin
      if (queue_push && !b_take) write_owned_q <= write_owned_q + WRITE_COUNT_W'(1);
      if (b_take && !queue_push) write_owned_q <= write_owned_q - WRITE_COUNT_W'(1);
    end
  end

  assign port_wb_b_current   = b_take && write_owned_q <= wb_port_writes_expected;
  assign port_wb_b_error     = m_axi_bresp[1];
  assign port_wb_b_stray     = b_stray;

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign port_wb_live        = live_q;
  assign port_wb_read_owned  = read_owned_q;
  assign port_wb_write_owned = write_owned_q;

  assign m_axi_arid          = '0;
  assign m_axi_araddr        = {ar_word_q, SLOT_BYTE_W'(0)};
  assign m_axi_arlen         = AXI_LEN_ONE;
  assign m_axi_arsize        = AXI_SIZE_SLOT;
  assign m_axi_arburst       = AXI_BURST_INCR;
  assign m_axi_arvalid       = ar_valid_q;
  assign m_axi_rready        = live_q;

  assign m_axi_awid          = '0;
  assign m_axi_awaddr        = {aw_word_q, SLOT_BYTE_W'(0)};
  assign m_axi_awlen         = AXI_LEN_ONE;
  assign m_axi_awsize        = AXI_SIZE_SLOT;
  assign m_axi_awburst       = AXI_BURST_INCR;
  assign m_axi_awvalid       = aw_valid_q;

  assign m_axi_wdata         = w_data_q;
  assign m_axi_wstrb         = w_strb_q;
  assign m_axi_wlast         = 1'b1;
  assign m_axi_wvalid        = w_valid_q;

  assign m_axi_bready        = live_q;

endmodule
