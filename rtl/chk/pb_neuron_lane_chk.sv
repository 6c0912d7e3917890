// ============================================================================
// pb_neuron_lane_chk.sv : assertions for the neuron lane
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_neuron_lane_chk
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               bank_lane_charge_valid,
    input logic               lane_egress_valid,
    input logic [LOCAL_W-1:0] lane_egress_index,
    input logic               lane_seq_done,

    input logic                      tport_nstate_req,
    input logic                      tport_nstate_we,
    input logic [NSTATE_WORD_AW-1:0] tport_nstate_addr,
    input logic [ NSTATE_DATA_W-1:0] tport_nstate_wdata,
    input logic                      nstate_tport_gnt,
    input logic                      nstate_tport_rvalid,

    input logic lane_busy_q,
    input logic lane_start,
    input logic lane_read,
    input logic lane_write,
    input logic valid_s0,
    input logic charge_pop
);

  localparam logic [LOCAL_W-1:0] LastIndex = LOCAL_W'(BANK_NEURONS - 1);
  localparam int unsigned ChargeGap = RING_LANES;

  // First charge word to the last state write: the state word of the last
  // neuron pair is read at 2 * (words - 1) and written seven cycles later.
  localparam int unsigned SweepCycles = 2 * (NSTATE_WORDS - 1) + 7;

  // ==========================================================================
  // Shadow counts
  // ==========================================================================
  logic [          1:0] charge_count_q;
  logic [RING_WORD_W:0] charge_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_count_q <= '0;
      charge_words_q <= '0;
    end else begin
      charge_count_q <= charge_count_q + 2'(bank_lane_charge_valid) - 2'(charge_pop);
      if (lane_seq_done) begin
        charge_words_q <= '0;
      end else if (bank_lane_charge_valid) begin
        charge_words_q <= charge_words_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Charge buffer
  // ==========================================================================
  a_charge_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid && !charge_pop |-> charge_count_q < 2'd2);

  a_charge_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) valid_s0 |-> charge_count_q != '0);

  a_charge_words_per_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid |-> charge_words_q < (RING_WORD_W + 1)'(RING_WORDS));

  // The update runs without stalls, so the bank must keep its Clear cadence
  a_charge_cadence :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid && (charge_words_q < (RING_WORD_W + 1)'(RING_WORDS - 1))
    |-> ##ChargeGap bank_lane_charge_valid);

  a_charge_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid |=> !bank_lane_charge_valid [* (ChargeGap - 1)]);

  a_charge_not_in_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_busy_q && (charge_words_q == (RING_WORD_W + 1)'(RING_WORDS)) |-> !bank_lane_charge_valid);

  // ==========================================================================
  // State macro schedule
  // ==========================================================================
  a_read_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(lane_read && lane_write));

  a_read_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read |=> !lane_read);

  a_write_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) lane_write |=> !lane_write);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) lane_start |-> ##SweepCycles lane_seq_done);

  a_done_is_write :
  assert property (@(posedge clk) disable iff (!rst_n) lane_seq_done |-> lane_write);

  // ==========================================================================
  // Egress order
  // ==========================================================================
  a_egress_first :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      lane_egress_valid
  ) |-> lane_egress_index == '0);

  a_egress_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_egress_valid && (lane_egress_index != LastIndex)
    |=> lane_egress_valid && (lane_egress_index == $past(
      lane_egress_index
  ) + 1'b1));

  a_egress_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_egress_valid && (lane_egress_index == LastIndex) |=> lane_seq_done);

  // ==========================================================================
  // Table port
  // ==========================================================================
  a_tport_not_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) lane_busy_q |-> !tport_nstate_req);

  a_tport_gnt_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    nstate_tport_gnt |-> tport_nstate_req && !lane_busy_q && !lane_read && !lane_write);

  a_tport_gnt_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_nstate_req && !lane_busy_q && !lane_start |-> nstate_tport_gnt);

  a_tport_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_nstate_req && !nstate_tport_gnt
    |=> tport_nstate_req
        && $stable(
      {tport_nstate_we, tport_nstate_addr, tport_nstate_wdata}
  ));

  a_tport_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) nstate_tport_rvalid == $past(
      nstate_tport_gnt && !tport_nstate_we
  ));

endmodule
// verilator lint_on SYNCASYNCNET
