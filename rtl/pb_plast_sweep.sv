// ============================================================================
// pb_plast_sweep.sv : plastic table and eligibility sweep
// ============================================================================

module pb_plast_sweep
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic             seq_sweep_start,
    input  logic             seq_sweep_learn,
    input  logic [MOD_W-1:0] seq_sweep_modulator,
    output logic             sweep_seq_done,
    input  logic             seq_sweep_clear_start,
    output logic             sweep_seq_clear_done,

    // Rule and window registers, of which the trace and weight fields and
    // the slot address belong to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_plast_rule_t   regs_sweep_rule,
    input pb_plast_window_t regs_sweep_window,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flag and trace lookups
    output logic                sweep_lookup_valid,
    output logic [  AXON_W-1:0] sweep_lookup_axon,
    output logic [NEURON_W-1:0] sweep_lookup_neuron,
    input  logic                tap_sweep_pre,
    input  logic                tap_sweep_post,
    input  logic [ TRACE_W-1:0] trace_sweep_x,
    input  logic [ TRACE_W-1:0] trace_sweep_y,

    // Update queue
    output logic             sweep_wb_push,
    output pb_plast_update_t sweep_wb_update,
    input  logic             wb_sweep_pop,

    // Table window
    input  logic                          regs_sweep_win_req,
    input  logic                          regs_sweep_win_we,
    input  logic          [PLASTIC_W-1:0] regs_sweep_win_index,
    input  pb_plast_row_t                 regs_sweep_win_wdata,
    output logic                          sweep_regs_win_ack,
    output pb_plast_row_t                 sweep_regs_win_rdata
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned CREDIT_W = $clog2(UPDATE_DEPTH + 1);

  // e * DE / 4096
  localparam int unsigned DECAY_PROD_W = ELIG_W + ELIG_DECAY_W;
  localparam int unsigned DECAY_SHIFT = 12;

  // AP * x / 16 and AM * y / 16
  localparam int unsigned AMP_PROD_W = AMP_W + TRACE_W;
  localparam int unsigned AMP_SHIFT = 4;
  localparam int unsigned AMP_TERM_W = AMP_PROD_W - AMP_SHIFT;

  // Unclamped e', wide enough for the decay plus or minus one term
  localparam int unsigned ELIG_SUM_W = ELIG_W + 2;

  // M * e'
  localparam int unsigned MOD_PROD_W = MOD_W + ELIG_W;
  localparam int unsigned ROUND_BITS = 2 ** SHIFT_W;

  localparam logic signed [ELIG_SUM_W-1:0] ELIG_MAX = ELIG_SUM_W'(32767);
  localparam logic signed [ELIG_SUM_W-1:0] ELIG_MIN = -ELIG_SUM_W'(32768);
  localparam logic signed [MOD_PROD_W-1:0] DELTA_MAX = MOD_PROD_W'(255);
  localparam logic signed [MOD_PROD_W-1:0] DELTA_MIN = -MOD_PROD_W'(255);

  localparam logic [PTAB_WORD_W-1:0] LAST_WORD = PTAB_WORD_W'(PTAB_WORDS - 1);
  localparam logic [CREDIT_W-1:0] CREDIT_FULL = CREDIT_W'(UPDATE_DEPTH);

  // Row number and end-of-sweep mark that follow a row down the pipeline
  typedef struct packed {
    logic                 last;
    logic [PLASTIC_W-1:0] row;
  } row_tag_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                                learn_q;
  logic signed      [       MOD_W-1:0] modulator_q;
  logic             [ELIG_DECAY_W-1:0] decay_factor_q;
  logic             [       AMP_W-1:0] potentiation_amp_q;
  logic             [       AMP_W-1:0] depression_amp_q;
  logic             [     SHIFT_W-1:0] rate_shift_q;
  logic             [   SYN_IDX_W-1:0] index_base_q;
  logic                                sweep_active_q;
  logic             [   PLASTIC_W-1:0] row_next_q;
  logic             [   PLASTIC_W-1:0] row_last_q;
  logic                                row_issue;
  logic             [ PTAB_BANK_W-1:0] row_bank_s0;
  logic             [ PTAB_WORD_W-1:0] row_word_s0;
  logic                                sweep_busy;

  logic             [    CREDIT_W-1:0] credit_q;
  logic                                credit_spend;
  logic                                credit_return_q;
  logic                                first_pending_q;

  logic                                row_valid_s1;
  logic                                row_valid_s2;
  logic                                row_valid_s3;
  logic                                row_valid_s4;
  logic                                row_valid_s5;
  logic                                row_valid_s6;
  logic                                row_valid_s7;
  logic                                row_valid_s8;
  row_tag_t                            row_tag_s1;
  row_tag_t                            row_tag_s2;
  row_tag_t                            row_tag_s3;
  row_tag_t                            row_tag_s4;
  row_tag_t                            row_tag_s5;
  row_tag_t                            row_tag_s6;
  row_tag_t                            row_tag_s7;
  row_tag_t                            row_tag_s8;

  pb_plast_row_t                       rdata_row_s1;
  logic             [ PTAB_BANK_W-1:0] rdata_bank_s1;
  pb_plast_row_t                       row_s2;
  logic             [      AXON_W-1:0] row_axon_s3;
  logic             [      AXON_W-1:0] row_axon_s4;
  logic             [      AXON_W-1:0] row_axon_s5;
  logic             [      AXON_W-1:0] row_axon_s6;
  logic             [    NEURON_W-1:0] row_neuron_s3;
  logic             [    NEURON_W-1:0] row_neuron_s4;
  logic             [    NEURON_W-1:0] row_neuron_s5;
  logic             [    NEURON_W-1:0] row_neuron_s6;

  logic signed      [  ELIG_DECAY_W:0] decay_factor_s2;
  logic signed      [DECAY_PROD_W-1:0] decay_product_s2;
  logic signed      [DECAY_PROD_W-1:0] decay_product_s3;
  logic signed      [      ELIG_W-1:0] decay_s3;
  logic signed      [      ELIG_W-1:0] decay_s4;
  logic signed      [      ELIG_W-1:0] decay_s5;
  logic             [     TRACE_W-1:0] potentiation_trace_s4;
  logic             [     TRACE_W-1:0] depression_trace_s4;
  logic             [  AMP_PROD_W-1:0] potentiation_product_s4;
  logic             [  AMP_PROD_W-1:0] depression_product_s4;
  logic             [  AMP_TERM_W-1:0] potentiation_s5;
  logic             [  AMP_TERM_W-1:0] depression_s5;
  logic signed      [  ELIG_SUM_W-1:0] elig_sum_s5;
  logic signed      [      ELIG_W-1:0] elig_next_s5;
  logic signed      [      ELIG_W-1:0] elig_new_s6;
  logic signed      [  MOD_PROD_W-1:0] mod_product_s6;
  logic signed      [  MOD_PROD_W-1:0] mod_product_s7;
  logic             [  ROUND_BITS-1:0] mod_low_s7;
  logic signed      [  MOD_PROD_W-1:0] mod_shifted_s7;
  logic                                mod_round_s7;
  logic signed      [  MOD_PROD_W-1:0] mod_shifted_s8;
  logic                                mod_round_s8;
  logic signed      [  MOD_PROD_W-1:0] delta_full_s8;
  logic signed      [     DELTA_W-1:0] delta_s8;
  logic                                push_s8;

  logic                                push_q;
  pb_plast_update_t                    update_q;
  logic                                last_out_q;
  logic                                done_q;

  logic                                clear_active_q;
  logic                                clear_write_q;
  logic             [ PTAB_WORD_W-1:0] clear_word_q;
  logic                                clear_done_q;

  logic                                win_issue;
  logic             [ PTAB_BANK_W-1:0] win_bank;
  logic             [ PTAB_WORD_W-1:0] win_word;
  logic                                win_valid_s1;
  logic                                win_read_s1;
  logic                                win_ack_q;
  pb_plast_row_t                       win_rdata_q;

  logic             [  PTAB_BANKS-1:0] sweep_read_bank;
  logic             [  PTAB_BANKS-1:0] sweep_write_bank;
  logic             [  PTAB_BANKS-1:0] win_bank_sel;
  logic             [  PTAB_BANKS-1:0] macro_ce;
  logic             [  PTAB_BANKS-1:0] macro_we;
  logic             [ PTAB_WORD_W-1:0] macro_addr              [PTAB_BANKS];
  logic             [  PTAB_ROW_W-1:0] macro_wdata             [PTAB_BANKS];
  logic             [  PTAB_ROW_W-1:0] macro_rdata             [PTAB_BANKS];
  pb_plast_row_t                       write_back_row_s6;

  // ==========================================================================
  // Sweep start and row issue (S0)
  // ==========================================================================
  // The sweep keeps its own copy of LEARN, M, the rule and the window, so the
  // multipliers start from local flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_q            <= 1'b0;
      modulator_q        <= '0;
      decay_factor_q     <= '0;
      potentiation_amp_q <= '0;
      depression_amp_q   <= '0;
      rate_shift_q       <= '0;
      index_base_q       <= '0;
      row_last_q         <= '0;
    end else if (seq_sweep_start) begin
      learn_q            <= seq_sweep_learn;
      modulator_q        <= seq_sweep_modulator;
      decay_factor_q     <= regs_sweep_rule.de;
      potentiation_amp_q <= regs_sweep_rule.ap;
      depression_amp_q   <= regs_sweep_rule.am;
      rate_shift_q       <= regs_sweep_rule.lr_shift;
      index_base_q       <= regs_sweep_window.base;
      row_last_q         <= PLASTIC_W'(regs_sweep_window.count - PCOUNT_W'(1));
    end
  end

  // A learning row takes a credit at issue, so the update queue always has a
  // place for its push and the pipeline never has to stall.
  assign row_issue   = sweep_active_q && (!learn_q || credit_q != '0);
  assign row_bank_s0 = row_next_q[PTAB_BANK_W-1:0];
  assign row_word_s0 = row_next_q[PLASTIC_W-1:PTAB_BANK_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b0;
      row_next_q     <= '0;
    end else if (seq_sweep_start) begin
      sweep_active_q <= regs_sweep_window.count != '0;
      row_next_q     <= '0;
    end else if (row_issue) begin
      sweep_active_q <= row_next_q != row_last_q;
      row_next_q     <= row_next_q + PLASTIC_W'(1);
    end
  end

  assign sweep_busy = sweep_active_q || row_valid_s1 || row_valid_s2 || row_valid_s3
      || row_valid_s4 || row_valid_s5 || row_valid_s6 || row_valid_s7 || row_valid_s8;

  // ==========================================================================
  // Update credits
  // ==========================================================================
  assign credit_spend = row_issue && learn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= CREDIT_FULL;
    end else if (credit_spend || wb_sweep_pop || credit_return_q) begin
      credit_q <= credit_q - CREDIT_W'(credit_spend) + CREDIT_W'(wb_sweep_pop)
          + CREDIT_W'(credit_return_q);
    end
  end

  // ==========================================================================
  // Pipeline valids and row tags
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s1 <= 1'b0;
      row_valid_s2 <= 1'b0;
      row_valid_s3 <= 1'b0;
      row_valid_s4 <= 1'b0;
      row_valid_s5 <= 1'b0;
      row_valid_s6 <= 1'b0;
      row_valid_s7 <= 1'b0;
      row_valid_s8 <= 1'b0;
    end else begin
      row_valid_s1 <= row_issue;
      row_valid_s2 <= row_valid_s1;
      row_valid_s3 <= row_valid_s2;
      row_valid_s4 <= row_valid_s3;
      row_valid_s5 <= row_valid_s4;
      row_valid_s6 <= row_valid_s5;
      row_valid_s7 <= row_valid_s6;
      row_valid_s8 <= row_valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (row_issue) row_tag_s1 <= '{last: row_next_q == row_last_q, row: row_next_q};
    if (row_valid_s1) row_tag_s2 <= row_tag_s1;
    if (row_valid_s2) row_tag_s3 <= row_tag_s2;
    if (row_valid_s3) row_tag_s4 <= row_tag_s3;
    if (row_valid_s4) row_tag_s5 <= row_tag_s4;
    if (row_valid_s5) row_tag_s6 <= row_tag_s5;
    if (row_valid_s6) row_tag_s7 <= row_tag_s6;
    if (row_valid_s7) row_tag_s8 <= row_tag_s7;
  end

  // ==========================================================================
  // S1 : macro read data
  // ==========================================================================
  // The sweep and the window share one read data multiplexer
  always_ff @(posedge clk) begin
    if (row_issue) rdata_bank_s1 <= row_bank_s0;
    else if (win_issue) rdata_bank_s1 <= win_bank;
  end

  assign rdata_row_s1 = pb_plast_row_t'(macro_rdata[rdata_bank_s1]);

  // ==========================================================================
  // S2 : lookups and decay product
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s1) row_s2 <= rdata_row_s1;
  end

  assign sweep_lookup_valid = row_valid_s2;
  assign sweep_lookup_axon = row_s2.axon;
  assign sweep_lookup_neuron = row_s2.neuron;

  assign decay_factor_s2 = {1'b0, decay_factor_q};
  assign decay_product_s2 = DECAY_PROD_W'(row_s2.elig) * DECAY_PROD_W'(decay_factor_s2);

  // ==========================================================================
  // S3 : decay rounding
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s2) begin
      decay_product_s3 <= decay_product_s2;
      row_axon_s3      <= row_s2.axon;
      row_neuron_s3    <= row_s2.neuron;
    end
  end

  // Adding one half before the floor shift is the same as adding the first
  // dropped bit after it, which keeps this add at 16 bits
  assign decay_s3 = decay_product_s3[DECAY_PROD_W-1:DECAY_SHIFT]
      + ELIG_W'(decay_product_s3[DECAY_SHIFT-1]);

  // ==========================================================================
  // S4 : flags, traces and amplitude products
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s3) begin
      decay_s4      <= decay_s3;
      row_axon_s4   <= row_axon_s3;
      row_neuron_s4 <= row_neuron_s3;
    end
  end

  assign potentiation_trace_s4 = tap_sweep_post ? trace_sweep_x : '0;
  assign depression_trace_s4 = tap_sweep_pre ? trace_sweep_y : '0;

  assign potentiation_product_s4 = AMP_PROD_W'(potentiation_amp_q)
      * AMP_PROD_W'(potentiation_trace_s4);
  assign depression_product_s4 = AMP_PROD_W'(depression_amp_q) * AMP_PROD_W'(depression_trace_s4);

  // ==========================================================================
  // S5 : new eligibility
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s4) begin
      decay_s5        <= decay_s4;
      potentiation_s5 <= AMP_TERM_W'(potentiation_product_s4 >> AMP_SHIFT);
      depression_s5   <= AMP_TERM_W'(depression_product_s4 >> AMP_SHIFT);
      row_axon_s5     <= row_axon_s4;
      row_neuron_s5   <= row_neuron_s4;
    end
  end

  // The decay is sign-extended and both terms zero-extended before the sum
  assign elig_sum_s5 = ELIG_SUM_W'(decay_s5) + ELIG_SUM_W'(potentiation_s5)
      - ELIG_SUM_W'(depression_s5);

  always_comb begin
    if (elig_sum_s5 > ELIG_MAX) elig_next_s5 = ELIG_MAX[ELIG_W-1:0];
    else if (elig_sum_s5 < ELIG_MIN) elig_next_s5 = ELIG_MIN[ELIG_W-1:0];
    else elig_next_s5 = elig_sum_s5[ELIG_W-1:0];
  end

  // ==========================================================================
  // S6 : write-back and modulator product
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s5) begin
      elig_new_s6   <= elig_next_s5;
      row_axon_s6   <= row_axon_s5;
      row_neuron_s6 <= row_neuron_s5;
    end
  end

  assign write_back_row_s6 = '{elig: elig_new_s6, neuron: row_neuron_s6, axon: row_axon_s6};

  assign mod_product_s6 = MOD_PROD_W'(modulator_q) * MOD_PROD_W'(elig_new_s6);

  // ==========================================================================
  // S7 : learning rate shift
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s6) mod_product_s7 <= mod_product_s6;
  end

  // Rounding at one half becomes the first dropped bit, added in S8. The bit
  // is picked from the low 16 bits, so a shift of zero wraps to an index that
  // exists and is then masked.
  assign mod_low_s7 = mod_product_s7[ROUND_BITS-1:0];
  assign mod_shifted_s7 = mod_product_s7 >>> rate_shift_q;
  assign mod_round_s7 = rate_shift_q != '0 && mod_low_s7[rate_shift_q-SHIFT_W'(1)];

  // ==========================================================================
  // S8 : weight change and push decision
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (row_valid_s7) begin
      mod_shifted_s8 <= mod_shifted_s7;
      mod_round_s8   <= mod_round_s7;
    end
  end

  assign delta_full_s8 = mod_shifted_s8 + MOD_PROD_W'(mod_round_s8);

  always_comb begin
    if (delta_full_s8 > DELTA_MAX) delta_s8 = DELTA_MAX[DELTA_W-1:0];
    else if (delta_full_s8 < DELTA_MIN) delta_s8 = DELTA_MIN[DELTA_W-1:0];
    else delta_s8 = delta_full_s8[DELTA_W-1:0];
  end

  assign push_s8 = row_valid_s8 && learn_q && delta_s8 != '0;

  // ==========================================================================
  // Update push, credit return and done
  // ==========================================================================
  // Done follows the cycle of the last push, so the update queue already
  // holds it when the sequencer moves on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_q          <= 1'b0;
      credit_return_q <= 1'b0;
      last_out_q      <= 1'b0;
      done_q          <= 1'b0;
    end else begin
      push_q          <= push_s8;
      credit_return_q <= row_valid_s8 && learn_q && !push_s8;
      last_out_q      <= row_valid_s8 && row_tag_s8.last;
      done_q          <= last_out_q || (seq_sweep_start && regs_sweep_window.count == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (push_s8) begin
      update_q.first <= first_pending_q;
      update_q.index <= index_base_q + SYN_IDX_W'(row_tag_s8.row);
      update_q.delta <= delta_s8;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) first_pending_q <= 1'b0;
    else if (seq_sweep_start) first_pending_q <= 1'b1;
    else if (push_s8) first_pending_q <= 1'b0;
  end

  assign sweep_wb_push   = push_q;
  assign sweep_wb_update = update_q;
  assign sweep_seq_done  = done_q;

  // ==========================================================================
  // CLEAR
  // ==========================================================================
  // Every bank reads a word and writes it back in the next cycle with e
  // zero, taking a and n straight from the read data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_write_q  <= 1'b0;
      clear_word_q   <= '0;
      clear_done_q   <= 1'b0;
    end else begin
      clear_done_q <= clear_active_q && clear_write_q && clear_word_q == LAST_WORD;
      if (seq_sweep_clear_start) begin
        clear_active_q <= 1'b1;
        clear_write_q  <= 1'b0;
        clear_word_q   <= '0;
      end else if (clear_active_q) begin
        clear_write_q <= !clear_write_q;
        if (clear_write_q) begin
          clear_active_q <= clear_word_q != LAST_WORD;
          clear_word_q   <= clear_word_q + PTAB_WORD_W'(1);
        end
      end
    end
  end

  assign sweep_seq_clear_done = clear_done_q;

  // ==========================================================================
  // Table window
  // ==========================================================================
  // The window waits while a sweep or CLEAR uses the macros, and takes no new
  // access until its acknowledge has gone, because the request is held
  // through the acknowledge cycle.
  assign win_bank = regs_sweep_win_index[PTAB_BANK_W-1:0];
  assign win_word = regs_sweep_win_index[PLASTIC_W-1:PTAB_BANK_W];
  assign win_issue = regs_sweep_win_req && !win_valid_s1 && !win_ack_q && !sweep_busy
      && !clear_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid_s1 <= 1'b0;
      win_ack_q    <= 1'b0;
    end else begin
      win_valid_s1 <= win_issue;
      win_ack_q    <= win_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (win_issue) win_read_s1 <= !regs_sweep_win_we;
    if (win_valid_s1 && win_read_s1) win_rdata_q <= rdata_row_s1;
  end

  assign sweep_regs_win_ack   = win_ack_q;
  assign sweep_regs_win_rdata = win_rdata_q;

  // ==========================================================================
  // Plastic table, row k in bank k mod 8 at word k / 8
  // ==========================================================================
  for (genvar b = 0; b < PTAB_BANKS; b++) begin : g_bank
    pb_plast_row_t clear_row;

    assign sweep_read_bank[b] = row_issue && row_bank_s0 == PTAB_BANK_W'(b);
    assign sweep_write_bank[b] = row_valid_s6 && row_tag_s6.row[PTAB_BANK_W-1:0] == PTAB_BANK_W'(b);
    assign win_bank_sel[b] = win_issue && win_bank == PTAB_BANK_W'(b);

    always_comb begin
      clear_row      = pb_plast_row_t'(macro_rdata[b]);
      clear_row.elig = '0;
    end

    assign macro_ce[b] = sweep_read_bank[b] || sweep_write_bank[b] || clear_active_q
        || win_bank_sel[b];
    assign macro_we[b] = sweep_write_bank[b] || (clear_active_q && clear_write_q)
        || (win_bank_sel[b] && regs_sweep_win_we);

    always_comb begin
      if (sweep_write_bank[b]) macro_addr[b] = row_tag_s6.row[PLASTIC_W-1:PTAB_BANK_W];
      else if (sweep_read_bank[b]) macro_addr[b] = row_word_s0;
      else if (clear_active_q) macro_addr[b] = clear_word_q;
      else macro_addr[b] = win_word;
    end

    always_comb begin
      if (sweep_write_bank[b]) macro_wdata[b] = write_back_row_s6;
      else if (clear_active_q) macro_wdata[b] = clear_row;
      else macro_wdata[b] = regs_sweep_win_wdata;
    end

    pb_ram_sp_2048x39 u_ptab_ram (
        .clk  (clk),
        .ce   (macro_ce[b]),
        .we   (macro_we[b]),
        .addr (macro_addr[b]),
        .wdata(macro_wdata[b]),
        .rdata(macro_rdata[b])
    );
  end

endmodule
