// ============================================================================
// pb_mesh_eject.sv : ejection queue and event port
// ============================================================================

module pb_mesh_eject
  import pb_mesh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Switch
    input  logic          switch_eject_valid,
    // The local copy of a flit needs no mask
    /* verilator lint_off UNUSEDSIGNAL */
    input  pb_mesh_flit_t switch_eject_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          eject_switch_ready,

    // Event port
    output logic                m_axis_evt_tvalid,
    input  logic                m_axis_evt_tready,
    output logic [STREAM_W-1:0] m_axis_evt_tdata,

    // Control and status
    input  logic              regs_ctrl_tile_en,
    input  logic              regs_ctrl_flush,
    output logic              eject_barrier_marker,
    output logic [STEP_W-1:0] eject_barrier_marker_step,
    output logic              eject_regs_event,
    output logic              eject_regs_sink,
    output logic              eject_regs_evt_waiting,
    output logic              eject_idle
);

  localparam int unsigned PtrW = $clog2(EJECT_DEPTH);
  localparam int unsigned CountW = $clog2(EJECT_DEPTH + 1);

  typedef struct packed {
    pb_mesh_kind_e     kind;
    logic [STEP_W-1:0] step;
    logic [AXON_W-1:0] axon;
  } eject_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  eject_entry_t              switch_entry;
  logic                      incoming_valid_q;
  eject_entry_t              incoming_entry_q;

  eject_entry_t              queue_head;
  logic                      queue_push;
  logic                      queue_pop;
  logic                      queue_empty;
  eject_entry_t              queue_mem_q      [EJECT_DEPTH];
  logic         [  PtrW-1:0] write_ptr_q;
  logic         [  PtrW-1:0] read_ptr_q;
  logic         [CountW-1:0] queue_count_q;
  logic         [CountW-1:0] queue_count_next;
  logic                      ready_q;

  logic                      head_valid;
  eject_entry_t              head_entry;
  logic                      head_bypass;
  logic                      head_take;
  logic                      head_is_event;

  logic                      port_valid_q;
  logic         [STEP_W-1:0] port_step_q;
  logic         [AXON_W-1:0] port_axon_q;
  logic                      port_fire;
  logic                      port_free;
  logic                      port_load;
  logic                      port_pending;

  logic                      marker_take;
  logic                      event_sink;
  logic                      event_pulse_q;
  logic                      sink_pulse_q;
  logic                      marker_pulse_q;
  logic         [STEP_W-1:0] marker_step_q;

  // ==========================================================================
  // Incoming register
  // ==========================================================================
  // The local copy is registered before it reaches the queue, because the
  // grant comes from the input buffers through the switch arbiters in the
  // same cycle.
  assign switch_entry = '{
          kind: switch_eject_flit.kind,
          step: switch_eject_flit.step,
          axon: switch_eject_flit.axon
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) incoming_valid_q <= 1'b0;
    else incoming_valid_q <= switch_eject_valid && !regs_ctrl_flush;
  end

  always_ff @(posedge clk) begin
    if (switch_eject_valid) incoming_entry_q <= switch_entry;
  end

  // ==========================================================================
  // Head selection
  // ==========================================================================
  // An empty queue hands the incoming flit straight to the head, so an event
  // reaches tvalid two cycles after the switch grants it.
  assign head_bypass = queue_empty && incoming_valid_q;
  assign head_valid = !queue_empty || incoming_valid_q;
  assign head_entry = queue_empty ? incoming_entry_q : queue_head;
  assign head_is_event = head_entry.kind == FLIT_EVENT;

  // With TILE_EN set the head waits until the port register is empty or
  // hands its beat over, so a marker leaves only after the events ahead of
  // it. With TILE_EN clear the head is sunk or consumed around a waiting beat,
  // so a tile that holds tready low cannot stall the barrier.
  assign port_fire = port_valid_q && m_axis_evt_tready;
  assign port_free = !port_valid_q || m_axis_evt_tready;
  assign head_take = head_valid && !regs_ctrl_flush && (port_free || !regs_ctrl_tile_en);
  assign port_load = head_take && head_is_event && regs_ctrl_tile_en;

  // ==========================================================================
  // Queue
  // ==========================================================================
  // FLUSH clears the queue at once, drops every incoming flit and holds the
  // switch off
  assign queue_push = incoming_valid_q && !regs_ctrl_flush && !(head_bypass && head_take);
  assign queue_pop = !queue_empty && head_take;

  always_ff @(posedge clk) begin
    if (queue_push) queue_mem_q[write_ptr_q] <= incoming_entry_q;
  end

  assign queue_head  = queue_mem_q[read_ptr_q];
  assign queue_empty = queue_count_q == '0;

  always_comb begin
    queue_count_next = queue_count_q;
    if (queue_push && !queue_pop) queue_count_next = queue_count_q + CountW'(1);
    if (queue_pop && !queue_push) queue_count_next = queue_count_q - CountW'(1);
  end

  // Ready leaves room for the flit in the incoming register and for one more
  // granted while ready is high. The grant itself is not used, to keep the
  // switch out of this flop's cone.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      queue_count_q <= '0;
      ready_q       <= 1'b0;
    end else if (regs_ctrl_flush) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      queue_count_q <= '0;
      ready_q       <= 1'b0;
    end else begin
      if (queue_push) write_ptr_q <= write_ptr_q + PtrW'(1);
      if (queue_pop) read_ptr_q <= read_ptr_q + PtrW'(1);
      if (queue_push != queue_pop) queue_count_q <= queue_count_next;
      ready_q <= queue_count_next + CountW'(ready_q) < CountW'(EJECT_DEPTH);
    end
  end

  assign eject_switch_ready = ready_q;

  // ==========================================================================
  // Event port register
  // ==========================================================================
  // A waiting beat is never withdrawn, whatever TILE_EN and FLUSH do. Only
  // the handshake or a router reset empties the register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) port_valid_q <= 1'b0;
    else if (port_free) port_valid_q <= port_load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_step_q <= '0;
      port_axon_q <= '0;
    end else if (port_load) begin
      port_step_q <= head_entry.step;
      port_axon_q <= head_entry.axon;
    end
  end

  // A waiting beat keeps the router from being empty only while the tile
  // takes part
  assign port_pending = port_valid_q && regs_ctrl_tile_en;

  assign m_axis_evt_tvalid = port_valid_q;
  assign m_axis_evt_tdata = pb_mesh_evt_beat_t'{
          tag: port_step_q,
          reserved: '0,
          axon: port_axon_q
      };

  // ==========================================================================
  // Status
  // ==========================================================================
  // The pulses leave from flops, so the counters and the barrier see them one
  // cycle after the port handshake or the head take.
  assign marker_take = head_take && !head_is_event;
  assign event_sink = head_take && head_is_event && !regs_ctrl_tile_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_pulse_q  <= 1'b0;
      sink_pulse_q   <= 1'b0;
      marker_pulse_q <= 1'b0;
    end else begin
      event_pulse_q  <= port_fire;
      sink_pulse_q   <= event_sink;
      marker_pulse_q <= marker_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_step_q <= '0;
    else if (marker_take) marker_step_q <= head_entry.step;
  end

  assign eject_barrier_marker      = marker_pulse_q;
  assign eject_barrier_marker_step = marker_step_q;
  assign eject_regs_event          = event_pulse_q;
  assign eject_regs_sink           = sink_pulse_q;
  assign eject_regs_evt_waiting    = port_valid_q;
  assign eject_idle                = !incoming_valid_q && queue_empty && !port_pending;

endmodule
