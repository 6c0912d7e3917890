// ============================================================================
// pb_plast_trace_chk.sv : assertions for pb_plast_trace
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_trace_chk
  import pb_plast_pkg::*;
#(
    localparam int unsigned Macros = X_MACROS + Y_MACROS
) (
    input logic clk,
    input logic rst_n,

    input logic seq_trace_pass_start,
    input logic trace_seq_pass_done,
    input logic seq_trace_clear_start,
    input logic trace_seq_clear_done,

    /* verilator lint_off UNUSEDSIGNAL */
    input pb_plast_rule_t regs_trace_rule,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                sweep_lookup_valid,
    input logic [  AXON_W-1:0] sweep_lookup_axon,
    input logic [NEURON_W-1:0] sweep_lookup_neuron,
    input logic [ TRACE_W-1:0] trace_sweep_x,
    input logic [ TRACE_W-1:0] trace_sweep_y,

    input logic                    trace_tap_pre_rd,
    input logic [TRACE_WORD_W-1:0] trace_tap_pre_group,
    input logic [     X_GROUP-1:0] tap_trace_pre_flags,
    input logic                    trace_tap_post_rd,
    input logic [TRACE_WORD_W-1:0] trace_tap_post_group,
    input logic [     Y_GROUP-1:0] tap_trace_post_flags,

    input logic               regs_trace_win_req,
    input logic               regs_trace_win_we,
    input logic               regs_trace_win_sel,
    input logic [ AXON_W-1:0] regs_trace_win_index,
    input logic [TRACE_W-1:0] regs_trace_win_wdata,
    input logic               trace_regs_win_ack,
    input logic [TRACE_W-1:0] trace_regs_win_rdata,

    // Internal
    input logic                                         pass_active_q,
    input logic                                         pass_read_s0,
    input logic                                         pass_valid_s1,
    input logic                                         pass_valid_s2,
    input logic                                         pass_valid_s3,
    input logic [TRACE_WORD_W-1:0]                      pass_group_q,
    input logic [TRACE_WORD_W-1:0]                      pass_group_s3,
    input logic                                         clear_active_q,
    input logic                                         win_start,
    input logic                                         win_write,
    input logic [      Macros-1:0]                      macro_ce,
    input logic [      Macros-1:0]                      macro_we,
    input logic [      Macros-1:0][   TRACE_WORD_W-1:0] macro_addr,
    input logic [      Macros-1:0][TRACE_WORD_BITS-1:0] macro_wdata
);

  localparam int unsigned PassCycles = 2 * TRACE_WORDS + 3;
  localparam int unsigned ClearCycles = TRACE_WORDS + 1;
  localparam int unsigned WinCycles = 2;
  localparam int unsigned MacroW = $clog2(Macros);
  localparam int unsigned ByteW = $clog2(TRACE_PER_WORD);
  localparam int unsigned XMacroW = $clog2(X_MACROS);
  localparam int unsigned YMacroW = $clog2(Y_MACROS);
  localparam int unsigned TraceMax = 2 ** TRACE_W - 1;
  localparam int unsigned RoundHalf = 2 ** (TRACE_DECAY_W - 1);

  typedef logic [TRACE_WORD_BITS-1:0] word_t;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic logic [TRACE_W-1:0] expected_trace(
      input logic [TRACE_W-1:0] trace, input logic [TRACE_DECAY_W-1:0] decay,
      input logic [TRACE_W-1:0] increment, input logic fired);
    int unsigned value;
    value = (int'(trace) * int'(decay) + RoundHalf) >> TRACE_DECAY_W;
    if (fired) value += int'(increment);
    return (value > TraceMax) ? TRACE_W'(TraceMax) : TRACE_W'(value);
  endfunction

  // Each function reads only its own field of the index
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [MacroW-1:0] trace_macro(input logic sel,
                                                    input logic [AXON_W-1:0] index);
    return sel ? MacroW'(X_MACROS + 32'(index[ByteW+:YMacroW])) : MacroW'(index[ByteW+:XMacroW]);
  endfunction

  function automatic logic [TRACE_WORD_W-1:0] trace_word(input logic sel,
                                                         input logic [AXON_W-1:0] index);
    return sel ? index[ByteW+YMacroW+:TRACE_WORD_W] : index[ByteW+XMacroW+:TRACE_WORD_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  a_quiet_after_reset :
  assert property (after_reset_q |-> !trace_seq_pass_done && !trace_seq_clear_done
      && !trace_regs_win_ack && !pass_active_q && !clear_active_q);

  // ==========================================================================
  // Macro ports
  // ==========================================================================
  logic pass_busy;
  logic win_busy;

  assign pass_busy = pass_active_q || pass_valid_s1 || pass_valid_s2 || pass_valid_s3;
  assign win_busy  = regs_trace_win_req || trace_regs_win_ack;

  a_ce_known :
  assert property (!$isunknown(macro_ce));

  for (genvar m = 0; m < Macros; m++) begin : g_controls
    a_controls_known :
    assert property (macro_ce[m] |-> !$isunknown({macro_we[m], macro_addr[m]}));
  end

  // One source at most drives the macros in a cycle, so no macro is asked
  // for a read and a write together
  a_one_access :
  assert property ($onehot0(
      {clear_active_q, pass_valid_s3, pass_read_s0, sweep_lookup_valid, win_start, win_write}
  ));

  a_pass_reads_every_macro :
  assert property (pass_read_s0 |-> &macro_ce && !(|macro_we));

  a_pass_writes_every_macro :
  assert property (pass_valid_s3 |-> &macro_ce && &macro_we);

  a_pass_alternates :
  assert property (pass_read_s0 |=> !pass_read_s0);

  a_pass_writes_read_word :
  assert property (pass_valid_s3 |-> $past(
      pass_read_s0, 3
  ) && pass_group_s3 == $past(
      pass_group_q, 3
  ));

  a_clear_writes_zero :
  assert property (clear_active_q |-> &macro_ce && &macro_we && macro_wdata == '0);

  // ==========================================================================
  // Flag reads
  // ==========================================================================
  a_flag_read_with_pass :
  assert property (trace_tap_pre_rd == pass_read_s0 && trace_tap_post_rd == pass_read_s0);

  a_flag_group :
  assert property (pass_read_s0 |-> trace_tap_pre_group == macro_addr[0]
      && trace_tap_post_group == macro_addr[0]);

  a_flags_known :
  assert property (pass_valid_s2 |-> !$isunknown({tap_trace_pre_flags, tap_trace_post_flags}));

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  logic pass_open_q;
  logic clear_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_open_q  <= 1'b0;
      clear_open_q <= 1'b0;
    end else begin
      if (seq_trace_pass_start) pass_open_q <= 1'b1;
      else if (trace_seq_pass_done) pass_open_q <= 1'b0;
      if (seq_trace_clear_start) clear_open_q <= 1'b1;
      else if (trace_seq_clear_done) clear_open_q <= 1'b0;
    end
  end

  a_pass_start_idle :
  assert property (seq_trace_pass_start |-> !pass_open_q && !clear_open_q && !win_busy
      && !sweep_lookup_valid && !seq_trace_clear_start);

  a_clear_start_idle :
  assert property (seq_trace_clear_start |-> !pass_open_q && !clear_open_q && !win_busy
      && !sweep_lookup_valid);

  a_pass_done_once :
  assert property (trace_seq_pass_done |-> pass_open_q);

  a_clear_done_once :
  assert property (trace_seq_clear_done |-> clear_open_q);

  a_pass_length :
  assert property (seq_trace_pass_start |-> ##PassCycles trace_seq_pass_done);

  a_clear_length :
  assert property (seq_trace_clear_start |-> ##ClearCycles trace_seq_clear_done);

  // Words written since the start, per macro
  logic [Macros-1:0][TRACE_WORDS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (seq_trace_pass_start || seq_trace_clear_start) begin
      written_q <= '0;
    end else begin
      for (int unsigned m = 0; m < Macros; m++) begin
        if (macro_ce[m] && macro_we[m]) written_q[m][macro_addr[m]] <= 1'b1;
      end
    end
  end

  a_pass_done_after_writes :
  assert property (trace_seq_pass_done |-> &written_q);

  a_clear_done_after_writes :
  assert property (trace_seq_clear_done |-> &written_q);

  // ==========================================================================
  // Lookups
  // ==========================================================================
  a_lookup_alone :
  assert property (sweep_lookup_valid |-> !pass_busy && !clear_active_q && !win_busy);

  a_lookup_one_macro_each :
  assert property (sweep_lookup_valid |-> $countones(
      macro_ce[X_MACROS-1:0]
  ) == 1 && $countones(
      macro_ce[Macros-1:X_MACROS]
  ) == 1 && !(|macro_we));

  // ==========================================================================
  // Table window
  // ==========================================================================
  a_win_alone :
  assert property (regs_trace_win_req |-> !pass_busy && !clear_active_q && !sweep_lookup_valid);

  a_ack_after_req :
  assert property (trace_regs_win_ack |-> regs_trace_win_req && $past(regs_trace_win_req));

  a_ack_pulse :
  assert property (trace_regs_win_ack |=> !trace_regs_win_ack);

  a_ack_latency :
  assert property (win_start |-> ##WinCycles trace_regs_win_ack);

  a_req_held :
  assert property (regs_trace_win_req && !trace_regs_win_ack |=> regs_trace_win_req && $stable(
      {regs_trace_win_we, regs_trace_win_sel, regs_trace_win_index, regs_trace_win_wdata}
  ));

  a_win_write_with_ack :
  assert property (win_write |-> trace_regs_win_ack && regs_trace_win_we);

  // ==========================================================================
  // Data against a shadow of the macros
  // ==========================================================================
  // The shadow follows every macro write. Words not yet written with known
  // data are left out, because the macros start undefined. The record of
  // known words starts from an initial block and ignores rst_n, since a reset
  // keeps the macro contents.
  word_t                   shadow_q[Macros] [TRACE_WORDS];
  logic  [TRACE_WORDS-1:0] known_q [Macros];

  initial begin
    for (int unsigned m = 0; m < Macros; m++) known_q[m] = '0;
  end

  always @(posedge clk) begin
    for (int unsigned m = 0; m < Macros; m++) begin
      if (macro_ce[m] === 1'b1 && macro_we[m] === 1'b1) begin
        shadow_q[m][macro_addr[m]] <= macro_wdata[m];
        known_q[m][macro_addr[m]]  <= !$isunknown(macro_wdata[m]);
      end
    end
  end

  // Pass result from the stored word and the flags of the previous cycle
  word_t [ Macros-1:0] pass_expected;
  logic  [ Macros-1:0] pass_known;
  logic  [X_GROUP-1:0] pre_flags_q;
  logic  [Y_GROUP-1:0] post_flags_q;

  always_ff @(posedge clk) begin
    pre_flags_q  <= tap_trace_pre_flags;
    post_flags_q <= tap_trace_post_flags;
  end

  always_comb begin
    for (int unsigned m = 0; m < Macros; m++) begin
      pass_known[m] = known_q[m][pass_group_s3];
      for (int unsigned b = 0; b < TRACE_PER_WORD; b++) begin
        if (m < X_MACROS) begin
          pass_expected[m][TRACE_W*b+:TRACE_W] = expected_trace(
            shadow_q[m][pass_group_s3][TRACE_W*b+:TRACE_W],
            regs_trace_rule.dx,
            regs_trace_rule.xi,
            pre_flags_q[TRACE_PER_WORD*m+b]
          );
        end else begin
          pass_expected[m][TRACE_W*b+:TRACE_W] = expected_trace(
            shadow_q[m][pass_group_s3][TRACE_W*b+:TRACE_W],
            regs_trace_rule.dy,
            regs_trace_rule.yi,
            post_flags_q[TRACE_PER_WORD*(m-X_MACROS)+b]
          );
        end
      end
    end
  end

  for (genvar m = 0; m < Macros; m++) begin : g_pass_data
    a_pass_data :
    assert property (pass_valid_s3 && pass_known[m] |-> macro_wdata[m] == pass_expected[m]);
  end

  // Lookups, checked two cycles after the request
  logic  [TRACE_W-1:0] lookup_x_expected;
  logic  [TRACE_W-1:0] lookup_y_expected;
  logic                lookup_known;
  logic  [ MacroW-1:0] lookup_x_macro;
  logic  [ MacroW-1:0] lookup_y_macro;
  word_t               lookup_x_word;
  word_t               lookup_y_word;

  assign lookup_x_macro = trace_macro(1'b0, sweep_lookup_axon);
  assign lookup_y_macro = trace_macro(1'b1, AXON_W'(sweep_lookup_neuron));
  assign lookup_x_word = shadow_q[lookup_x_macro][trace_word(1'b0, sweep_lookup_axon)];
  assign lookup_y_word = shadow_q[lookup_y_macro][trace_word(1'b1, AXON_W'(sweep_lookup_neuron))];
  assign lookup_x_expected = lookup_x_word[TRACE_W*sweep_lookup_axon[ByteW-1:0]+:TRACE_W];
  assign lookup_y_expected = lookup_y_word[TRACE_W*sweep_lookup_neuron[ByteW-1:0]+:TRACE_W];
  assign lookup_known = known_q[lookup_x_macro][trace_word(
      1'b0, sweep_lookup_axon
  )] && known_q[lookup_y_macro][trace_word(
      1'b1, AXON_W'(sweep_lookup_neuron)
  )];

  a_lookup_data :
  assert property (sweep_lookup_valid && lookup_known |-> ##2 trace_sweep_x == $past(
      lookup_x_expected, 2
  ) && trace_sweep_y == $past(
      lookup_y_expected, 2
  ));

  // Window reads, and the word that a window write stores
  logic  [      MacroW-1:0] win_macro;
  logic  [TRACE_WORD_W-1:0] win_word;
  word_t                    win_stored;
  word_t                    win_merged;
  logic                     win_known;

  assign win_macro  = trace_macro(regs_trace_win_sel, regs_trace_win_index);
  assign win_word   = trace_word(regs_trace_win_sel, regs_trace_win_index);
  assign win_stored = shadow_q[win_macro][win_word];
  assign win_known  = known_q[win_macro][win_word];

  always_comb begin
    win_merged = win_stored;
    win_merged[TRACE_W*regs_trace_win_index[ByteW-1:0]+:TRACE_W] = regs_trace_win_wdata;
  end

  a_win_read_data :
  assert property (trace_regs_win_ack && !regs_trace_win_we && win_known |->
      trace_regs_win_rdata == win_stored[TRACE_W*regs_trace_win_index[ByteW-1:0]+:TRACE_W]);

  a_win_write_place :
  assert property (win_write |-> macro_ce[win_macro] && macro_we[win_macro]
      && macro_addr[win_macro] == win_word && $countones(
      macro_ce
  ) == 1);

  a_win_write_data :
  assert property (win_write && win_known |-> macro_wdata[win_macro] == win_merged);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  logic pass_saturates;

  always_comb begin
    pass_saturates = 1'b0;
    for (int unsigned m = 0; m < Macros; m++) begin
      for (int unsigned b = 0; b < TRACE_PER_WORD; b++) begin
        if (pass_valid_s3 && macro_wdata[m][TRACE_W*b+:TRACE_W] == '1) pass_saturates = 1'b1;
      end
    end
  end

  c_pass_done :
  cover property (trace_seq_pass_done);
  c_pass_saturates :
  cover property (pass_saturates);
  c_pass_all_fired :
  cover property (pass_valid_s2 && &tap_trace_pre_flags && &tap_trace_post_flags);
  c_clear_done :
  cover property (trace_seq_clear_done);
  c_lookup_every_cycle :
  cover property (sweep_lookup_valid [* 4]);
  c_win_write_then_read :
  cover property (win_write ##[1:16] trace_regs_win_ack && !regs_trace_win_we);
  c_win_y :
  cover property (trace_regs_win_ack && regs_trace_win_sel);

endmodule
// verilator lint_on SYNCASYNCNET
