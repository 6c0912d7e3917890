// ============================================================================
// pb_mesh_inject.sv : spike port, routing tables and flit injection
// ============================================================================

module pb_mesh_inject
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X = 8,
    parameter int unsigned MESH_Y = 8
) (
    input logic clk,
    input logic rst_n,

    // Spike stream
    input  logic                s_axis_spk_tvalid,
    output logic                s_axis_spk_tready,
    input  logic [STREAM_W-1:0] s_axis_spk_tdata,

    // Barrier
    input  logic [STEP_W-1:0] barrier_step,
    input  logic              barrier_inject_open,
    input  logic              barrier_inject_marker_req,
    output logic              inject_barrier_marker_pending,
    input  logic              regs_ctrl_flush,

    // Local input
    output logic          inject_input_valid,
    output pb_mesh_flit_t inject_input_flit,
    input  logic          input_inject_ready,

    // Table access
    input  logic                    regs_inject_req,
    input  logic                    regs_inject_we,
    input  logic                    regs_inject_record,
    input  logic [RECORD_IDX_W-1:0] regs_inject_addr,
    input  logic [    RECORD_W-1:0] regs_inject_wdata,
    output logic                    inject_regs_gnt,
    output logic                    inject_regs_rvalid,
    output logic [    RECORD_W-1:0] inject_regs_rdata,

    // Event pulses
    output logic inject_regs_spike,
    output logic inject_regs_flit,
    output logic inject_regs_err_mask_range,
    output logic inject_regs_err_empty_mask,
    output logic inject_regs_err_zero_count,
    output logic inject_regs_err_spike_step,
    output logic inject_idle
);

  localparam int unsigned SpikeQueueDepth = 4;
  localparam int unsigned SpikeCountW = $clog2(SpikeQueueDepth + 1);
  localparam int unsigned FlitQueueDepth = 2;
  localparam int unsigned FlitCountW = $clog2(FlitQueueDepth + 1);
  localparam int unsigned RoomW = FlitCountW + 1;

  localparam int unsigned MacroW = 39;
  localparam int unsigned MacroAddrW = 11;
  localparam int unsigned HalfW = RECORD_W / 2;
  localparam int unsigned Pairs = 2;
  localparam int unsigned Halves = 2;

  // Tiles outside MESH_X by MESH_Y own the top bits of the mask
  localparam int unsigned MeshUsed = MESH_X * MESH_Y;
  localparam logic [MESH_TILES-1:0] MaskInRange = {MESH_TILES{1'b1}} >> (MESH_TILES - MeshUsed);

  if (MESH_X < 1 || MESH_X > MESH_MAX_DIM || MESH_Y < 1 || MESH_Y > MESH_MAX_DIM) begin : g_mesh_check
    $error("pb_mesh_inject: MESH_X and MESH_Y must lie in 1 to %0d", MESH_MAX_DIM);
  end

  // Spike queue entry, a marker carries only its step
  typedef struct packed {
    logic                marker;
    logic [STEP_W-1:0]   step;
    logic [NEURON_W-1:0] neuron;
  } spike_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Reserved bits of the beat are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pb_mesh_spk_beat_t                          port_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       port_fire;
  logic                                       port_in_step;
  logic                                       port_take;
  logic                                       port_ready_q;

  logic                                       marker_wait_q;
  logic                                       marker_pending_q;
  logic                  [        STEP_W-1:0] marker_step_q;
  logic                                       marker_req;
  logic                                       marker_push;
  logic                                       marker_taken;

  spike_entry_t                               queue_push_entry;
  spike_entry_t                               queue_head_s0;
  logic                                       queue_push;
  logic                                       queue_pop;
  logic                                       queue_full;
  logic                                       queue_empty;
  // Occupancy is not needed beside the flags
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [   SpikeCountW-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                       lookup_room_s0;
  logic                                       lookup_issue_s0;
  logic                                       neuron_read_s0;

  logic                                       lookup_valid_s1;
  logic                                       lookup_fresh_s1;
  logic                                       lookup_marker_s1;
  logic                  [        STEP_W-1:0] lookup_step_s1;
  pb_mesh_neuron_entry_t                      lookup_held_s1;
  pb_mesh_neuron_entry_t                      lookup_entry_s1;
  logic                                       lookup_zero_s1;
  logic                                       lookup_first_s1;
  logic                                       lookup_marker_go_s1;
  logic                                       lookup_done_s1;

  logic                  [  RECORD_IDX_W-1:0] walk_index_q;
  logic                  [RECORD_COUNT_W-1:0] walk_left_q;
  logic                  [        STEP_W-1:0] walk_step_q;
  logic                                       walk_busy_s1;
  logic                                       walk_issue_s1;

  logic                  [         RoomW-1:0] flit_claimed_s1;
  logic                  [         RoomW-1:0] flit_limit_s1;
  logic                                       record_slot_s1;
  logic                                       record_read_s1;
  logic                  [  RECORD_IDX_W-1:0] record_index_s1;
  logic                  [        STEP_W-1:0] slot_step_s1;
  logic                                       slot_valid_s1;

  logic                                       slot_valid_s2;
  logic                                       slot_marker_s2;
  logic                  [         Pairs-1:0] slot_pair_s2;
  logic                  [        STEP_W-1:0] slot_step_s2;
  logic                  [      RECORD_W-1:0] record_data_s2;
  pb_mesh_record_t                            record_s2;
  logic                  [    MESH_TILES-1:0] record_mask_s2;
  logic                                       record_event_s2;
  logic                                       record_range_s2;
  logic                                       record_empty_s2;
  pb_mesh_flit_t                              flit_s2;
  logic                                       flit_push_s2;

  pb_mesh_flit_t                              flit_head_s3;
  pb_mesh_flit_t                              flit_spare_s3;
  logic                                       flit_head_valid_s3;
  logic                                       flit_spare_valid_s3;
  logic                                       flit_head_open_s3;
  logic                                       flit_head_shift_s3;
  logic                                       flit_spare_open_s3;
  logic                                       flit_pop_s3;
  logic                                       flit_take_s3;
  // The read slot count keeps the queue from filling past its depth
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                       flit_full_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                       flit_empty_s3;
  logic                  [    FlitCountW-1:0] flit_count_s3;
  logic                  [    FlitCountW-1:0] flit_count_next_s3;

  logic                                       neuron_ce;
  logic                                       neuron_we;
  logic                  [    MacroAddrW-1:0] neuron_addr;
  logic                  [        MacroW-1:0] neuron_wdata;
  // The macros are wider than the entries they hold
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  [        MacroW-1:0] neuron_rdata;

  logic                  [         Pairs-1:0] record_regs_hit;
  logic                  [         Pairs-1:0] record_walk_hit;
  logic                  [         Pairs-1:0] record_ce;
  logic                  [         Pairs-1:0] record_we;
  logic                  [    MacroAddrW-1:0] record_addr         [Pairs];
  logic                  [        MacroW-1:0] record_rdata        [Pairs] [Halves];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  [      RECORD_W-1:0] record_word         [Pairs];

  logic                                       table_neuron_q;
  logic                  [         Pairs-1:0] table_pair_q;
  logic                  [      RECORD_W-1:0] table_record_data;

  // ==========================================================================
  // Spike port
  // ==========================================================================
  assign port_beat    = pb_mesh_spk_beat_t'(s_axis_spk_tdata);
  assign port_fire    = s_axis_spk_tvalid && s_axis_spk_tready;
  assign port_in_step = barrier_inject_open && port_beat.step == barrier_step;
  assign port_take    = port_fire && port_in_step && !regs_ctrl_flush;

  // tready is an AND of flops. A marker waiting for its queue slot closes the
  // port, so at most one entry is pushed a cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_ready_q <= 1'b0;
    else port_ready_q <= 1'b1;
  end

  assign s_axis_spk_tready = port_ready_q && !queue_full && !marker_wait_q;

  // ==========================================================================
  // Marker token
  // ==========================================================================
  // The request is queued one cycle late, so a spike taken in the request
  // cycle is still ahead of the marker.
  assign marker_req = barrier_inject_marker_req && !regs_ctrl_flush;
  assign marker_push = marker_wait_q && !queue_full && !regs_ctrl_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_wait_q    <= 1'b0;
      marker_pending_q <= 1'b0;
      marker_step_q    <= '0;
    end else begin
      if (marker_req || marker_push || regs_ctrl_flush) begin
        marker_wait_q <= marker_req;
      end
      if (marker_req || marker_taken || regs_ctrl_flush) begin
        marker_pending_q <= marker_req;
      end
      if (marker_req) marker_step_q <= barrier_step;
    end
  end

  assign inject_barrier_marker_pending = marker_pending_q;

  // ==========================================================================
  // Spike queue
  // ==========================================================================
  assign queue_push = port_take || marker_push;

  always_comb begin
    queue_push_entry.marker = marker_wait_q;
    queue_push_entry.step   = marker_wait_q ? marker_step_q : port_beat.step;
    queue_push_entry.neuron = marker_wait_q ? '0 : port_beat.neuron;
  end

  // FLUSH drains the queue one entry a cycle
  assign queue_pop = lookup_issue_s0 || (regs_ctrl_flush && !queue_empty);

  pb_fifo #(
      .WIDTH($bits(spike_entry_t)),
      .DEPTH(SpikeQueueDepth)
  ) u_spike_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (queue_push),
      .push_data(queue_push_entry),
      .full     (queue_full),
      .pop      (queue_pop),
      .pop_data (queue_head_s0),
      .empty    (queue_empty),
      .count    (queue_count)
  );

  // ==========================================================================
  // Neuron lookup (s0)
  // ==========================================================================
  // A table access owns every macro in its cycle, so the lookup waits
  assign lookup_room_s0 = !lookup_valid_s1 || lookup_done_s1;
  assign lookup_issue_s0 = !queue_empty && lookup_room_s0 && !inject_regs_gnt && !regs_ctrl_flush;
  assign neuron_read_s0 = lookup_issue_s0 && !queue_head_s0.marker;

  assign inject_regs_gnt = regs_inject_req;

  assign neuron_ce = neuron_read_s0 || (inject_regs_gnt && !regs_inject_record);
  assign neuron_we = inject_regs_gnt && regs_inject_we;
  assign neuron_addr = inject_regs_gnt ? regs_inject_addr[MacroAddrW-1:0] : queue_head_s0.neuron;
  assign neuron_wdata = MacroW'(regs_inject_wdata[NEURON_ENTRY_W-1:0]);

  pb_ram_sp_2048x39 u_neuron_ram (
      .clk  (clk),
      .ce   (neuron_ce),
      .we   (neuron_we),
      .addr (neuron_addr),
      .wdata(neuron_wdata),
      .rdata(neuron_rdata)
  );

  // ==========================================================================
  // Neuron entry (s1)
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_s1 <= 1'b0;
      lookup_fresh_s1 <= 1'b0;
    end else begin
      if (lookup_issue_s0 || lookup_done_s1 || regs_ctrl_flush) begin
        lookup_valid_s1 <= lookup_issue_s0;
      end
      lookup_fresh_s1 <= neuron_read_s0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_marker_s1 <= 1'b0;
    else if (lookup_issue_s0) lookup_marker_s1 <= queue_head_s0.marker;
  end

  always_ff @(posedge clk) begin
    if (lookup_issue_s0) lookup_step_s1 <= queue_head_s0.step;
  end

  // Read data lasts one cycle, so an entry that has to wait is kept here
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_held_s1 <= '0;
    else if (lookup_fresh_s1)
      lookup_held_s1 <= pb_mesh_neuron_entry_t'(neuron_rdata[NEURON_ENTRY_W-1:0]);
  end

  assign lookup_entry_s1 = lookup_fresh_s1
      ? pb_mesh_neuron_entry_t'(neuron_rdata[NEURON_ENTRY_W-1:0]) : lookup_held_s1;

  // ==========================================================================
  // Record walk (s1)
  // ==========================================================================
  // A record read is issued only when its flit is sure of a queue entry,
  // counting the flit in the read stage and the one leaving this cycle.
  assign flit_claimed_s1 = RoomW'(flit_count_s3) + RoomW'(slot_valid_s2);
  assign flit_limit_s1 = RoomW'(FlitQueueDepth) + RoomW'(flit_take_s3);
  assign record_slot_s1 = flit_claimed_s1 < flit_limit_s1 && !inject_regs_gnt && !regs_ctrl_flush;

  assign walk_busy_s1 = walk_left_q != '0;
  assign walk_issue_s1 = walk_busy_s1 && record_slot_s1;

  // The first record of a list is read straight from the neuron entry, so
  // lists of one record follow each other without a gap.
  assign lookup_marker_go_s1 = lookup_valid_s1 && !walk_busy_s1 && lookup_marker_s1 && record_slot_s1;
  assign lookup_zero_s1 = lookup_valid_s1 && !walk_busy_s1 && !lookup_marker_s1
      && lookup_entry_s1.count == '0 && !regs_ctrl_flush;
  assign lookup_first_s1 = lookup_valid_s1 && !walk_busy_s1 && !lookup_marker_s1
      && lookup_entry_s1.count != '0 && record_slot_s1;
  assign lookup_done_s1 = lookup_marker_go_s1 || lookup_zero_s1 || lookup_first_s1;

  assign record_read_s1 = walk_issue_s1 || lookup_first_s1;
  assign record_index_s1 = walk_busy_s1 ? walk_index_q : lookup_entry_s1.base;
  assign slot_step_s1 = walk_busy_s1 ? walk_step_q : lookup_step_s1;
  assign slot_valid_s1 = record_read_s1 || lookup_marker_go_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_left_q <= '0;
    end else begin
      if (regs_ctrl_flush) walk_left_q <= '0;
      else if (lookup_first_s1) walk_left_q <= lookup_entry_s1.count - RECORD_COUNT_W'(1);
      else if (walk_issue_s1) walk_left_q <= walk_left_q - RECORD_COUNT_W'(1);
    end
  end

  // The index wraps at the end of the table
  always_ff @(posedge clk) begin
    if (record_read_s1) walk_index_q <= record_index_s1 + RECORD_IDX_W'(1);
    if (lookup_first_s1) walk_step_q <= lookup_step_s1;
  end

  // ==========================================================================
  // Record table, two pairs of two halves
  // ==========================================================================
  // Index bit 11 picks the pair. The low half holds mask [37:0], the high
  // half mask [63:38] and the axon, and a write fills both in one cycle.
  for (genvar p = 0; p < Pairs; p++) begin : g_pair
    assign record_regs_hit[p] = inject_regs_gnt && regs_inject_record
        && regs_inject_addr[MacroAddrW] == 1'(p);
    assign record_walk_hit[p] = record_read_s1 && record_index_s1[MacroAddrW] == 1'(p);
    assign record_ce[p] = record_regs_hit[p] || record_walk_hit[p];
    assign record_we[p] = inject_regs_gnt && regs_inject_we;
    assign record_addr[p] = inject_regs_gnt ? regs_inject_addr[MacroAddrW-1:0] : record_index_s1[MacroAddrW-1:0];

    for (genvar h = 0; h < Halves; h++) begin : g_half
      pb_ram_sp_2048x39 u_record_ram (
          .clk  (clk),
          .ce   (record_ce[p]),
          .we   (record_we[p]),
          .addr (record_addr[p]),
          .wdata(MacroW'(regs_inject_wdata[h*HalfW+:HalfW])),
          .rdata(record_rdata[p][h])
      );
    end

    assign record_word[p] = {record_rdata[p][1][HalfW-1:0], record_rdata[p][0][HalfW-1:0]};
  end

  // ==========================================================================
  // Flit build (s2)
  // ==========================================================================
  // The pair flags are one-hot for a record and zero for a marker, so one
  // AND-OR picks the read data and clears a marker's mask and axon, and the
  // marker flag is left with a few control loads.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_s2  <= 1'b0;
      slot_marker_s2 <= 1'b0;
      slot_pair_s2   <= '0;
    end else begin
      slot_valid_s2 <= slot_valid_s1;
      if (slot_valid_s1) begin
        slot_marker_s2 <= lookup_marker_go_s1;
        slot_pair_s2   <= record_walk_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid_s1) slot_step_s2 <= slot_step_s1;
  end

  always_comb begin
    record_data_s2 = '0;
    for (int p = 0; p < Pairs; p++) begin
      record_data_s2 = record_data_s2 | (record_word[p] & {RECORD_W{slot_pair_s2[p]}});
    end
  end

  assign record_s2       = pb_mesh_record_t'(record_data_s2);
  assign record_mask_s2  = record_s2.mask & MaskInRange;
  assign record_event_s2 = slot_valid_s2 && !slot_marker_s2 && !regs_ctrl_flush;
  assign record_range_s2 = record_event_s2 && (record_s2.mask & ~MaskInRange) != '0;
  assign record_empty_s2 = record_event_s2 && record_mask_s2 == '0;

  always_comb begin
    flit_s2.mask = record_mask_s2;
    flit_s2.axon = record_s2.axon;
    flit_s2.step = slot_step_s2;
    flit_s2.kind = slot_marker_s2 ? FLIT_MARKER : FLIT_EVENT;
  end

  assign flit_push_s2 = slot_valid_s2 && !regs_ctrl_flush && (slot_marker_s2 || !record_empty_s2);

  // ==========================================================================
  // Flit queue (s3)
  // ==========================================================================
  // The queue is a head register and a spare behind it, so the local input
  // is driven from flops. A flit slot loads its data before the empty-mask
  // check is known, and only the valid flags wait for that check, so the
  // wide load enables depend on flops alone.
  assign flit_empty_s3 = !flit_head_valid_s3;
  assign flit_full_s3 = flit_spare_valid_s3;
  assign flit_count_s3 = FlitCountW'(flit_head_valid_s3) + FlitCountW'(flit_spare_valid_s3);

  // The head is offered until taken. FLUSH withdraws it and drains the queue.
  assign inject_input_valid = flit_head_valid_s3 && !regs_ctrl_flush;
  assign inject_input_flit = flit_head_s3;
  assign flit_take_s3 = inject_input_valid && input_inject_ready;
  assign flit_pop_s3 = flit_take_s3 || (regs_ctrl_flush && flit_head_valid_s3);
  assign marker_taken = flit_take_s3 && flit_head_s3.kind == FLIT_MARKER;

  // A new flit goes to the head when the head is free after this cycle and
  // to the spare when the head stays or moves up from the spare
  assign flit_head_shift_s3 = flit_pop_s3 && flit_spare_valid_s3;
  assign flit_head_open_s3 = (flit_empty_s3 || flit_pop_s3) && !flit_spare_valid_s3;
  assign flit_spare_open_s3 = flit_head_valid_s3 && (flit_pop_s3 == flit_spare_valid_s3);

  always_comb begin
    flit_count_next_s3 = flit_count_s3;
    if (flit_push_s2 && !flit_pop_s3) flit_count_next_s3 = flit_count_s3 + FlitCountW'(1);
    if (flit_pop_s3 && !flit_push_s2) flit_count_next_s3 = flit_count_s3 - FlitCountW'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flit_head_valid_s3  <= 1'b0;
      flit_spare_valid_s3 <= 1'b0;
    end else if (flit_push_s2 || flit_pop_s3) begin
      flit_head_valid_s3  <= flit_count_next_s3 != '0;
      flit_spare_valid_s3 <= flit_count_next_s3 == FlitCountW'(FlitQueueDepth);
    end
  end

  always_ff @(posedge clk) begin
    if (flit_head_shift_s3) flit_head_s3 <= flit_spare_s3;
    else if (slot_valid_s2 && flit_head_open_s3) flit_head_s3 <= flit_s2;
    if (slot_valid_s2 && flit_spare_open_s3) flit_spare_s3 <= flit_s2;
  end

  // ==========================================================================
  // Table read data
  // ==========================================================================
  // One-hot source flags zero the read data outside a table read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_neuron_q <= 1'b0;
      table_pair_q   <= '0;
    end else begin
      table_neuron_q <= inject_regs_gnt && !regs_inject_record && !regs_inject_we;
      table_pair_q   <= record_regs_hit & ~record_we;
    end
  end

  always_comb begin
    table_record_data = '0;
    for (int p = 0; p < Pairs; p++) begin
      table_record_data = table_record_data | (record_word[p] & {RECORD_W{table_pair_q[p]}});
    end
  end

  assign inject_regs_rvalid = table_neuron_q || table_pair_q != '0;
  assign inject_regs_rdata  = table_record_data
      | (RECORD_W'(neuron_rdata[NEURON_ENTRY_W-1:0]) & {RECORD_W{table_neuron_q}});

  // ==========================================================================
  // Event pulses
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_regs_spike          <= 1'b0;
      inject_regs_flit           <= 1'b0;
      inject_regs_err_mask_range <= 1'b0;
      inject_regs_err_empty_mask <= 1'b0;
      inject_regs_err_zero_count <= 1'b0;
      inject_regs_err_spike_step <= 1'b0;
    end else begin
      inject_regs_spike          <= port_fire;
      inject_regs_flit           <= flit_take_s3 && flit_head_s3.kind == FLIT_EVENT;
      inject_regs_err_mask_range <= record_range_s2;
      inject_regs_err_empty_mask <= record_empty_s2;
      inject_regs_err_zero_count <= lookup_zero_s1;
      inject_regs_err_spike_step <= port_fire && !port_in_step;
    end
  end

  assign inject_idle = queue_empty && !lookup_valid_s1 && !walk_busy_s1 && !slot_valid_s2
      && flit_empty_s3 && !marker_wait_q && !marker_pending_q;

endmodule
