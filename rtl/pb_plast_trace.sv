// ============================================================================
// pb_plast_trace.sv : pre and post traces with the trace pass
// ============================================================================

module pb_plast_trace
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic seq_trace_pass_start,
    output logic trace_seq_pass_done,
    input  logic seq_trace_clear_start,
    output logic trace_seq_clear_done,

    // Rule, of which only the trace fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input pb_plast_rule_t regs_trace_rule,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sweep lookups
    input  logic                sweep_lookup_valid,
    input  logic [  AXON_W-1:0] sweep_lookup_axon,
    input  logic [NEURON_W-1:0] sweep_lookup_neuron,
    output logic [ TRACE_W-1:0] trace_sweep_x,
    output logic [ TRACE_W-1:0] trace_sweep_y,

    // Flag reads
    output logic                    trace_tap_pre_rd,
    output logic [TRACE_WORD_W-1:0] trace_tap_pre_group,
    input  logic [     X_GROUP-1:0] tap_trace_pre_flags,
    output logic                    trace_tap_post_rd,
    output logic [TRACE_WORD_W-1:0] trace_tap_post_group,
    input  logic [     Y_GROUP-1:0] tap_trace_post_flags,

    // Table window
    input  logic               regs_trace_win_req,
    input  logic               regs_trace_win_we,
    input  logic               regs_trace_win_sel,
    input  logic [ AXON_W-1:0] regs_trace_win_index,
    input  logic [TRACE_W-1:0] regs_trace_win_wdata,
    output logic               trace_regs_win_ack,
    output logic [TRACE_W-1:0] trace_regs_win_rdata
);

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam int unsigned Macros = X_MACROS + Y_MACROS;
  localparam int unsigned MacroW = $clog2(Macros);
  localparam int unsigned ByteW = $clog2(TRACE_PER_WORD);
  localparam int unsigned XMacroW = $clog2(X_MACROS);
  localparam int unsigned YMacroW = $clog2(Y_MACROS);
  localparam int unsigned XWordLsb = ByteW + XMacroW;
  localparam int unsigned YWordLsb = ByteW + YMacroW;
  localparam logic [MacroW-1:0] FirstYMacro = MacroW'(X_MACROS);
  localparam logic [TRACE_WORD_W-1:0] LastWord = TRACE_WORD_W'(TRACE_WORDS - 1);

  // Decay arithmetic
  localparam int unsigned ProductW = TRACE_W + TRACE_DECAY_W;
  localparam int unsigned SumW = TRACE_W + 1;
  localparam logic [ProductW-1:0] RoundHalf = ProductW'(1) << (TRACE_DECAY_W - 1);

  typedef logic [TRACE_WORD_BITS-1:0] trace_word_t;

  typedef enum logic [1:0] {
    WIN_IDLE = 2'd0,
    WIN_DATA = 2'd1,
    WIN_ACK  = 2'd2
  } win_state_e;

  // Rounded decay plus the increment, clamped at 255. The rounded product
  // never exceeds 254, and one carry bit holds the sum.
  function automatic logic [TRACE_W-1:0] decay_trace(
      input logic [TRACE_W-1:0] trace, input logic [TRACE_DECAY_W-1:0] decay,
      input logic [TRACE_W-1:0] increment, input logic fired);
    logic [TRACE_W-1:0] rounded;
    logic [   SumW-1:0] sum;
    rounded = TRACE_W'((ProductW'(trace) * ProductW'(decay) + RoundHalf) >> TRACE_DECAY_W);
    sum = SumW'(rounded) + (fired ? SumW'(increment) : '0);
    return sum[TRACE_W] ? '1 : sum[TRACE_W-1:0];
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                                              pass_active_q;
  logic                                              pass_phase_q;
  logic        [ TRACE_WORD_W-1:0]                   pass_group_q;
  logic                                              pass_read_s0;
  logic                                              pass_valid_s1;
  logic        [ TRACE_WORD_W-1:0]                   pass_group_s1;
  logic                                              pass_valid_s2;
  logic        [ TRACE_WORD_W-1:0]                   pass_group_s2;
  trace_word_t [       Macros-1:0]                   pass_word_s2;
  trace_word_t [       Macros-1:0]                   pass_next_s2;
  logic                                              pass_valid_s3;
  logic        [ TRACE_WORD_W-1:0]                   pass_group_s3;
  trace_word_t [       Macros-1:0]                   pass_word_s3;
  logic                                              pass_done_q;
  logic        [TRACE_DECAY_W-1:0]                   pass_pre_decay_q;
  logic        [      TRACE_W-1:0]                   pass_pre_increment_q;
  logic        [TRACE_DECAY_W-1:0]                   pass_post_decay_q;
  logic        [      TRACE_W-1:0]                   pass_post_increment_q;

  logic                                              clear_active_q;
  logic        [ TRACE_WORD_W-1:0]                   clear_word_q;
  logic                                              clear_done_q;

  logic        [      XMacroW-1:0]                   lookup_x_macro;
  logic        [ TRACE_WORD_W-1:0]                   lookup_x_word;
  logic        [      YMacroW-1:0]                   lookup_y_macro;
  logic        [ TRACE_WORD_W-1:0]                   lookup_y_word;
  logic                                              lookup_valid_s1;
  logic        [      XMacroW-1:0]                   lookup_x_macro_s1;
  logic        [        ByteW-1:0]                   lookup_x_byte_s1;
  logic        [      YMacroW-1:0]                   lookup_y_macro_s1;
  logic        [        ByteW-1:0]                   lookup_y_byte_s1;
  trace_word_t                                       lookup_x_data_s1;
  trace_word_t                                       lookup_y_data_s1;
  logic        [      TRACE_W-1:0]                   trace_sweep_x_q;
  logic        [      TRACE_W-1:0]                   trace_sweep_y_q;

  win_state_e                                        win_state_q;
  logic        [      XMacroW-1:0]                   win_x_macro;
  logic        [      YMacroW-1:0]                   win_y_macro;
  logic                                              win_start;
  logic                                              win_write;
  logic        [       MacroW-1:0]                   win_macro;
  logic        [ TRACE_WORD_W-1:0]                   win_word;
  logic        [        ByteW-1:0]                   win_byte;
  trace_word_t                                       win_data_s1;
  trace_word_t                                       win_merged_s1;
  trace_word_t                                       win_word_q;
  logic        [      TRACE_W-1:0]                   win_rdata_q;

  logic        [       Macros-1:0]                   macro_ce;
  logic        [       Macros-1:0]                   macro_we;
  logic        [       Macros-1:0][TRACE_WORD_W-1:0] macro_addr;
  trace_word_t [       Macros-1:0]                   macro_wdata;
  trace_word_t [       Macros-1:0]                   macro_rdata;
  trace_word_t [     X_MACROS-1:0]                   x_rdata;
  trace_word_t [     Y_MACROS-1:0]                   y_rdata;

  // ==========================================================================
  // Trace pass control
  // ==========================================================================
  // Each macro reads group g in the first cycle of pair g and writes it back
  // three cycles later, in the second cycle of pair g + 1, so reads and writes
  // alternate on every macro.
  assign pass_read_s0 = pass_active_q && !pass_phase_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active_q <= 1'b0;
      pass_phase_q  <= 1'b0;
      pass_group_q  <= '0;
    end else if (seq_trace_pass_start) begin
      pass_active_q <= 1'b1;
      pass_phase_q  <= 1'b0;
      pass_group_q  <= '0;
    end else if (pass_active_q) begin
      pass_phase_q <= !pass_phase_q;
      if (pass_phase_q) begin
        pass_group_q <= pass_group_q + 1'b1;
        if (pass_group_q == LastWord) pass_active_q <= 1'b0;
      end
    end
  end

  // The pass keeps its own copy of the trace rule, so the decay multipliers
  // start from local flops. Rule writes are refused while a step runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_pre_decay_q      <= '0;
      pass_pre_increment_q  <= '0;
      pass_post_decay_q     <= '0;
      pass_post_increment_q <= '0;
    end else if (seq_trace_pass_start) begin
      pass_pre_decay_q      <= regs_trace_rule.dx;
      pass_pre_increment_q  <= regs_trace_rule.xi;
      pass_post_decay_q     <= regs_trace_rule.dy;
      pass_post_increment_q <= regs_trace_rule.yi;
    end
  end

  assign trace_tap_pre_rd     = pass_read_s0;
  assign trace_tap_pre_group  = pass_group_q;
  assign trace_tap_post_rd    = pass_read_s0;
  assign trace_tap_post_group = pass_group_q;

  // ==========================================================================
  // Trace pass pipeline
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_s1 <= 1'b0;
      pass_valid_s2 <= 1'b0;
      pass_valid_s3 <= 1'b0;
      pass_done_q   <= 1'b0;
    end else begin
      pass_valid_s1 <= pass_read_s0;
      pass_valid_s2 <= pass_valid_s1;
      pass_valid_s3 <= pass_valid_s2;
      pass_done_q   <= pass_valid_s3 && pass_group_s3 == LastWord;
    end
  end

  // S0: group follows its read
  always_ff @(posedge clk) begin
    if (pass_read_s0) pass_group_s1 <= pass_group_q;
  end

  // S1: read words registered
  always_ff @(posedge clk) begin
    if (pass_valid_s1) begin
      pass_group_s2 <= pass_group_s1;
      pass_word_s2  <= macro_rdata;
    end
  end

  // S2: decay and increment, with the flags read two cycles earlier
  always_comb begin
    for (int unsigned m = 0; m < Macros; m++) begin
      for (int unsigned b = 0; b < TRACE_PER_WORD; b++) begin
        if (m < X_MACROS) begin
          pass_next_s2[m][TRACE_W*b+:TRACE_W] = decay_trace(
            pass_word_s2[m][TRACE_W*b+:TRACE_W],
            pass_pre_decay_q,
            pass_pre_increment_q,
            tap_trace_pre_flags[TRACE_PER_WORD*m+b]
          );
        end else begin
          pass_next_s2[m][TRACE_W*b+:TRACE_W] = decay_trace(
            pass_word_s2[m][TRACE_W*b+:TRACE_W],
            pass_post_decay_q,
            pass_post_increment_q,
            tap_trace_post_flags[TRACE_PER_WORD*(m-X_MACROS)+b]
          );
        end
      end
    end
  end

  // S3: write back
  always_ff @(posedge clk) begin
    if (pass_valid_s2) begin
      pass_group_s3 <= pass_group_s2;
      pass_word_s3  <= pass_next_s2;
    end
  end

  assign trace_seq_pass_done = pass_done_q;

  // ==========================================================================
  // Clear
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_word_q   <= '0;
      clear_done_q   <= 1'b0;
    end else begin
      clear_done_q <= clear_active_q && clear_word_q == LastWord;
      if (seq_trace_clear_start) begin
        clear_active_q <= 1'b1;
        clear_word_q   <= '0;
      end else if (clear_active_q) begin
        clear_word_q <= clear_word_q + 1'b1;
        if (clear_word_q == LastWord) clear_active_q <= 1'b0;
      end
    end
  end

  assign trace_seq_clear_done = clear_done_q;

  // ==========================================================================
  // Sweep lookups
  // ==========================================================================
  assign lookup_x_macro = sweep_lookup_axon[ByteW+:XMacroW];
  assign lookup_x_word = sweep_lookup_axon[XWordLsb+:TRACE_WORD_W];
  assign lookup_y_macro = sweep_lookup_neuron[ByteW+:YMacroW];
  assign lookup_y_word = sweep_lookup_neuron[YWordLsb+:TRACE_WORD_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_valid_s1 <= 1'b0;
    else lookup_valid_s1 <= sweep_lookup_valid;
  end

  always_ff @(posedge clk) begin
    if (sweep_lookup_valid) begin
      lookup_x_macro_s1 <= lookup_x_macro;
      lookup_x_byte_s1  <= sweep_lookup_axon[ByteW-1:0];
      lookup_y_macro_s1 <= lookup_y_macro;
      lookup_y_byte_s1  <= sweep_lookup_neuron[ByteW-1:0];
    end
  end

  assign lookup_x_data_s1 = x_rdata[lookup_x_macro_s1];
  assign lookup_y_data_s1 = y_rdata[lookup_y_macro_s1];

  always_ff @(posedge clk) begin
    if (lookup_valid_s1) begin
      trace_sweep_x_q <= lookup_x_data_s1[TRACE_W*lookup_x_byte_s1+:TRACE_W];
      trace_sweep_y_q <= lookup_y_data_s1[TRACE_W*lookup_y_byte_s1+:TRACE_W];
    end
  end

  assign trace_sweep_x = trace_sweep_x_q;
  assign trace_sweep_y = trace_sweep_y_q;

  // ==========================================================================
  // Table window
  // ==========================================================================
  // A write reads the word, merges the byte and writes it back two cycles
  // later, because the macros have no write mask. The request fields are held
  // until the acknowledge, so they are used directly in every cycle.
  assign win_byte = regs_trace_win_index[ByteW-1:0];

  assign win_x_macro = regs_trace_win_index[ByteW+:XMacroW];
  assign win_y_macro = regs_trace_win_index[ByteW+:YMacroW];

  always_comb begin
    if (regs_trace_win_sel) begin
      win_macro = FirstYMacro + MacroW'(win_y_macro);
      win_word  = regs_trace_win_index[YWordLsb+:TRACE_WORD_W];
    end else begin
      win_macro = MacroW'(win_x_macro);
      win_word  = regs_trace_win_index[XWordLsb+:TRACE_WORD_W];
    end
  end

  assign win_start = regs_trace_win_req && win_state_q == WIN_IDLE;
  assign win_write = win_state_q == WIN_ACK && regs_trace_win_we;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q <= WIN_IDLE;
    end else begin
      unique case (win_state_q)
        WIN_IDLE: if (win_start) win_state_q <= WIN_DATA;
        WIN_DATA: win_state_q <= WIN_ACK;
        default:  win_state_q <= WIN_IDLE;
      endcase
    end
  end

  assign win_data_s1 = regs_trace_win_sel ? y_rdata[win_y_macro] : x_rdata[win_x_macro];

  always_comb begin
    win_merged_s1 = win_data_s1;
    win_merged_s1[TRACE_W*win_byte+:TRACE_W] = regs_trace_win_wdata;
  end

  always_ff @(posedge clk) begin
    if (win_state_q == WIN_DATA) begin
      win_rdata_q <= win_data_s1[TRACE_W*win_byte+:TRACE_W];
      win_word_q  <= win_merged_s1;
    end
  end

  assign trace_regs_win_ack   = win_state_q == WIN_ACK;
  assign trace_regs_win_rdata = win_rdata_q;

  // ==========================================================================
  // Macro ports
  // ==========================================================================
  // Clear, pass, lookups and the window never overlap. The order below only
  // keeps a single access on each macro if they were ever to meet.
  always_comb begin
    for (int unsigned m = 0; m < Macros; m++) begin
      macro_ce[m]    = 1'b0;
      macro_we[m]    = 1'b0;
      macro_addr[m]  = '0;
      macro_wdata[m] = '0;
      if (clear_active_q) begin
        macro_ce[m]   = 1'b1;
        macro_we[m]   = 1'b1;
        macro_addr[m] = clear_word_q;
      end else if (pass_valid_s3) begin
        macro_ce[m]    = 1'b1;
        macro_we[m]    = 1'b1;
        macro_addr[m]  = pass_group_s3;
        macro_wdata[m] = pass_word_s3[m];
      end else if (pass_read_s0) begin
        macro_ce[m]   = 1'b1;
        macro_addr[m] = pass_group_q;
      end else if (sweep_lookup_valid) begin
        if (m < X_MACROS) begin
          macro_ce[m]   = lookup_x_macro == XMacroW'(m);
          macro_addr[m] = lookup_x_word;
        end else begin
          macro_ce[m]   = lookup_y_macro == YMacroW'(m - X_MACROS);
          macro_addr[m] = lookup_y_word;
        end
      end else if (win_start || win_write) begin
        macro_ce[m]    = win_macro == MacroW'(m);
        macro_we[m]    = win_write;
        macro_addr[m]  = win_word;
        macro_wdata[m] = win_word_q;
      end
    end
  end

  for (genvar m = 0; m < Macros; m++) begin : g_macro
    pb_ram_sp_256x32 u_ram (
        .clk  (clk),
        .ce   (macro_ce[m]),
        .we   (macro_we[m]),
        .addr (macro_addr[m]),
        .wdata(macro_wdata[m]),
        .rdata(macro_rdata[m])
    );
  end

  assign x_rdata = macro_rdata[X_MACROS-1:0];
  assign y_rdata = macro_rdata[Macros-1:X_MACROS];

endmodule
