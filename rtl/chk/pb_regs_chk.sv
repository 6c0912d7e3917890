// ============================================================================
// pb_regs_chk.sv : assertions for the register file
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_regs_chk
  import pb_pkg::*;
#(
    parameter int unsigned APB_ADDR_W   = 12,
    parameter int unsigned NUM_COUNTERS = 7,
    parameter int unsigned INC_W        = 6,
    parameter int unsigned ERROR_W      = 6
) (
    input logic clk,
    input logic rst_n,

    // APB3 slave
    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [          31:0] s_apb_pwdata,
    input logic [          31:0] s_apb_prdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr,

    // Sequencer and lanes
    input logic                           regs_seq_enable,
    input logic                           regs_seq_ring_clear,
    input logic                           regs_seq_step_wr,
    input logic                           regs_seq_profile_pending,
    input pb_profile_t [NUM_PROFILES-1:0] regs_lane_profiles,
    input logic                           seq_regs_phase_busy,

    // Internal state
    input logic               apb_write,
    input logic               hi_write_q,
    input logic               counter_clear,
    input logic [       31:0] counter_q    [NUM_COUNTERS],
    input logic [  INC_W-1:0] counter_inc  [NUM_COUNTERS],
    input logic [ERROR_W-1:0] error_q,
    input logic [ERROR_W-1:0] error_set,
    input logic [ERROR_W-1:0] error_clear
);

  // ==========================================================================
  // APB protocol
  // ==========================================================================
  // The master is not reset with the block and may finish an access that
  // began in reset. Its rules start only where rst_n is sampled high, and an
  // access phase in the first cycle after reset belongs to a setup in reset.
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable);

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && s_apb_psel && s_apb_penable && !s_apb_pready |=> s_apb_psel && s_apb_penable && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  // A reset held from time zero has no falling edge, so the flops are only
  // cleared at the first clock of it.
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_apb_pready);

  // PREADY is a flop cleared by reset, so the first cycle after reset may wait
  a_wait_only_for_profile :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $past(
      rst_n
  ) && s_apb_psel && s_apb_penable && !s_apb_pready |-> hi_write_q && regs_seq_profile_pending);

  // ==========================================================================
  // Access after reset
  // ==========================================================================
  // The first cycle after reset is the one whose closing edge is the first
  // to sample rst_n high, so the edge before it sampled rst_n low.
  logic apb_access;
  logic apb_done;
  logic setup_seen_q;

  assign apb_access = s_apb_psel && s_apb_penable;
  assign apb_done   = apb_access && s_apb_pready;

  // Setup phase sampled out of reset and not yet completed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) setup_seen_q <= 1'b0;
    else if (s_apb_psel && !s_apb_penable) setup_seen_q <= 1'b1;
    else if (apb_done) setup_seen_q <= 1'b0;
  end

  a_not_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(rst_n) |-> !s_apb_pready);

  a_first_setup_seen :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) && s_apb_psel && !s_apb_penable |=> s_apb_pready);

  a_unseen_access_completes :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) && apb_access |=> s_apb_pready);

  a_unseen_access_error :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_done && !setup_seen_q |-> s_apb_pslverr && s_apb_prdata == '0 && !apb_write);

  a_unseen_access_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && !setup_seen_q |=>
      !regs_seq_ring_clear && !regs_seq_step_wr && !regs_seq_profile_pending
      && $stable(
      regs_seq_enable
  ) && $stable(
      regs_lane_profiles
  ));

  // ==========================================================================
  // Pulses to the sequencer
  // ==========================================================================
  a_ring_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_ring_clear |=> !regs_seq_ring_clear);

  a_step_write_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_seq_step_wr |=> !regs_seq_step_wr);

  // ==========================================================================
  // Profiles
  // ==========================================================================
  a_pending_commits_after_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    regs_seq_profile_pending && !seq_regs_phase_busy |=> !regs_seq_profile_pending);

  a_profiles_stable_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) seq_regs_phase_busy |=> $stable(
      regs_lane_profiles
  ));

  // ==========================================================================
  // Counters and error flags
  // ==========================================================================
  // A shadow copy of each counter adds every increment, clear or not
  for (genvar c = 0; c < NUM_COUNTERS; c++) begin : g_counter
    logic [31:0] shadow_q;
    logic        shadow_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        shadow_q       <= '0;
        shadow_valid_q <= 1'b0;
      end else begin
        shadow_q       <= (counter_clear ? 32'd0 : counter_q[c]) + 32'(counter_inc[c]);
        shadow_valid_q <= 1'b1;
      end
    end

    a_counter_exact :
    assert property (@(posedge clk) disable iff (!rst_n) shadow_valid_q |-> counter_q[c] == shadow_q);
  end

  for (genvar e = 0; e < ERROR_W; e++) begin : g_error
    a_error_set :
    assert property (@(posedge clk) disable iff (!rst_n) error_set[e] |=> error_q[e]);

    a_error_sticky :
    assert property (@(posedge clk) disable iff (!rst_n) error_q[e] && !error_clear[e] |=> error_q[e]);

    a_error_cause :
    assert property (@(posedge clk) disable iff (!rst_n) !error_q[e] && !error_set[e] |=> !error_q[e]);
  end

endmodule
// verilator lint_on SYNCASYNCNET
