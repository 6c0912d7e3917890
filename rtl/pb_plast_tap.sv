// ============================================================================
// pb_plast_tap.sv : pre and post taps with fired flags
// ============================================================================

module pb_plast_tap
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Streams
    input  logic                s_axis_pre_tvalid,
    output logic                s_axis_pre_tready,
    input  logic [STREAM_W-1:0] s_axis_pre_tdata,
    input  logic                s_axis_post_tvalid,
    output logic                s_axis_post_tready,
    input  logic [STREAM_W-1:0] s_axis_post_tdata,

    // Sequencer
    input  logic [STEP_W-1:0] seq_tap_step,
    input  logic              seq_tap_closed,
    input  logic              seq_tap_read_bank,
    input  logic [       1:0] seq_tap_clear,
    output logic              tap_seq_drained,

    // Registers
    input  logic       regs_tap_enable,
    output logic       tap_regs_pre_recorded,
    output logic       tap_regs_post_recorded,
    output logic [1:0] tap_regs_late,
    output logic [1:0] tap_regs_out_of_window,

    // Sweep lookups
    input  logic                sweep_lookup_valid,
    input  logic [  AXON_W-1:0] sweep_lookup_axon,
    input  logic [NEURON_W-1:0] sweep_lookup_neuron,
    output logic                tap_sweep_pre,
    output logic                tap_sweep_post,

    // Trace pass group reads
    input  logic                    trace_tap_pre_rd,
    input  logic [TRACE_WORD_W-1:0] trace_tap_pre_group,
    output logic [     X_GROUP-1:0] tap_trace_pre_flags,
    input  logic                    trace_tap_post_rd,
    input  logic [TRACE_WORD_W-1:0] trace_tap_post_group,
    output logic [     Y_GROUP-1:0] tap_trace_post_flags
);

  localparam int unsigned FLAG_BANKS = 2;
  localparam int unsigned PRE_BIT_W = $clog2(X_GROUP);
  localparam int unsigned POST_BIT_W = $clog2(Y_GROUP);
  localparam int unsigned EVENT_COUNT_W = 2;

  // Flags are kept as groups of the trace pass, so a group read is one
  // word select and a lookup is a group select followed by a bit select.
  // Both banks are packed vectors, which synthesis never takes for a memory.
  typedef logic [TRACE_WORDS-1:0][X_GROUP-1:0] pre_flags_t;
  typedef logic [TRACE_WORDS-1:0][Y_GROUP-1:0] post_flags_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  // Reserved bits of the beats are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  pb_plast_pre_beat_t                     pre_beat;
  pb_plast_post_beat_t                    post_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   ready_q;
  logic                                   pre_fire;
  logic                                   post_fire;

  logic                                   pre_valid_s1;
  logic                [      AXON_W-1:0] pre_axon_s1;
  logic                [      STEP_W-1:0] pre_tag_s1;
  logic                                   post_valid_s1;
  logic                [    NEURON_W-1:0] post_neuron_s1;
  logic                [      STEP_W-1:0] post_tag_s1;
  logic                [      STEP_W-1:0] step_s1;
  logic                [      STEP_W-1:0] step_prev_s1;
  logic                                   closed_s1;

  logic                                   pre_tag_now_s1;
  logic                                   pre_tag_prev_s1;
  logic                                   pre_record_s1;
  logic                                   pre_late_s1;
  logic                                   pre_out_of_window_s1;
  logic                                   post_tag_now_s1;
  logic                                   post_tag_prev_s1;
  logic                                   post_record_s1;
  logic                                   post_late_s1;
  logic                                   post_out_of_window_s1;

  pre_flags_t          [  FLAG_BANKS-1:0] pre_flag_banks;
  post_flags_t         [  FLAG_BANKS-1:0] post_flag_banks;
  pre_flags_t                             pre_read_flags;
  post_flags_t                            post_read_flags;

  logic                                   lookup_valid_s1;
  logic                [      AXON_W-1:0] lookup_axon_s1;
  logic                [    NEURON_W-1:0] lookup_neuron_s1;
  logic                                   lookup_pre_s2;
  logic                                   lookup_post_s2;

  logic                                   pre_group_rd_s1;
  logic                [TRACE_WORD_W-1:0] pre_group_s1;
  logic                [     X_GROUP-1:0] pre_group_flags_s2;
  logic                                   post_group_rd_s1;
  logic                [TRACE_WORD_W-1:0] post_group_s1;
  logic                [     Y_GROUP-1:0] post_group_flags_s2;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // One flop drives both treadys. It leaves reset low and rises at the first
  // edge after reset, so no beat is taken in the first cycle after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign s_axis_pre_tready  = ready_q;
  assign s_axis_post_tready = ready_q;

  assign pre_beat           = pb_plast_pre_beat_t'(s_axis_pre_tdata);
  assign post_beat          = pb_plast_post_beat_t'(s_axis_post_tdata);
  assign pre_fire           = s_axis_pre_tvalid && ready_q;
  assign post_fire          = s_axis_post_tvalid && ready_q;

  // ==========================================================================
  // Beat register (s1)
  // ==========================================================================
  // The tag compare is made on registered values, so the step window and
  // ENABLE are registered with the beat. A beat taken with ENABLE clear is
  // dropped here, with no flag and no count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_s1  <= 1'b0;
      post_valid_s1 <= 1'b0;
    end else begin
      pre_valid_s1  <= pre_fire && regs_tap_enable;
      post_valid_s1 <= post_fire && regs_tap_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (pre_fire) begin
      pre_axon_s1 <= pre_beat.axon;
      pre_tag_s1  <= pre_beat.tag;
    end
    if (post_fire) begin
      post_neuron_s1 <= post_beat.neuron;
      post_tag_s1    <= post_beat.step;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1      <= '0;
      step_prev_s1 <= '0;
      closed_s1    <= 1'b0;
    end else if (pre_fire || post_fire) begin
      step_s1      <= seq_tap_step;
      step_prev_s1 <= seq_tap_step - STEP_W'(1);
      closed_s1    <= seq_tap_closed;
    end
  end

  // ==========================================================================
  // Classification (s1)
  // ==========================================================================
  assign pre_tag_now_s1 = pre_tag_s1 == step_s1;
  assign pre_tag_prev_s1 = pre_tag_s1 == step_prev_s1;
  assign pre_record_s1 = pre_valid_s1 && (pre_tag_now_s1 || (pre_tag_prev_s1 && !closed_s1));
  assign pre_late_s1 = pre_valid_s1 && pre_tag_prev_s1 && closed_s1;
  assign pre_out_of_window_s1 = pre_valid_s1 && !pre_tag_now_s1 && !pre_tag_prev_s1;

  assign post_tag_now_s1 = post_tag_s1 == step_s1;
  assign post_tag_prev_s1 = post_tag_s1 == step_prev_s1;
  assign post_record_s1 = post_valid_s1 && (post_tag_now_s1 || (post_tag_prev_s1 && !closed_s1));
  assign post_late_s1 = post_valid_s1 && post_tag_prev_s1 && closed_s1;
  assign post_out_of_window_s1 = post_valid_s1 && !post_tag_now_s1 && !post_tag_prev_s1;

  // Only a beat in s1 can still set a flag of the bank being read
  assign tap_seq_drained = !(pre_record_s1 && (pre_tag_s1[0] == seq_tap_read_bank))
                        && !(post_record_s1 && (post_tag_s1[0] == seq_tap_read_bank));

  // Event pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_regs_pre_recorded  <= 1'b0;
      tap_regs_post_recorded <= 1'b0;
      tap_regs_late          <= '0;
      tap_regs_out_of_window <= '0;
    end else begin
      tap_regs_pre_recorded <= pre_record_s1;
      tap_regs_post_recorded <= post_record_s1;
      tap_regs_late <= EVENT_COUNT_W'(pre_late_s1) + EVENT_COUNT_W'(post_late_s1);
      tap_regs_out_of_window <= EVENT_COUNT_W'(pre_out_of_window_s1)
                              + EVENT_COUNT_W'(post_out_of_window_s1);
    end
  end

  // ==========================================================================
  // Fired flags
  // ==========================================================================
  // The bank of a recorded beat is bit 0 of its tag. A clear of a bank in
  // the same cycle wins over the set. Each bank is its own variable of 4,096
  // bits at most, the largest array kept in flops.
  for (genvar b = 0; b < FLAG_BANKS; b++) begin : g_bank
    pre_flags_t  pre_flag_q;
    post_flags_t post_flag_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pre_flag_q <= '0;
      end else if (seq_tap_clear[b]) begin
        pre_flag_q <= '0;
      end else if (pre_record_s1 && (pre_tag_s1[0] == b[0])) begin
        pre_flag_q[pre_axon_s1[AXON_W-1:PRE_BIT_W]][pre_axon_s1[PRE_BIT_W-1:0]] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        post_flag_q <= '0;
      end else if (seq_tap_clear[b]) begin
        post_flag_q <= '0;
      end else if (post_record_s1 && (post_tag_s1[0] == b[0])) begin
        post_flag_q[post_neuron_s1[NEURON_W-1:POST_BIT_W]][post_neuron_s1[POST_BIT_W-1:0]] <= 1'b1;
      end
    end

    assign pre_flag_banks[b]  = pre_flag_q;
    assign post_flag_banks[b] = post_flag_q;
  end

  assign pre_read_flags  = pre_flag_banks[seq_tap_read_bank];
  assign post_read_flags = post_flag_banks[seq_tap_read_bank];

  // ==========================================================================
  // Sweep lookups (s1 address, s2 flag)
  // ==========================================================================
  // The address is registered before the 4,096-way select and the result
  // after it. A result is held until the next lookup replaces it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lookup_valid_s1 <= 1'b0;
    else lookup_valid_s1 <= sweep_lookup_valid;
  end

  always_ff @(posedge clk) begin
    if (sweep_lookup_valid) begin
      lookup_axon_s1   <= sweep_lookup_axon;
      lookup_neuron_s1 <= sweep_lookup_neuron;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_pre_s2  <= 1'b0;
      lookup_post_s2 <= 1'b0;
    end else if (lookup_valid_s1) begin
      lookup_pre_s2 <= pre_read_flags[lookup_axon_s1[AXON_W-1:PRE_BIT_W]]
          [lookup_axon_s1[PRE_BIT_W-1:0]];
      lookup_post_s2 <= post_read_flags[lookup_neuron_s1[NEURON_W-1:POST_BIT_W]]
          [lookup_neuron_s1[POST_BIT_W-1:0]];
    end
  end

  assign tap_sweep_pre  = lookup_pre_s2;
  assign tap_sweep_post = lookup_post_s2;

  // ==========================================================================
  // Trace pass group reads (s1 group, s2 flags)
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_group_rd_s1  <= 1'b0;
      post_group_rd_s1 <= 1'b0;
    end else begin
      pre_group_rd_s1  <= trace_tap_pre_rd;
      post_group_rd_s1 <= trace_tap_post_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (trace_tap_pre_rd) pre_group_s1 <= trace_tap_pre_group;
    if (trace_tap_post_rd) post_group_s1 <= trace_tap_post_group;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_group_flags_s2  <= '0;
      post_group_flags_s2 <= '0;
    end else begin
      if (pre_group_rd_s1) pre_group_flags_s2 <= pre_read_flags[pre_group_s1];
      if (post_group_rd_s1) post_group_flags_s2 <= post_read_flags[post_group_s1];
    end
  end

  assign tap_trace_pre_flags  = pre_group_flags_s2;
  assign tap_trace_post_flags = post_group_flags_s2;

endmodule
