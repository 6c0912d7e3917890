// ============================================================================
// pb_ingress_chk.sv : assertions for pb_ingress
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_ingress_chk
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                s_axis_evt_tvalid,
    input logic                s_axis_evt_tready,
    input logic [STREAM_W-1:0] s_axis_evt_tdata,

    input logic [    STEP_W-1:0] seq_ingress_step,
    input logic                  seq_ingress_drain_done,
    input logic                  seq_ingress_step_change,
    input logic                  seq_ingress_dispatch_en,
    input logic                  ingress_seq_accept,
    input logic                  ingress_seq_accept_epoch,
    input logic                  ingress_seq_lookup,
    input logic                  ingress_seq_lookup_epoch,
    input logic [LIST_LEN_W-1:0] ingress_seq_lookup_length,

    input logic ingress_regs_accepted,
    input logic ingress_regs_late,
    input logic ingress_regs_out_of_window,

    input logic          ingress_fetch_desc_valid,
    input logic          fetch_ingress_desc_ready,
    input pb_list_desc_t ingress_fetch_desc,

    input logic                        tport_axon_req,
    input logic                        tport_axon_we,
    input logic           [AXON_W-2:0] tport_axon_addr,
    input pb_axon_entry_t [       1:0] tport_axon_wdata,
    input logic                        axon_tport_gnt,
    input logic                        axon_tport_rvalid,

    // Internal
    input logic queue_full,
    input logic dispatch_s0,
    input logic lookup_valid_s1,
    input logic lookup_epoch_s1,
    input logic desc_push_s1
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [STEP_W-1:0] evt_tag;
  logic              evt_wait;
  logic              desc_wait;
  logic              tport_wait;
  logic [       2:0] outcome;
  logic              fire;
  logic              tag_now;
  logic              tag_prev;
  logic [STEP_W-1:0] step_prev;

  assign evt_tag    = s_axis_evt_tdata[STREAM_W-1-:STEP_W];
  assign fire       = s_axis_evt_tvalid && s_axis_evt_tready;
  assign step_prev  = seq_ingress_step - STEP_W'(1);
  assign tag_now    = evt_tag == seq_ingress_step;
  assign tag_prev   = evt_tag == step_prev;

  assign evt_wait   = s_axis_evt_tvalid && !s_axis_evt_tready;
  assign desc_wait  = ingress_fetch_desc_valid && !fetch_ingress_desc_ready;
  assign tport_wait = tport_axon_req && !axon_tport_gnt;
  assign outcome    = {ingress_regs_accepted, ingress_regs_late, ingress_regs_out_of_window};

  // ==========================================================================
  // Event port
  // ==========================================================================
  // Checked from the second sampled cycle of reset, because a reset that is
  // low from time zero clears the ready flop only at the first clock edge.
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_evt_tready);

  // The first cycle after reset is the one whose closing edge is the first
  // to sample rst_n high, so the edge before it sampled rst_n low.
  a_no_ready_first_cycle :
  assert property (!$past(rst_n) |-> !s_axis_evt_tready);

  a_no_fire_first_cycle :
  assert property (!$past(rst_n) |-> !fire);

  a_ready_second_cycle :
  assert property (!$past(rst_n) |=> s_axis_evt_tready);

  a_ready_unless_full :
  assert property ($past(rst_n) |-> s_axis_evt_tready == !queue_full);

  a_evt_held :
  assert property (evt_wait |=> s_axis_evt_tvalid && $stable(s_axis_evt_tdata));

  // ==========================================================================
  // Classification
  // ==========================================================================
  a_accept_on_fire :
  assert property (ingress_seq_accept |-> fire);

  a_accept_in_window :
  assert property (ingress_seq_accept |-> tag_now || tag_prev);

  a_accept_epoch :
  assert property (ingress_seq_accept |-> ingress_seq_accept_epoch == evt_tag[0]);

  a_now_accepted :
  assert property (fire && tag_now |-> ingress_seq_accept);

  a_prev_late_after_drain :
  assert property (fire && tag_prev && seq_ingress_drain_done && !seq_ingress_step_change |->
      !ingress_seq_accept);

  a_prev_late_after_now :
  assert property (fire && tag_now && !seq_ingress_step_change ##1
      fire && tag_prev && !seq_ingress_step_change |-> !ingress_seq_accept);

  a_one_outcome :
  assert property (fire |=> $onehot(outcome));

  a_no_outcome :
  assert property (!fire |=> outcome == '0);

  a_accept_counted :
  assert property (ingress_seq_accept |=> ingress_regs_accepted);

  a_out_of_window :
  assert property (fire && !tag_now && !tag_prev |=> ingress_regs_out_of_window);

  // ==========================================================================
  // Dispatch and lookup
  // ==========================================================================
  a_dispatch_held :
  assert property (!seq_ingress_dispatch_en |-> !dispatch_s0);

  a_lookup_follows_dispatch :
  assert property (dispatch_s0 |=> lookup_valid_s1 ##1 ingress_seq_lookup);

  a_lookup_only_after_dispatch :
  assert property (ingress_seq_lookup |-> $past(lookup_valid_s1));

  a_lookup_epoch :
  assert property (ingress_seq_lookup |-> ingress_seq_lookup_epoch == $past(lookup_epoch_s1));

  a_lookup_descriptor :
  assert property (ingress_seq_lookup |-> $past(desc_push_s1) == (ingress_seq_lookup_length != '0));

  // ==========================================================================
  // Descriptor handshake
  // ==========================================================================
  a_desc_held :
  assert property (desc_wait |=> ingress_fetch_desc_valid && $stable(ingress_fetch_desc));

  a_desc_length :
  assert property (ingress_fetch_desc_valid |-> ingress_fetch_desc.length != '0);

  a_desc_epoch :
  assert property (ingress_fetch_desc_valid |-> ingress_fetch_desc.epoch == ingress_fetch_desc.tag[0]);

  // ==========================================================================
  // Table port
  // ==========================================================================
  a_tport_req_held :
  assert property (tport_wait |=> tport_axon_req);

  a_tport_req_stable :
  assert property (tport_wait |=> $stable({tport_axon_we, tport_axon_addr, tport_axon_wdata}));

  a_tport_gnt_on_req :
  assert property (axon_tport_gnt |-> tport_axon_req);

  a_tport_within_eight :
  assert property (tport_wait [* 7] |=> axon_tport_gnt);

  a_tport_excludes_dispatch :
  assert property (!(axon_tport_gnt && dispatch_s0));

  a_tport_rvalid :
  assert property (axon_tport_rvalid == $past(axon_tport_gnt && !tport_axon_we));

endmodule
