// ============================================================================
// pb_plast_wb.sv : weight writer, update queue and AXI4 master
// ============================================================================

module pb_plast_wb
  import pb_plast_pkg::*;
#(
    parameter  int unsigned AXI_ID_W   = 4,
    parameter  int unsigned AXI_ADDR_W = 32,
    localparam int unsigned AXI_DATA_W = 64,
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8,
    localparam int unsigned STRAY_W    = 2,
    localparam int unsigned DROP_W     = 7
) (
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    // Sweep
    input  logic             sweep_wb_push,
    input  pb_plast_update_t sweep_wb_update,
    output logic             wb_sweep_pop,

    // Rule and window, of which only the clamp and the slot base are used
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_plast_rule_t   regs_wb_rule,
    input pb_plast_window_t regs_wb_window,
    /* verilator lint_on UNUSEDSIGNAL */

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
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // Write response
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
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

    // Read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Status and events
    output logic               wb_regs_busy,
    output logic               wb_regs_write_ok,
    output logic               wb_regs_read_err,
    output logic               wb_regs_write_err,
    output logic [STRAY_W-1:0] wb_regs_stray,
    output logic [ DROP_W-1:0] wb_regs_dropped
);

  // Slot geometry
  localparam int unsigned SLOT_W = 32;
  localparam int unsigned SLOT_BYTE_W = $clog2(SLOT_W / 8);
  localparam int unsigned WORD_W = AXI_ADDR_W - SLOT_BYTE_W;
  localparam int unsigned LANE_W = $clog2(AXI_DATA_W / SLOT_W);
  localparam int unsigned SUM_W = DELTA_W + 1;

  // Updates between their AR handoff and their write handoff
  localparam int unsigned FLIGHT_DEPTH = 32;
  localparam int unsigned FLIGHT_INDEX_W = $clog2(FLIGHT_DEPTH);
  localparam int unsigned FLIGHT_PTR_W = FLIGHT_INDEX_W + 1;

  // Counts shared with the port
  localparam int unsigned WRITE_QUEUE_DEPTH = 2;
  localparam int unsigned READ_COUNT_W = $clog2(READS_MAX + 1);
  localparam int unsigned WRITE_COUNT_W = $clog2(WRITES_MAX + WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned LIVE_W = $clog2(FLIGHT_DEPTH + WRITES_MAX + WRITE_QUEUE_DEPTH + 1);
  localparam int unsigned ISSUE_COUNT_W = 2;
  localparam int unsigned QUEUE_COUNT_W = $clog2(UPDATE_DEPTH + 1);

  if (AXI_ADDR_W > 32 || WORD_W < SYN_IDX_W) begin : g_addr_check
    $error("pb_plast_wb: AXI_ADDR_W must be at most 32 and cover the slot index");
  end

  typedef struct packed {
    logic                      first;
    logic [WORD_W-1:0]         word;
    logic signed [DELTA_W-1:0] delta;
  } issue_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                                  port_up;
  logic                                  port_up_q;
  logic                                  port_drop;

  pb_plast_update_t                      queue_head;
  logic                                  queue_pop;
  logic                                  queue_empty;
  // Occupancy outputs that the credit scheme makes redundant
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                  queue_full;
  logic             [ QUEUE_COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  issue_entry_t                          issue_in;
  issue_entry_t                          issue_main_q;
  issue_entry_t                          issue_spare_q;
  logic                                  issue_main_valid_q;
  logic                                  issue_spare_valid_q;
  logic                                  issue_in_ready;
  logic                                  issue_free;
  logic                                  issue_main_load;
  logic                                  issue_spare_load;
  logic             [ ISSUE_COUNT_W-1:0] issue_count;

  logic                                  restart_wait_q;
  logic                                  order_hold;
  logic                                  order_clear;
  logic                                  ar_fire;

  logic             [        WORD_W-1:0] flight_word_q          [FLIGHT_DEPTH];
  logic             [        SLOT_W-1:0] flight_data_q          [FLIGHT_DEPTH];
  logic             [  FLIGHT_DEPTH-1:0] flight_done_q;
  logic             [  FLIGHT_DEPTH-1:0] flight_skip_q;
  logic             [  FLIGHT_PTR_W-1:0] flight_alloc_q;
  logic             [  FLIGHT_PTR_W-1:0] flight_return_q;
  logic             [  FLIGHT_PTR_W-1:0] flight_issue_q;
  logic             [  FLIGHT_PTR_W-1:0] flight_used;
  logic                                  flight_full;
  logic             [FLIGHT_INDEX_W-1:0] alloc_index;
  logic             [FLIGHT_INDEX_W-1:0] return_index;
  logic             [FLIGHT_INDEX_W-1:0] issue_index;
  logic             [        LIVE_W-1:0] flight_live_q;

  logic                                  r_valid_s1_q;
  logic                                  r_error_s1_q;
  logic             [FLIGHT_INDEX_W-1:0] r_index_s1_q;
  logic             [        SLOT_W-1:0] r_slot_s1_q;
  logic signed      [       DELTA_W-1:0] r_delta_s1_q;
  logic             [        LANE_W-1:0] return_lane;
  logic signed      [      WEIGHT_W-1:0] weight_s1;

  logic                                  r_valid_s2_q;
  logic                                  r_error_s2_q;
  logic             [FLIGHT_INDEX_W-1:0] r_index_s2_q;
  logic             [        SLOT_W-1:0] r_slot_s2_q;
  logic signed      [         SUM_W-1:0] r_sum_s2_q;
  logic signed      [         SUM_W-1:0] floor_s2;
  logic signed      [      WEIGHT_W-1:0] weight_new_s2;
  logic             [        SLOT_W-1:0] new_slot_s2;

  logic                                  head_ready;
  logic                                  head_skip;
  logic                                  head_free;
  logic                                  w_fire;
  logic             [ WRITE_COUNT_W-1:0] writes_expected_q;

  logic                                  wb_port_ar_valid;
  logic                                  port_wb_ar_ready;
  logic                                  wb_port_w_valid;
  logic                                  port_wb_w_ready;
  logic             [        WORD_W-1:0] wb_port_w_word;
  logic             [        SLOT_W-1:0] wb_port_w_slot;
  logic             [  READ_COUNT_W-1:0] wb_port_reads_expected;
  logic                                  port_wb_r_current;
  logic                                  port_wb_r_error;
  logic             [    AXI_DATA_W-1:0] port_wb_r_data;
  logic                                  port_wb_b_current;
  logic                                  port_wb_b_error;
  logic                                  port_wb_r_stray;
  logic                                  port_wb_b_stray;
  logic                                  port_wb_live;
  logic             [  READ_COUNT_W-1:0] port_wb_read_owned;
  logic             [ WRITE_COUNT_W-1:0] port_wb_write_owned;

  logic                                  pop_q;
  logic                                  busy_q;
  logic                                  write_ok_q;
  logic                                  write_err_q;
  logic                                  read_err_q;
  logic             [       STRAY_W-1:0] stray_q;
  logic             [        DROP_W-1:0] dropped_q;

  // ==========================================================================
  // Port reset seen by the engine
  // ==========================================================================
  // The port state flop is synchronized before use, because axi_rst_n falls
  // at any time. Every update that has left the queue is dropped once, in the
  // first cycle the synchronized state is low. Handoffs to the port wait for
  // it to be high, so nothing crosses between the port reset and the drop.
  pb_sync u_port_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_async(port_wb_live),
      .out_sync(port_up)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_up_q <= 1'b0;
    else port_up_q <= port_up;
  end

  assign port_drop = port_up_q && !port_up;

  // ==========================================================================
  // Update queue
  // ==========================================================================
  // The sweep holds one credit per entry, so a push never meets a full queue
  pb_fifo #(
      .WIDTH(UPDATE_W),
      .DEPTH(UPDATE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sweep_wb_push),
      .push_data(sweep_wb_update),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  assign queue_pop = !queue_empty && issue_in_ready && port_up;

  // ==========================================================================
  // Issue buffer
  // ==========================================================================
  // A head and a spare entry keep the queue pop off the port's acceptance,
  // which an axi_rst_n assertion can upset
  assign issue_in = '{
          first: queue_head.first,
          word: WORD_W'(regs_wb_window.syn_addr[31:SLOT_BYTE_W]) + WORD_W'(queue_head.index),
          delta: queue_head.delta
      };

  assign issue_in_ready = !issue_spare_valid_q;
  assign issue_free = !issue_main_valid_q || ar_fire;
  assign issue_main_load = issue_free && (issue_spare_valid_q || queue_pop);
  assign issue_spare_load = queue_pop && !issue_free;
  assign issue_count = ISSUE_COUNT_W'(issue_main_valid_q) + ISSUE_COUNT_W'(issue_spare_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_main_valid_q  <= 1'b0;
      issue_spare_valid_q <= 1'b0;
    end else if (port_drop) begin
      issue_main_valid_q  <= 1'b0;
      issue_spare_valid_q <= 1'b0;
    end else begin
      if (issue_free) issue_main_valid_q <= issue_spare_valid_q || queue_pop;
      if (issue_spare_load) issue_spare_valid_q <= 1'b1;
      else if (issue_free) issue_spare_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_main_load) issue_main_q <= issue_spare_valid_q ? issue_spare_q : issue_in;
    if (issue_spare_load) issue_spare_q <= issue_in;
  end

  // ==========================================================================
  // Read handoff and step order
  // ==========================================================================
  // The first read of a step, and the first read after an engine reset,
  // wait until the port holds no write. Before that they wait for every
  // earlier update to finish.
  assign order_hold = issue_main_q.first || restart_wait_q;
  assign order_clear = flight_live_q == '0 && port_wb_write_owned == '0;

  assign wb_port_ar_valid = issue_main_valid_q && port_up && !flight_full
      && (!order_hold || order_clear);
  assign ar_fire = wb_port_ar_valid && port_wb_ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) restart_wait_q <= 1'b1;
    else if (ar_fire) restart_wait_q <= 1'b0;
  end

  // ==========================================================================
  // Flight ring
  // ==========================================================================
  // The data field holds the delta until the read returns and the new slot
  // after it. A read error marks the entry to be skipped.
  assign flight_used = flight_alloc_q - flight_issue_q;
  assign flight_full = flight_used[FLIGHT_INDEX_W];
  assign alloc_index = flight_alloc_q[FLIGHT_INDEX_W-1:0];
  assign return_index = flight_return_q[FLIGHT_INDEX_W-1:0];
  assign issue_index = flight_issue_q[FLIGHT_INDEX_W-1:0];
  assign wb_port_reads_expected = READ_COUNT_W'(flight_alloc_q - flight_return_q);

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      flight_word_q[alloc_index] <= issue_main_q.word;
      flight_data_q[alloc_index] <= SLOT_W'(issue_main_q.delta);
    end
    if (r_valid_s2_q) flight_data_q[r_index_s2_q] <= new_slot_s2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_done_q <= '0;
      flight_skip_q <= '0;
    end else begin
      if (ar_fire) begin
        flight_done_q[alloc_index] <= 1'b0;
        flight_skip_q[alloc_index] <= 1'b0;
      end
      if (r_valid_s2_q) begin
        flight_done_q[r_index_s2_q] <= 1'b1;
        flight_skip_q[r_index_s2_q] <= r_error_s2_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_alloc_q  <= '0;
      flight_return_q <= '0;
      flight_issue_q  <= '0;
    end else if (port_drop) begin
      flight_alloc_q  <= '0;
      flight_return_q <= '0;
      flight_issue_q  <= '0;
    end else begin
      if (ar_fire) flight_alloc_q <= flight_alloc_q + FLIGHT_PTR_W'(1);
      if (port_wb_r_current) flight_return_q <= flight_return_q + FLIGHT_PTR_W'(1);
      if (head_free) flight_issue_q <= flight_issue_q + FLIGHT_PTR_W'(1);
    end
  end

  // Live updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_live_q <= '0;
    end else if (port_drop) begin
      flight_live_q <= '0;
    end else begin
      flight_live_q <= flight_live_q + LIVE_W'(ar_fire)
          - LIVE_W'(port_wb_r_current && port_wb_r_error) - LIVE_W'(port_wb_b_current);
    end
  end

  // ==========================================================================
  // New weight
  // ==========================================================================
  assign return_lane = flight_word_q[return_index][LANE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1_q <= 1'b0;
      r_valid_s2_q <= 1'b0;
    end else if (port_drop) begin
      r_valid_s1_q <= 1'b0;
      r_valid_s2_q <= 1'b0;
    end else begin
      r_valid_s1_q <= port_wb_r_current;
      r_valid_s2_q <= r_valid_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (port_wb_r_current) begin
      r_error_s1_q <= port_wb_r_error;
      r_index_s1_q <= return_index;
      r_slot_s1_q  <= port_wb_r_data[SLOT_W*return_lane+:SLOT_W];
      r_delta_s1_q <= DELTA_W'(flight_data_q[return_index]);
    end
  end

  assign weight_s1 = r_slot_s1_q[WEIGHT_LSB+:WEIGHT_W];

  always_ff @(posedge clk) begin
    if (r_valid_s1_q) begin
      r_error_s2_q <= r_error_s1_q;
      r_index_s2_q <= r_index_s1_q;
      r_slot_s2_q  <= r_slot_s1_q;
      r_sum_s2_q   <= SUM_W'(weight_s1) + SUM_W'(r_delta_s1_q);
    end
  end

  // WMIN is applied first, so WMAX wins when the two cross
  always_comb begin
    floor_s2 = r_sum_s2_q < SUM_W'(regs_wb_rule.wmin) ? SUM_W'(regs_wb_rule.wmin) : r_sum_s2_q;
    weight_new_s2 = floor_s2 > SUM_W'(regs_wb_rule.wmax) ? regs_wb_rule.wmax : WEIGHT_W'(floor_s2);
    new_slot_s2 = r_slot_s2_q;
    new_slot_s2[WEIGHT_LSB+:WEIGHT_W] = weight_new_s2;
  end

  // ==========================================================================
  // Write handoff
  // ==========================================================================
  assign head_ready = flight_used != '0 && flight_done_q[issue_index];
  assign head_skip = flight_skip_q[issue_index];
  assign head_free = w_fire || (head_ready && head_skip);

  assign wb_port_w_valid = head_ready && !head_skip && port_up;
  assign wb_port_w_word = flight_word_q[issue_index];
  assign wb_port_w_slot = flight_data_q[issue_index];
  assign w_fire = wb_port_w_valid && port_wb_w_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_expected_q <= '0;
    end else if (port_drop) begin
      writes_expected_q <= '0;
    end else begin
      if (w_fire && !port_wb_b_current) writes_expected_q <= writes_expected_q + WRITE_COUNT_W'(1);
      if (port_wb_b_current && !w_fire) writes_expected_q <= writes_expected_q - WRITE_COUNT_W'(1);
    end
  end

  // ==========================================================================
  // Port
  // ==========================================================================
  pb_plast_wb_port #(
      .AXI_ID_W         (AXI_ID_W),
      .AXI_ADDR_W       (AXI_ADDR_W),
      .AXI_DATA_W       (AXI_DATA_W),
      .SLOT_W           (SLOT_W),
      .WRITE_QUEUE_DEPTH(WRITE_QUEUE_DEPTH)
  ) u_port (
      .clk                    (clk),
      .axi_rst_n              (axi_rst_n),
      .wb_port_ar_valid       (wb_port_ar_valid),
      .port_wb_ar_ready       (port_wb_ar_ready),
      .wb_port_ar_word        (issue_main_q.word),
      .wb_port_w_valid        (wb_port_w_valid),
      .port_wb_w_ready        (port_wb_w_ready),
      .wb_port_w_word         (wb_port_w_word),
      .wb_port_w_slot         (wb_port_w_slot),
      .wb_port_reads_expected (wb_port_reads_expected),
      .wb_port_writes_expected(writes_expected_q),
      .port_wb_r_current      (port_wb_r_current),
      .port_wb_r_error        (port_wb_r_error),
      .port_wb_r_data         (port_wb_r_data),
      .port_wb_b_current      (port_wb_b_current),
      .port_wb_b_error        (port_wb_b_error),
      .port_wb_r_stray        (port_wb_r_stray),
      .port_wb_b_stray        (port_wb_b_stray),
      .port_wb_live           (port_wb_live),
      .port_wb_read_owned     (port_wb_read_owned),
      .port_wb_write_owned    (port_wb_write_owned),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awsize           (m_axi_awsize),
      .m_axi_awburst          (m_axi_awburst),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .m_axi_rid              (m_axi_rid),
      .m_axi_rdata            (m_axi_rdata),
      .m_axi_rresp            (m_axi_rresp),
      .m_axi_rlast            (m_axi_rlast),
      .m_axi_rvalid           (m_axi_rvalid),
      .m_axi_rready           (m_axi_rready)
  );

  // ==========================================================================
  // Status and event pulses
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q       <= 1'b0;
      busy_q      <= 1'b0;
      write_ok_q  <= 1'b0;
      write_err_q <= 1'b0;
      read_err_q  <= 1'b0;
      stray_q     <= '0;
      dropped_q   <= '0;
    end else begin
      pop_q <= queue_pop;
      busy_q <= sweep_wb_push || !queue_empty || issue_count != '0 || flight_used != '0
          || flight_live_q != '0 || port_wb_read_owned != '0 || port_wb_write_owned != '0;
      write_ok_q <= port_wb_b_current && !port_wb_b_error;
      write_err_q <= port_wb_b_current && port_wb_b_error;
      read_err_q <= port_wb_r_current && port_wb_r_error;
      stray_q <= STRAY_W'(port_wb_r_stray) + STRAY_W'(port_wb_b_stray);
      dropped_q <= port_drop ? DROP_W'(issue_count) + DROP_W'(flight_live_q) : '0;
    end
  end

  assign wb_sweep_pop      = pop_q;
  // The port's own counts are added straight in, because busy_q restarts
  // from zero with an engine reset while stale transfers may still be out.
  assign wb_regs_busy      = busy_q || port_wb_read_owned != '0 || port_wb_write_owned != '0;
  assign wb_regs_write_ok  = write_ok_q;
  assign wb_regs_write_err = write_err_q;
  assign wb_regs_read_err  = read_err_q;
  assign wb_regs_stray     = stray_q;
  assign wb_regs_dropped   = dropped_q;

endmodule
