// ============================================================================
// pb_ingress.sv : event queue, step window and axon lookup
// ============================================================================

module pb_ingress
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Event stream
    input  logic                s_axis_evt_tvalid,
    output logic                s_axis_evt_tready,
    input  logic [STREAM_W-1:0] s_axis_evt_tdata,

    // Sequencer
    input  logic [    STEP_W-1:0] seq_ingress_step,
    input  logic                  seq_ingress_drain_done,
    input  logic                  seq_ingress_step_change,
    input  logic                  seq_ingress_dispatch_en,
    output logic                  ingress_seq_accept,
    output logic                  ingress_seq_accept_epoch,
    output logic                  ingress_seq_lookup,
    output logic                  ingress_seq_lookup_epoch,
    output logic [LIST_LEN_W-1:0] ingress_seq_lookup_length,

    // Event counters
    output logic ingress_regs_accepted,
    output logic ingress_regs_late,
    output logic ingress_regs_out_of_window,

    // List descriptors
    output logic          ingress_fetch_desc_valid,
    input  logic          fetch_ingress_desc_ready,
    output pb_list_desc_t ingress_fetch_desc,

    // Table port
    input  logic                        tport_axon_req,
    input  logic                        tport_axon_we,
    input  logic           [AXON_W-2:0] tport_axon_addr,
    input  pb_axon_entry_t [       1:0] tport_axon_wdata,
    output logic                        axon_tport_gnt,
    output logic                        axon_tport_rvalid,
    output pb_axon_entry_t [       1:0] axon_tport_rdata
);

  localparam int unsigned EVT_QUEUE_DEPTH = 32;
  localparam int unsigned DESC_QUEUE_DEPTH = 4;
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_QUEUE_DEPTH + 1);
  localparam int unsigned EVT_COUNT_W = $clog2(EVT_QUEUE_DEPTH + 1);
  localparam int unsigned AXON_MACRO_W = 39;
  localparam int unsigned AXON_MACRO_AW = 11;
  localparam int unsigned AXON_MACROS = 2;

  // The table port waits at most this many cycles before it is forced in
  localparam int unsigned TPORT_WAIT_W = 3;
  localparam logic [TPORT_WAIT_W-1:0] TPORT_WAIT_MAX = 3'd7;

  // Queued event, local to this unit
  typedef struct packed {
    logic [SLOT_W-1:0] tag;
    logic [AXON_W-1:0] axon;
  } evt_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Reserved bits of the beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pb_evt_beat_t                       port_evt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                               port_fire;
  logic           [       STEP_W-1:0] port_step_prev;
  logic                               port_tag_now;
  logic                               port_tag_prev;
  logic                               port_prev_late;
  logic                               port_accept;
  logic                               port_late;
  logic                               port_out_of_window;
  logic                               tag_now_seen_q;
  logic                               tag_now_seen_en;

  evt_entry_t                         queue_push_entry;
  evt_entry_t                         queue_head;
  logic                               queue_full;
  logic                               queue_empty;
  logic                               port_ready_q;
  // Occupancy outputs that the dispatch does not need
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  EVT_COUNT_W-1:0] queue_count;
  logic                               desc_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic           [ DESC_COUNT_W-1:0] desc_count;
  logic                               desc_empty;
  logic                               desc_push_s1;
  pb_list_desc_t                      desc_entry_s1;
  logic                               desc_pop;
  logic                               desc_room_s0;

  logic                               dispatch_want_s0;
  logic                               dispatch_s0;
  logic           [ TPORT_WAIT_W-1:0] tport_wait_q;
  logic                               tport_force_s0;

  logic           [  AXON_MACROS-1:0] macro_ce;
  logic           [  AXON_MACROS-1:0] macro_we;
  logic           [AXON_MACRO_AW-1:0] macro_addr          [AXON_MACROS];
  logic           [ AXON_MACRO_W-1:0] macro_wdata         [AXON_MACROS];
  logic           [ AXON_MACRO_W-1:0] macro_rdata         [AXON_MACROS];

  logic                               lookup_valid_s1;
  logic                               lookup_odd_s1;
  logic           [       SLOT_W-1:0] lookup_tag_s1;
  pb_axon_entry_t                     lookup_entry_s1;
  logic                               axon_tport_rvalid_q;

  // ==========================================================================
  // Step window at acceptance
  // ==========================================================================
  assign port_evt = pb_evt_beat_t'(s_axis_evt_tdata);
  assign port_fire = s_axis_evt_tvalid && s_axis_evt_tready;
  assign port_step_prev = seq_ingress_step - STEP_W'(1);
  assign port_tag_now = port_evt.tag == seq_ingress_step;
  assign port_tag_prev = port_evt.tag == port_step_prev;

  // Both lateness conditions belong to the old N in the cycle N changes
  assign port_prev_late = !seq_ingress_step_change && (seq_ingress_drain_done || tag_now_seen_q);

  assign port_accept = port_fire && (port_tag_now || (port_tag_prev && !port_prev_late));
  assign port_late = port_fire && port_tag_prev && port_prev_late;
  assign port_out_of_window = port_fire && !port_tag_now && !port_tag_prev;

  // Tag N accepted since N last changed
  assign tag_now_seen_en = seq_ingress_step_change || (port_fire && port_tag_now);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_now_seen_q <= 1'b0;
    else if (tag_now_seen_en) tag_now_seen_q <= port_fire && port_tag_now;
  end

  // The drain rule has to see an acceptance in its own cycle, so these two
  // leave the unit without a register.
  assign ingress_seq_accept = port_accept;
  assign ingress_seq_accept_epoch = port_evt.tag[0];

  // Counter pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_regs_accepted      <= 1'b0;
      ingress_regs_late          <= 1'b0;
      ingress_regs_out_of_window <= 1'b0;
    end else begin
      ingress_regs_accepted      <= port_accept;
      ingress_regs_late          <= port_late;
      ingress_regs_out_of_window <= port_out_of_window;
    end
  end

  // ==========================================================================
  // Event queue
  // ==========================================================================
  assign queue_push_entry.tag  = port_evt.tag[SLOT_W-1:0];
  assign queue_push_entry.axon = port_evt.axon[AXON_W-1:0];

  pb_fifo #(
      .WIDTH($bits(evt_entry_t)),
      .DEPTH(EVT_QUEUE_DEPTH)
  ) u_evt_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (port_accept),
      .push_data(queue_push_entry),
      .full     (queue_full),
      .pop      (dispatch_s0),
      .pop_data (queue_head),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // tready is an AND of two flops, the queue's full flag and a port-ready flop
  // that reset clears, so the port takes no beat in reset or in the first
  // cycle after it and rst_n is in no output cone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_ready_q <= 1'b0;
    else port_ready_q <= 1'b1;
  end

  assign s_axis_evt_tready = port_ready_q && !queue_full;

  // ==========================================================================
  // Dispatch and table port arbitration (s0)
  // ==========================================================================
  // A slot in the descriptor queue is reserved for the lookup in s1
  assign desc_room_s0 = (desc_count + DESC_COUNT_W'(lookup_valid_s1)) < DESC_COUNT_W'(DESC_QUEUE_DEPTH);
  assign dispatch_want_s0 = !queue_empty && seq_ingress_dispatch_en && desc_room_s0;
  assign tport_force_s0 = tport_wait_q == TPORT_WAIT_MAX;

  assign axon_tport_gnt = tport_axon_req && (!dispatch_want_s0 || tport_force_s0);
  assign dispatch_s0 = dispatch_want_s0 && !axon_tport_gnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tport_wait_q <= '0;
    else if (axon_tport_gnt || !tport_axon_req) tport_wait_q <= '0;
    else tport_wait_q <= tport_wait_q + TPORT_WAIT_W'(1);
  end

  // ==========================================================================
  // Axon table, even and odd axons
  // ==========================================================================
  for (genvar m = 0; m < AXON_MACROS; m++) begin : g_axon_macro
    assign macro_ce[m] = axon_tport_gnt || (dispatch_s0 && queue_head.axon[0] == 1'(m));
    assign macro_we[m] = axon_tport_gnt && tport_axon_we;
    assign macro_addr[m] = axon_tport_gnt ? AXON_MACRO_AW'(tport_axon_addr)
                                          : AXON_MACRO_AW'(queue_head.axon[AXON_W-1:1]);
    assign macro_wdata[m] = AXON_MACRO_W'(tport_axon_wdata[m]);

    pb_ram_sp_2048x39 u_axon_ram (
        .clk  (clk),
        .ce   (macro_ce[m]),
        .we   (macro_we[m]),
        .addr (macro_addr[m]),
        .wdata(macro_wdata[m]),
        .rdata(macro_rdata[m])
    );

    assign axon_tport_rdata[m] = pb_axon_entry_t'(macro_rdata[m][AXON_ENTRY_W-1:0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) axon_tport_rvalid_q <= 1'b0;
    else axon_tport_rvalid_q <= axon_tport_gnt && !tport_axon_we;
  end

  assign axon_tport_rvalid = axon_tport_rvalid_q;

  // ==========================================================================
  // Lookup (s1)
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_valid_s1 <= 1'b0;
    else lookup_valid_s1 <= dispatch_s0;
  end

  always_ff @(posedge clk) begin
    if (dispatch_s0) begin
      lookup_odd_s1 <= queue_head.axon[0];
      lookup_tag_s1 <= queue_head.tag;
    end
  end

  assign lookup_entry_s1 = lookup_odd_s1 ? axon_tport_rdata[1] : axon_tport_rdata[0];

  // Empty lists are reported to the sequencer but send no descriptor
  assign desc_push_s1 = lookup_valid_s1 && lookup_entry_s1.length != '0;
  assign desc_entry_s1.base = lookup_entry_s1.base;
  assign desc_entry_s1.length = lookup_entry_s1.length;
  assign desc_entry_s1.tag = lookup_tag_s1;
  assign desc_entry_s1.epoch = lookup_tag_s1[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_seq_lookup        <= 1'b0;
      ingress_seq_lookup_epoch  <= 1'b0;
      ingress_seq_lookup_length <= '0;
    end else begin
      ingress_seq_lookup <= lookup_valid_s1;
      if (lookup_valid_s1) begin
        ingress_seq_lookup_epoch  <= lookup_tag_s1[0];
        ingress_seq_lookup_length <= lookup_entry_s1.length;
      end
    end
  end

  // ==========================================================================
  // Descriptor queue
  // ==========================================================================
  assign desc_pop = ingress_fetch_desc_valid && fetch_ingress_desc_ready;

  pb_fifo #(
      .WIDTH($bits(pb_list_desc_t)),
      .DEPTH(DESC_QUEUE_DEPTH)
  ) u_desc_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (desc_push_s1),
      .push_data(desc_entry_s1),
      .full     (desc_full),
      .pop      (desc_pop),
      .pop_data (ingress_fetch_desc),
      .empty    (desc_empty),
      .count    (desc_count)
  );

  assign ingress_fetch_desc_valid = !desc_empty;

endmodule
