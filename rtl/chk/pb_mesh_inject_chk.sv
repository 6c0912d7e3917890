// ============================================================================
// pb_mesh_inject_chk.sv : assertions for pb_mesh_inject
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_inject_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X   = 8,
    parameter int unsigned MESH_Y   = 8,
    parameter int unsigned PAIRS    = 2,
    parameter int unsigned MACRO_ADDR_W = 11
) (
    input logic clk,
    input logic rst_n,

    input logic                s_axis_spk_tvalid,
    input logic                s_axis_spk_tready,
    input logic [STREAM_W-1:0] s_axis_spk_tdata,

    input logic [STEP_W-1:0] barrier_step,
    input logic              barrier_inject_open,
    input logic              barrier_inject_marker_req,
    input logic              inject_barrier_marker_pending,
    input logic              regs_ctrl_flush,

    input logic          inject_input_valid,
    input pb_mesh_flit_t inject_input_flit,
    input logic          input_inject_ready,

    input logic regs_inject_req,
    input logic regs_inject_we,
    input logic inject_regs_gnt,
    input logic inject_regs_rvalid,

    input logic inject_regs_spike,
    input logic inject_regs_flit,
    input logic inject_regs_err_spike_step,
    input logic inject_idle,

    // Internal
    input logic                    port_take,
    input logic                    marker_wait_q,
    input logic                    marker_taken,
    input logic                    queue_push,
    input logic                    queue_pop,
    input logic                    queue_full,
    input logic                    queue_empty,
    input logic                    neuron_ce,
    input logic                    neuron_we,
    input logic [MACRO_ADDR_W-1:0] neuron_addr,
    input logic                    neuron_read_s0,
    input logic [       PAIRS-1:0] record_ce,
    input logic [       PAIRS-1:0] record_we,
    input logic [MACRO_ADDR_W-1:0] record_addr        [PAIRS],
    input logic                    record_read_s1,
    input logic                    lookup_zero_s1,
    input logic                    lookup_first_s1,
    input logic                    lookup_marker_go_s1,
    input logic                    walk_busy_s1,
    input logic                    slot_valid_s2,
    input logic                    slot_marker_s2,
    input logic [       PAIRS-1:0] slot_pair_s2,
    input logic                    flit_push_s2,
    input logic                    flit_pop_s3,
    input logic                    flit_full_s3,
    input logic                    flit_empty_s3,
    input logic                    flit_head_valid_s3,
    input logic                    flit_spare_valid_s3,
    input logic                    table_neuron_q,
    input logic [       PAIRS-1:0] table_pair_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam int unsigned MeshUsed = MESH_X * MESH_Y;
  localparam logic [MESH_TILES-1:0] MaskInRange = {MESH_TILES{1'b1}} >> (MESH_TILES - MeshUsed);

  logic              fire;
  logic              in_step;
  logic              flit_wait;
  logic              flit_take;
  // Reserved bits of the beat are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  pb_mesh_spk_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat      = pb_mesh_spk_beat_t'(s_axis_spk_tdata);
  assign fire      = s_axis_spk_tvalid && s_axis_spk_tready;
  assign in_step   = barrier_inject_open && beat.step == barrier_step;
  assign flit_wait = inject_input_valid && !input_inject_ready;
  assign flit_take = inject_input_valid && input_inject_ready;

  // ==========================================================================
  // Spike port
  // ==========================================================================
  // Checked from the second sampled cycle of reset, because a reset that is
  // low from time zero clears the ready flop only at the first clock edge.
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_spk_tready);

  a_no_ready_first_cycle :
  assert property (!$past(rst_n) |-> !s_axis_spk_tready);

  a_ready_from_queue :
  assert property ($past(rst_n) |-> s_axis_spk_tready == (!queue_full && !marker_wait_q));

  a_spike_held :
  assert property (s_axis_spk_tvalid && !s_axis_spk_tready |=> s_axis_spk_tvalid && $stable(
      s_axis_spk_tdata
  ));

  a_spike_counted :
  assert property ($past(rst_n) |-> inject_regs_spike == $past(fire));

  a_spike_step_error :
  assert property ($past(rst_n) |-> inject_regs_err_spike_step == $past(fire && !in_step));

  a_take_in_step :
  assert property (port_take |-> fire && in_step && !regs_ctrl_flush);

  a_take_when_allowed :
  assert property (fire && in_step && !regs_ctrl_flush |-> port_take);

  // ==========================================================================
  // Queues
  // ==========================================================================
  a_queue_no_overflow :
  assert property (queue_push |-> !queue_full);

  a_queue_no_underflow :
  assert property (queue_pop |-> !queue_empty);

  a_queue_one_push :
  assert property (!(port_take && marker_wait_q));

  a_flit_queue_no_overflow :
  assert property (flit_push_s2 |-> !flit_full_s3);

  a_flit_queue_no_underflow :
  assert property (flit_pop_s3 |-> !flit_empty_s3);

  a_flush_stops_intake :
  assert property (regs_ctrl_flush |-> !queue_push && !flit_push_s2);

  a_spare_behind_head :
  assert property (flit_spare_valid_s3 |-> flit_head_valid_s3);

  // The pair flags pick the record data and clear it for a marker
  a_pair_for_record :
  assert property (slot_valid_s2 && !slot_marker_s2 |-> $onehot(slot_pair_s2));

  a_no_pair_for_marker :
  assert property (slot_valid_s2 && slot_marker_s2 |-> slot_pair_s2 == '0);

  a_table_read_one_source :
  assert property ($onehot0({table_neuron_q, table_pair_q}));

  // ==========================================================================
  // Macros
  // ==========================================================================
  a_neuron_ce_known :
  assert property (!$isunknown(neuron_ce));

  a_neuron_ctrl_known :
  assert property (neuron_ce |-> !$isunknown({neuron_we, neuron_addr}));

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    a_record_ce_known :
    assert property (!$isunknown(record_ce[p]));

    a_record_ctrl_known :
    assert property (record_ce[p] |-> !$isunknown({record_we[p], record_addr[p]}));

    a_record_write_by_regs :
    assert property (record_ce[p] && record_we[p] |-> inject_regs_gnt);
  end

  a_neuron_write_by_regs :
  assert property (neuron_ce && neuron_we |-> inject_regs_gnt);

  a_one_user_neuron :
  assert property (!(inject_regs_gnt && neuron_read_s0));

  a_one_user_record :
  assert property (!(inject_regs_gnt && record_read_s1));

  a_gnt_same_cycle :
  assert property (regs_inject_req |-> inject_regs_gnt);

  a_gnt_only_on_req :
  assert property (inject_regs_gnt |-> regs_inject_req);

  a_rvalid_after_read :
  assert property ($past(
      rst_n
  ) |-> inject_regs_rvalid == $past(
      inject_regs_gnt && !regs_inject_we
  ));

  // ==========================================================================
  // Flits
  // ==========================================================================
  a_valid_known :
  assert property (!$isunknown(inject_input_valid));

  a_flit_known :
  assert property (inject_input_valid |-> !$isunknown(inject_input_flit));

  a_flit_held :
  assert property (flit_wait && !regs_ctrl_flush |=>
      regs_ctrl_flush || (inject_input_valid && $stable(
      inject_input_flit
  )));

  a_no_valid_in_flush :
  assert property (regs_ctrl_flush |-> !inject_input_valid);

  a_event_mask_in_range :
  assert property (inject_input_valid && inject_input_flit.kind == FLIT_EVENT |->
      (inject_input_flit.mask & ~MaskInRange) == '0 && inject_input_flit.mask != '0);

  a_marker_fields_zero :
  assert property (inject_input_valid && inject_input_flit.kind == FLIT_MARKER |->
      inject_input_flit.mask == '0 && inject_input_flit.axon == '0);

  a_flit_counted :
  assert property ($past(
      rst_n
  ) |-> inject_regs_flit == $past(
      flit_take && inject_input_flit.kind == FLIT_EVENT
  ));

  // ==========================================================================
  // Marker token
  // ==========================================================================
  // Spikes taken up to and including the request cycle must all leave the
  // lookup stage before the marker does, and the walk must be idle by then.
  logic [STEP_W-1:0] spikes_taken_q;
  logic [STEP_W-1:0] spikes_looked_up_q;
  logic [STEP_W-1:0] spikes_ahead_q;
  logic [STEP_W-1:0] marker_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spikes_taken_q     <= '0;
      spikes_looked_up_q <= '0;
      spikes_ahead_q     <= '0;
      marker_step_q      <= '0;
    end else begin
      spikes_taken_q <= spikes_taken_q + STEP_W'(port_take);
      if (regs_ctrl_flush) spikes_looked_up_q <= spikes_taken_q;
      else spikes_looked_up_q <= spikes_looked_up_q + STEP_W'(lookup_zero_s1 || lookup_first_s1);
      if (barrier_inject_marker_req) begin
        spikes_ahead_q <= spikes_taken_q + STEP_W'(port_take);
        marker_step_q  <= barrier_step;
      end
    end
  end

  a_one_marker_at_a_time :
  assert property (barrier_inject_marker_req |-> !inject_barrier_marker_pending);

  a_marker_behind_spikes :
  assert property (lookup_marker_go_s1 |-> !walk_busy_s1 && spikes_looked_up_q == spikes_ahead_q);

  a_marker_step :
  assert property (marker_taken |-> inject_input_flit.step == marker_step_q);

  a_pending_set :
  assert property (barrier_inject_marker_req && !regs_ctrl_flush |=> inject_barrier_marker_pending);

  a_pending_held :
  assert property (inject_barrier_marker_pending && !marker_taken && !regs_ctrl_flush |=>
      inject_barrier_marker_pending);

  a_pending_cleared :
  assert property (marker_taken || regs_ctrl_flush |=> !inject_barrier_marker_pending);

  a_marker_taken_pending :
  assert property (marker_taken |-> inject_barrier_marker_pending);

  a_idle_no_pending :
  assert property (inject_idle |-> !inject_barrier_marker_pending && !inject_input_valid);

endmodule
// verilator lint_on SYNCASYNCNET
