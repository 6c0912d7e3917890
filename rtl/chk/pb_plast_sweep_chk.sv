// ============================================================================
// pb_plast_sweep_chk.sv : assertions for the eligibility sweep
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_sweep_chk
  import pb_plast_pkg::*;
#(
    localparam int unsigned CreditW = $clog2(UPDATE_DEPTH + 1),
    localparam int unsigned Stages  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             seq_sweep_start,
    input logic             seq_sweep_learn,
    input logic             sweep_seq_done,
    input logic             seq_sweep_clear_start,
    input logic             sweep_seq_clear_done,
    // Only the row count and base are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_plast_window_t regs_sweep_window,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                             sweep_lookup_valid,
    input logic                             sweep_wb_push,
    input pb_plast_update_t                 sweep_wb_update,
    input logic                             wb_sweep_pop,
    input logic                             regs_sweep_win_req,
    input logic                             regs_sweep_win_we,
    input logic             [PLASTIC_W-1:0] regs_sweep_win_index,
    input pb_plast_row_t                    regs_sweep_win_wdata,
    input logic                             sweep_regs_win_ack,

    input logic                         learn_q,
    input logic                         sweep_active_q,
    input logic                         sweep_busy,
    input logic                         row_issue,
    input logic        [ PLASTIC_W-1:0] row_next_q,
    input logic        [    Stages-1:0] row_valid,
    input logic        [ PLASTIC_W-1:0] write_row_s6,
    input logic signed [    ELIG_W-1:0] elig_new_s6,
    input logic        [   CreditW-1:0] credit_q,
    input logic                         credit_spend,
    input logic                         credit_return_q,
    input logic                         clear_active_q,
    input logic                         win_issue,
    input logic        [PTAB_BANKS-1:0] sweep_read_bank,
    input logic        [PTAB_BANKS-1:0] sweep_write_bank,
    input logic        [PTAB_BANKS-1:0] win_bank_sel,
    input logic        [PTAB_BANKS-1:0] macro_ce
);

  // The write-back stage and its distance from the read
  localparam int unsigned WriteBackStage = 6;
  localparam int unsigned CountW = $clog2(UPDATE_DEPTH * 2 + 1);

  localparam logic signed [DELTA_W-1:0] DeltaMax = DELTA_W'(255);
  localparam logic signed [DELTA_W-1:0] DeltaMin = -DELTA_W'(255);
  localparam logic signed [ELIG_W-1:0] EligMax = ELIG_W'(32767);
  localparam logic signed [ELIG_W-1:0] EligMin = ELIG_W'(32768);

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
  assert property (after_reset_q |-> !sweep_wb_push && !sweep_seq_done && !sweep_seq_clear_done
      && !sweep_regs_win_ack && !sweep_lookup_valid && credit_q == CreditW'(UPDATE_DEPTH));

  // ==========================================================================
  // Commands
  // ==========================================================================
  a_start_when_idle :
  assert property (seq_sweep_start |-> !sweep_busy && !clear_active_q);

  a_clear_when_idle :
  assert property (seq_sweep_clear_start |-> !sweep_busy && !clear_active_q && !seq_sweep_start);

  a_count_in_range :
  assert property (seq_sweep_start |-> regs_sweep_window.count <= PCOUNT_W'(NUM_PLASTIC));

  // ==========================================================================
  // Row order
  // ==========================================================================
  // Shadow of the next row due and of the sweep in progress
  logic [PCOUNT_W-1:0] expected_row_q;
  logic                sweep_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_row_q <= '0;
      sweep_open_q   <= 1'b0;
    end else if (seq_sweep_start) begin
      expected_row_q <= '0;
      sweep_open_q   <= 1'b1;
    end else begin
      if (row_issue) expected_row_q <= expected_row_q + PCOUNT_W'(1);
      if (sweep_seq_done) sweep_open_q <= 1'b0;
    end
  end

  a_issue_in_sweep :
  assert property (row_issue |-> sweep_open_q && !seq_sweep_start);

  a_issue_in_order :
  assert property (row_issue |-> PCOUNT_W'(row_next_q) == expected_row_q
      && expected_row_q < regs_sweep_window.count);

  a_done_after_every_row :
  assert property (sweep_seq_done |-> sweep_open_q && expected_row_q == regs_sweep_window.count
      && row_valid == '0 && !sweep_active_q && !sweep_wb_push && !credit_return_q);

  a_done_pulse :
  assert property (sweep_seq_done |=> !sweep_seq_done);

  a_empty_sweep_done :
  assert property (seq_sweep_start && regs_sweep_window.count == '0 |=> sweep_seq_done);

  a_lookup_timing :
  assert property (!after_reset_q |-> sweep_lookup_valid == $past(row_issue, 2));

  a_write_back_timing :
  assert property (row_valid[WriteBackStage-1] |-> $past(
      row_issue, WriteBackStage
  ) && write_row_s6 == $past(
      row_next_q, WriteBackStage
  ));

  // ==========================================================================
  // Macro ports
  // ==========================================================================
  a_bank_read_write_apart :
  assert property ((sweep_read_bank & sweep_write_bank) == '0);

  a_one_read :
  assert property ($onehot0(sweep_read_bank) && $onehot0(sweep_write_bank));

  a_read_follows_issue :
  assert property ((sweep_read_bank != '0) == row_issue);

  for (genvar b = 0; b < PTAB_BANKS; b++) begin : g_bank
    a_one_user :
    assert property ($onehot0(
        {sweep_read_bank[b], sweep_write_bank[b], clear_active_q, win_bank_sel[b]}
    ));

    a_enable_has_user :
    assert property (macro_ce[b] |-> sweep_read_bank[b] || sweep_write_bank[b] || clear_active_q
        || win_bank_sel[b]);
  end

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Rows that hold a credit, from issue until their push or return, and
  // entries pushed and not yet popped
  logic [CountW-1:0] holding_q;
  logic [CountW-1:0] queued_q;
  logic [CountW-1:0] holding_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding_q <= '0;
      queued_q  <= '0;
    end else begin
      holding_q <= holding_q + CountW'(credit_spend) - CountW'(credit_return_q)
          - CountW'(sweep_wb_push);
      queued_q <= queued_q + CountW'(sweep_wb_push) - CountW'(wb_sweep_pop);
    end
  end

  assign holding_rows = learn_q ? CountW'($countones(row_valid)) : '0;

  a_credit_at_most_depth :
  assert property (credit_q <= CreditW'(UPDATE_DEPTH));

  a_spend_with_credit :
  assert property (credit_spend |-> credit_q != '0);

  a_spend_when_learning :
  assert property (credit_spend == (row_issue && learn_q));

  a_pop_has_entry :
  assert property (wb_sweep_pop |-> queued_q != '0);

  a_credit_balance :
  assert property (CountW'(credit_q) + holding_q + queued_q == CountW'(UPDATE_DEPTH));

  a_rows_hold_credit :
  assert property (holding_q == holding_rows + CountW'(sweep_wb_push) + CountW'(credit_return_q));

  a_push_or_return :
  assert property (!(sweep_wb_push && credit_return_q));

  // ==========================================================================
  // Updates
  // ==========================================================================
  logic                 first_seen_q;
  logic [SYN_IDX_W-1:0] push_offset;
  logic [SYN_IDX_W-1:0] last_offset_q;

  assign push_offset = sweep_wb_update.index - regs_sweep_window.base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q  <= 1'b0;
      last_offset_q <= '0;
    end else if (seq_sweep_start) begin
      first_seen_q <= 1'b0;
    end else if (sweep_wb_push) begin
      first_seen_q  <= 1'b1;
      last_offset_q <= push_offset;
    end
  end

  a_push_when_learning :
  assert property (sweep_wb_push |-> learn_q && sweep_open_q && sweep_wb_update.delta != '0);

  a_delta_in_range :
  assert property (sweep_wb_push |-> sweep_wb_update.delta >= DeltaMin
      && sweep_wb_update.delta <= DeltaMax);

  a_first_on_first_push :
  assert property (sweep_wb_push |-> sweep_wb_update.first == !first_seen_q);

  a_push_in_window :
  assert property (sweep_wb_push |-> PCOUNT_W'(push_offset) < regs_sweep_window.count);

  a_push_in_order :
  assert property (sweep_wb_push && first_seen_q |-> push_offset > last_offset_q);

  a_learn_held :
  assert property (seq_sweep_start |=> learn_q == $past(seq_sweep_learn));

  // ==========================================================================
  // Table window
  // ==========================================================================
  a_window_apart :
  assert property (regs_sweep_win_req |-> !sweep_busy && !clear_active_q);

  a_request_held :
  assert property (regs_sweep_win_req && !sweep_regs_win_ack |=> regs_sweep_win_req && $stable(
      {regs_sweep_win_we, regs_sweep_win_index, regs_sweep_win_wdata}
  ));

  a_ack_for_request :
  assert property (sweep_regs_win_ack |-> regs_sweep_win_req && $past(win_issue, 2));

  a_ack_pulse :
  assert property (sweep_regs_win_ack |=> !sweep_regs_win_ack);

  a_ack_latency :
  assert property (win_issue |-> ##2 sweep_regs_win_ack);

  // ==========================================================================
  // CLEAR
  // ==========================================================================
  a_clear_done_pulse :
  assert property (sweep_seq_clear_done |-> $fell(clear_active_q));

  a_clear_not_restarted :
  assert property (clear_active_q |-> !seq_sweep_clear_start);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_credit_stall :
  cover property (sweep_active_q && learn_q && credit_q == '0);
  c_stall_released :
  cover property (sweep_active_q && learn_q && credit_q == '0 ##1 row_issue);
  c_delta_max :
  cover property (sweep_wb_push && sweep_wb_update.delta == DeltaMax);
  c_delta_min :
  cover property (sweep_wb_push && sweep_wb_update.delta == DeltaMin);
  c_elig_max :
  cover property (row_valid[WriteBackStage-1] && elig_new_s6 == EligMax);
  c_elig_min :
  cover property (row_valid[WriteBackStage-1] && elig_new_s6 == EligMin);
  c_empty_sweep :
  cover property (seq_sweep_start && regs_sweep_window.count == '0);
  c_full_sweep :
  cover property (sweep_seq_done && regs_sweep_window.count == PCOUNT_W'(NUM_PLASTIC));
  c_pop_and_return :
  cover property (wb_sweep_pop && credit_return_q);
  c_window_read :
  cover property (win_issue && !regs_sweep_win_we);
  c_window_write :
  cover property (win_issue && regs_sweep_win_we);
  c_clear_done :
  cover property (sweep_seq_clear_done);

endmodule
// verilator lint_on SYNCASYNCNET
