// ============================================================================
// pb_mesh_eject_chk.sv : assertions for the ejection queue
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_eject_chk
  import pb_mesh_pkg::*;
#(
    localparam int unsigned CountW = $clog2(EJECT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic          switch_eject_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_mesh_flit_t switch_eject_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          eject_switch_ready,

    input logic                m_axis_evt_tvalid,
    input logic                m_axis_evt_tready,
    input logic [STREAM_W-1:0] m_axis_evt_tdata,

    input logic              regs_ctrl_tile_en,
    input logic              regs_ctrl_flush,
    input logic              eject_barrier_marker,
    input logic [STEP_W-1:0] eject_barrier_marker_step,
    input logic              eject_regs_event,
    input logic              eject_regs_sink,
    input logic              eject_regs_evt_waiting,
    input logic              eject_idle,

    input logic              incoming_valid_q,
    input logic [CountW-1:0] queue_count_q,
    input logic              queue_push,
    input logic              queue_pop,
    input logic              port_fire,
    input logic              port_load,
    input logic              marker_take,
    input logic              event_sink
);

  // The incoming register holds one entry beyond the queue
  localparam int unsigned HeldDepth = EJECT_DEPTH + 1;
  localparam int unsigned HeldW = $clog2(HeldDepth + 1);

  typedef struct packed {
    pb_mesh_kind_e     kind;
    logic [STEP_W-1:0] step;
    logic [AXON_W-1:0] axon;
  } held_entry_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  a_quiet_after_reset :
  assert property (after_reset_q |-> !m_axis_evt_tvalid && !eject_switch_ready
      && !eject_barrier_marker && !eject_regs_event && !eject_regs_sink);

  // ==========================================================================
  // Switch side
  // ==========================================================================
  a_push_when_ready :
  assert property (switch_eject_valid |-> eject_switch_ready);

  a_count_range :
  assert property (queue_count_q <= CountW'(EJECT_DEPTH));

  a_no_overflow :
  assert property (queue_push |-> queue_count_q != CountW'(EJECT_DEPTH) || queue_pop);

  a_no_underflow :
  assert property (queue_pop |-> queue_count_q != '0);

  // Ready keeps a place for the registered flit and one more grant
  a_ready_room :
  assert property (eject_switch_ready |-> queue_count_q + CountW'(incoming_valid_q)
      < CountW'(EJECT_DEPTH));

  // Ready is low only near full, so the switch is not held off early
  a_ready_when_room :
  assert property (!after_reset_q && !$past(
      regs_ctrl_flush
  ) && queue_count_q < CountW'(EJECT_DEPTH - 1) |-> eject_switch_ready);

  a_flush_holds_switch_off :
  assert property (regs_ctrl_flush |=> !eject_switch_ready && queue_count_q == '0
      && !incoming_valid_q);

  // ==========================================================================
  // Order of what leaves
  // ==========================================================================
  // Shadow of the incoming register and the queue, and of the port register
  // beside them. The head leaves from the front into the port register, to
  // the sink or to the barrier, one entry a cycle. The incoming flit is placed
  // behind the held ones before the front is read.
  held_entry_t                   held_q          [  HeldDepth];
  held_entry_t                   held_view       [HeldDepth+1];
  logic              [HeldW-1:0] held_count_q;
  held_entry_t                   incoming;
  held_entry_t                   front;
  logic                          front_valid;
  logic                          held_leave;
  logic                          held_push;
  logic              [HeldW-1:0] held_count_next;
  held_entry_t                   port_entry_q;
  logic                          port_open;
  pb_mesh_evt_beat_t             port_beat;

  assign incoming = '{
          kind: switch_eject_flit.kind,
          step: switch_eject_flit.step,
          axon: switch_eject_flit.axon
      };
  assign front = held_q[0];
  assign front_valid = held_count_q != '0;
  assign held_leave = port_load || marker_take || event_sink;
  assign held_push = switch_eject_valid && !regs_ctrl_flush;
  assign held_count_next = held_count_q + HeldW'(held_push) - HeldW'(held_leave);
  assign port_open = !m_axis_evt_tvalid || m_axis_evt_tready;
  assign port_beat = m_axis_evt_tdata;

  always_comb begin
    for (int unsigned i = 0; i <= HeldDepth; i++) begin
      held_view[i] = (i < HeldDepth) ? held_q[i] : incoming;
      if (HeldW'(i) == held_count_q) held_view[i] = incoming;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
    end else if (regs_ctrl_flush) begin
      held_count_q <= '0;
    end else begin
      held_count_q <= held_count_next;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < HeldDepth; i++) begin
      held_q[i] <= held_view[i+32'(held_leave)];
    end
  end

  always_ff @(posedge clk) begin
    if (port_load) port_entry_q <= front;
  end

  a_leave_within_held :
  assert property (held_leave |-> front_valid);

  a_held_within_depth :
  assert property (held_count_q <= HeldW'(HeldDepth));

  a_one_leaves :
  assert property ($onehot0({port_load, marker_take, event_sink}));

  // With TILE_EN set the head waits for the port register
  a_load_rule :
  assert property (port_load == (front_valid && front.kind == FLIT_EVENT && regs_ctrl_tile_en
      && !regs_ctrl_flush && port_open));

  a_marker_rule :
  assert property (marker_take == (front_valid && front.kind == FLIT_MARKER && !regs_ctrl_flush
      && (port_open || !regs_ctrl_tile_en)));

  // With TILE_EN clear the head goes around a waiting beat
  a_sink_rule :
  assert property (event_sink == (front_valid && front.kind == FLIT_EVENT && !regs_ctrl_tile_en
      && !regs_ctrl_flush));

  a_idle_when_empty :
  assert property (eject_idle == (!front_valid && !(m_axis_evt_tvalid && regs_ctrl_tile_en)));

  // ==========================================================================
  // Status pulses
  // ==========================================================================
  a_event_pulse :
  assert property (!after_reset_q |-> eject_regs_event == $past(
      m_axis_evt_tvalid && m_axis_evt_tready
  ));

  a_sink_pulse :
  assert property (!after_reset_q |-> eject_regs_sink == $past(event_sink));

  a_marker_pulse :
  assert property (!after_reset_q |-> eject_barrier_marker == $past(marker_take));

  a_marker_step :
  assert property (marker_take |=> eject_barrier_marker_step == $past(front.step));

  a_waiting_level :
  assert property (eject_regs_evt_waiting == m_axis_evt_tvalid);

  // ==========================================================================
  // Rate and latency
  // ==========================================================================
  // An event behind a taken beat follows in the next cycle, and an event
  // granted into an empty ejection reaches tvalid two cycles later
  a_no_bubble :
  assert property (port_fire && front_valid && front.kind == FLIT_EVENT
      && regs_ctrl_tile_en && !regs_ctrl_flush |=> m_axis_evt_tvalid);

  a_bypass :
  assert property (switch_eject_valid && !front_valid && incoming.kind == FLIT_EVENT
      && !regs_ctrl_flush ##1 regs_ctrl_tile_en && !regs_ctrl_flush && port_open
      |=> m_axis_evt_tvalid);

  // ==========================================================================
  // Event port
  // ==========================================================================
  a_beat_stable :
  assert property (m_axis_evt_tvalid && !m_axis_evt_tready |=> m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ));

  a_port_next :
  assert property (!after_reset_q |-> m_axis_evt_tvalid == $past(
      port_load || (m_axis_evt_tvalid && !m_axis_evt_tready)
  ));

  a_beat_in_order :
  assert property (m_axis_evt_tvalid |-> port_entry_q.kind == FLIT_EVENT
      && port_beat.tag == port_entry_q.step && port_beat.axon == port_entry_q.axon);

  a_reserved_zero :
  assert property (m_axis_evt_tvalid |-> port_beat.reserved == '0);

  a_fire_is_handshake :
  assert property (port_fire == (m_axis_evt_tvalid && m_axis_evt_tready));

  a_flush_empties :
  assert property (regs_ctrl_flush |=> !front_valid);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_wait_tile_en_clears :
  cover property (m_axis_evt_tvalid && !m_axis_evt_tready && $fell(regs_ctrl_tile_en));
  c_wait_flush_sets :
  cover property (m_axis_evt_tvalid && !m_axis_evt_tready && $rose(regs_ctrl_flush));
  c_marker_around_wait :
  cover property (marker_take && m_axis_evt_tvalid && !m_axis_evt_tready);
  c_sink_around_wait :
  cover property (event_sink && m_axis_evt_tvalid && !m_axis_evt_tready);
  c_taken_without_tile :
  cover property (port_fire && !regs_ctrl_tile_en);

endmodule
// verilator lint_on SYNCASYNCNET
