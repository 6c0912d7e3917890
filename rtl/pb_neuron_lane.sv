// ============================================================================
// pb_neuron_lane.sv : leaky integrate-and-fire update, one lane
// ============================================================================

module pb_neuron_lane
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring bank
    input logic                   bank_lane_charge_valid,
    input logic [RING_DATA_W-1:0] bank_lane_charge,

    // Registers
    input pb_profile_t [NUM_PROFILES-1:0] regs_lane_profiles,

    // Egress and sequencer
    output logic               lane_egress_valid,
    output logic               lane_egress_spike,
    output logic [LOCAL_W-1:0] lane_egress_index,
    output logic               lane_seq_done,

    // Table port
    input  logic                      tport_nstate_req,
    input  logic                      tport_nstate_we,
    input  logic [NSTATE_WORD_AW-1:0] tport_nstate_addr,
    input  logic [ NSTATE_DATA_W-1:0] tport_nstate_wdata,
    output logic                      nstate_tport_gnt,
    output logic                      nstate_tport_rvalid,
    output logic [ NSTATE_DATA_W-1:0] nstate_tport_rdata
);

  // ==========================================================================
  // Local sizes
  // ==========================================================================
  localparam int unsigned RamAddrW = 8;
  localparam int unsigned LaneSelW = $clog2(RING_LANES);
  localparam logic [LOCAL_W-1:0] LastIndex = LOCAL_W'(BANK_NEURONS - 1);
  localparam logic [NSTATE_WORD_AW-1:0] LastWord = NSTATE_WORD_AW'(NSTATE_WORDS - 1);

  // The membrane is split at the decay width, so the high partial product is
  // already the retained part of v * D and the low one only adds a carry.
  localparam int unsigned SplitW = DECAY_W;
  localparam int unsigned HighW = MEMBRANE_W - SplitW;
  localparam int unsigned ProductHighW = HighW + DECAY_W + 1;
  localparam int unsigned ProductLowW = SplitW + DECAY_W;
  localparam logic [ProductLowW-1:0] RoundHalf = ProductLowW'(1) << (DECAY_W - 1);
  localparam int unsigned WideW = MEMBRANE_W + 2;

  localparam int unsigned SlotPadW = NSTATE_SLOT_W - NEURON_STATE_W;
  localparam logic [NSTATE_DATA_W-1:0] StateMask = {
    {SlotPadW{1'b0}}, {NEURON_STATE_W{1'b1}}, {SlotPadW{1'b0}}, {NEURON_STATE_W{1'b1}}
  };

  // ==========================================================================
  // Sweep control
  // ==========================================================================
  logic lane_busy_q;
  logic lane_start;
  logic lane_seq_done_q;

  assign lane_start = bank_lane_charge_valid && !lane_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q <= 1'b0;
    end else if (lane_start) begin
      lane_busy_q <= 1'b1;
    end else if (lane_seq_done_q) begin
      lane_busy_q <= 1'b0;
    end
  end

  // State reads, one word every other cycle from the first charge word
  logic                      read_active_q;
  logic                      read_skip_q;
  logic [NSTATE_WORD_AW-1:0] read_word_q;
  logic                      lane_read;
  logic [NSTATE_WORD_AW-1:0] lane_read_addr;

  assign lane_read      = lane_start || (read_active_q && !read_skip_q);
  assign lane_read_addr = lane_start ? '0 : read_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active_q <= 1'b0;
      read_skip_q   <= 1'b0;
      read_word_q   <= '0;
    end else if (lane_start) begin
      read_active_q <= 1'b1;
      read_skip_q   <= 1'b1;
      read_word_q   <= NSTATE_WORD_AW'(1);
    end else if (read_active_q) begin
      read_skip_q <= !read_skip_q;
      if (!read_skip_q) begin
        read_word_q <= read_word_q + 1'b1;
        if (read_word_q == LastWord) read_active_q <= 1'b0;
      end
    end
  end

  // Neuron feed, one neuron a cycle
  logic               valid_s0;
  logic [LOCAL_W-1:0] index_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      index_s0 <= '0;
    end else if (lane_start) begin
      valid_s0 <= 1'b1;
      index_s0 <= '0;
    end else if (valid_s0) begin
      index_s0 <= index_s0 + 1'b1;
      if (index_s0 == LastIndex) valid_s0 <= 1'b0;
    end
  end

  // ==========================================================================
  // Charge buffer
  // ==========================================================================
  logic [RING_DATA_W-1:0] charge_buffer_q [2];
  logic                   charge_wr_ptr_q;
  logic                   charge_rd_ptr_q;
  logic                   charge_pop;

  assign charge_pop = valid_s0 && (&index_s0[LaneSelW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_wr_ptr_q <= 1'b0;
      charge_rd_ptr_q <= 1'b0;
    end else begin
      if (bank_lane_charge_valid) charge_wr_ptr_q <= !charge_wr_ptr_q;
      if (charge_pop) charge_rd_ptr_q <= !charge_rd_ptr_q;
    end
  end

  always_ff @(posedge clk) begin
    if (bank_lane_charge_valid) charge_buffer_q[charge_wr_ptr_q] <= bank_lane_charge;
  end

  // ==========================================================================
  // Neuron state macro
  // ==========================================================================
  logic                      lane_write;
  logic [NSTATE_WORD_AW-1:0] write_addr_s5;
  logic [ NSTATE_DATA_W-1:0] write_data_s5;

  logic                      ram_ce;
  logic                      ram_we;
  logic [NSTATE_WORD_AW-1:0] ram_addr;
  logic [ NSTATE_DATA_W-1:0] ram_wdata;
  logic [ NSTATE_DATA_W-1:0] ram_rdata;

  // Table port only between phases
  assign nstate_tport_gnt = tport_nstate_req && !lane_busy_q && !lane_start;

  assign ram_ce = lane_read || lane_write || nstate_tport_gnt;
  assign ram_we = lane_write || (nstate_tport_gnt && tport_nstate_we);

  always_comb begin
    if (lane_read) begin
      ram_addr = lane_read_addr;
    end else if (lane_write) begin
      ram_addr = write_addr_s5;
    end else begin
      ram_addr = tport_nstate_addr;
    end
  end

  assign ram_wdata = lane_write ? write_data_s5 : (tport_nstate_wdata & StateMask);

  pb_ram_sp_256x128 u_state_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (RamAddrW'(ram_addr)),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nstate_tport_rvalid <= 1'b0;
    end else begin
      nstate_tport_rvalid <= nstate_tport_gnt && !tport_nstate_we;
    end
  end

  assign nstate_tport_rdata = ram_rdata & StateMask;

  // ==========================================================================
  // S0: state, charge and profile select
  // ==========================================================================
  pb_neuron_state_t                   even_state_s0;
  pb_neuron_state_t                   odd_state_q;
  pb_neuron_state_t                   state_s0;
  pb_profile_t                        profile_s0;
  logic             [RING_DATA_W-1:0] charge_word_s0;
  logic signed      [   CHARGE_W-1:0] charge_s0;

  assign even_state_s0 = ram_rdata[NEURON_STATE_W-1:0];

  // The odd half is kept because the macro is written in the next cycle
  always_ff @(posedge clk) begin
    if (valid_s0 && !index_s0[0]) odd_state_q <= ram_rdata[NSTATE_SLOT_W+:NEURON_STATE_W];
  end

  assign state_s0       = index_s0[0] ? odd_state_q : even_state_s0;
  assign profile_s0     = regs_lane_profiles[state_s0.profile];
  assign charge_word_s0 = charge_buffer_q[charge_rd_ptr_q];
  assign charge_s0      = charge_word_s0[CHARGE_W*index_s0[LaneSelW-1:0]+:CHARGE_W];

  logic                               valid_s1;
  logic           [      LOCAL_W-1:0] index_s1;
  logic signed    [   MEMBRANE_W-1:0] membrane_s1;
  logic           [     REFRAC_W-1:0] refrac_s1;
  logic           [PROFILE_IDX_W-1:0] profile_idx_s1;
  logic           [      DECAY_W-1:0] decay_s1;
  logic signed    [  THRESHOLD_W-1:0] threshold_s1;
  pb_reset_mode_e                     reset_mode_s1;
  logic           [     REFRAC_W-1:0] refrac_period_s1;
  logic signed    [     CHARGE_W-1:0] charge_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      index_s1         <= index_s0;
      membrane_s1      <= state_s0.membrane;
      refrac_s1        <= state_s0.refrac;
      profile_idx_s1   <= state_s0.profile;
      decay_s1         <= profile_s0.decay;
      threshold_s1     <= profile_s0.threshold;
      reset_mode_s1    <= profile_s0.reset_mode;
      refrac_period_s1 <= profile_s0.refrac_period;
      charge_s1        <= charge_s0;
    end
  end

  // ==========================================================================
  // S1: partial products of v * D
  // ==========================================================================
  logic signed [       HighW-1:0] membrane_high_s1;
  logic        [      SplitW-1:0] membrane_low_s1;
  logic signed [ProductHighW-1:0] product_high_s1;
  logic        [      SplitW-1:0] round_carry_s1;

  assign membrane_high_s1 = membrane_s1[MEMBRANE_W-1:SplitW];
  assign membrane_low_s1 = membrane_s1[SplitW-1:0];
  assign product_high_s1 = membrane_high_s1 * $signed({1'b0, decay_s1});
  assign round_carry_s1   = SplitW'((ProductLowW'(membrane_low_s1) * ProductLowW'(decay_s1)
                                      + RoundHalf) >> DECAY_W);

  logic                               valid_s2;
  logic           [      LOCAL_W-1:0] index_s2;
  logic signed    [ ProductHighW-1:0] product_high_s2;
  logic           [       SplitW-1:0] round_carry_s2;
  logic signed    [     CHARGE_W-1:0] charge_s2;
  logic           [     REFRAC_W-1:0] refrac_s2;
  logic           [PROFILE_IDX_W-1:0] profile_idx_s2;
  logic signed    [  THRESHOLD_W-1:0] threshold_s2;
  pb_reset_mode_e                     reset_mode_s2;
  logic           [     REFRAC_W-1:0] refrac_period_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      index_s2         <= index_s1;
      product_high_s2  <= product_high_s1;
      round_carry_s2   <= round_carry_s1;
      charge_s2        <= charge_s1;
      refrac_s2        <= refrac_s1;
      profile_idx_s2   <= profile_idx_s1;
      threshold_s2     <= threshold_s1;
      reset_mode_s2    <= reset_mode_s1;
      refrac_period_s2 <= refrac_period_s1;
    end
  end

  // ==========================================================================
  // S2: leak with rounding, integrate, saturate
  // ==========================================================================
  logic signed [     WideW-1:0] leak_sum_s2;
  logic signed [MEMBRANE_W-1:0] integrated_s2;

  assign leak_sum_s2 = WideW'(product_high_s2) + $signed(
      WideW'(round_carry_s2)
  ) + WideW'(charge_s2);
  assign integrated_s2 = sat_membrane(leak_sum_s2);

  logic                               valid_s3;
  logic           [      LOCAL_W-1:0] index_s3;
  logic signed    [   MEMBRANE_W-1:0] integrated_s3;
  logic           [     REFRAC_W-1:0] refrac_s3;
  logic           [PROFILE_IDX_W-1:0] profile_idx_s3;
  logic signed    [  THRESHOLD_W-1:0] threshold_s3;
  pb_reset_mode_e                     reset_mode_s3;
  logic           [     REFRAC_W-1:0] refrac_period_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      index_s3         <= index_s2;
      integrated_s3    <= integrated_s2;
      refrac_s3        <= refrac_s2;
      profile_idx_s3   <= profile_idx_s2;
      threshold_s3     <= threshold_s2;
      reset_mode_s3    <= reset_mode_s2;
      refrac_period_s3 <= refrac_period_s2;
    end
  end

  // ==========================================================================
  // S3: threshold, reset and refractory
  // ==========================================================================
  logic signed      [WideW-1:0] excess_s3;
  logic                         refrac_zero_s3;
  logic                         spike_s3;
  pb_neuron_state_t             next_state_s3;

  assign excess_s3      = WideW'(integrated_s3) - WideW'(threshold_s3);
  assign refrac_zero_s3 = (refrac_s3 == '0);
  assign spike_s3       = refrac_zero_s3 && !excess_s3[WideW-1];

  always_comb begin
    next_state_s3.profile = profile_idx_s3;
    if (spike_s3) begin
      next_state_s3.refrac = refrac_period_s3;
      if (reset_mode_s3 == RESET_SUBTRACT) begin
        next_state_s3.membrane = sat_membrane(excess_s3);
      end else begin
        next_state_s3.membrane = '0;
      end
    end else begin
      next_state_s3.membrane = integrated_s3;
      next_state_s3.refrac   = refrac_zero_s3 ? '0 : refrac_s3 - 1'b1;
    end
  end

  logic                           valid_s4;
  logic             [LOCAL_W-1:0] index_s4;
  logic                           spike_s4;
  pb_neuron_state_t               next_state_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      index_s4      <= index_s3;
      spike_s4      <= spike_s3;
      next_state_s4 <= next_state_s3;
    end
  end

  assign lane_egress_valid = valid_s4;
  assign lane_egress_spike = spike_s4;
  assign lane_egress_index = index_s4;

  // ==========================================================================
  // S4: word assembly and state write
  // ==========================================================================
  pb_neuron_state_t                     even_state_q;
  logic                                 write_valid_s5;
  logic                                 write_word_s4;
  logic             [NSTATE_DATA_W-1:0] write_data_s4;

  assign write_word_s4 = valid_s4 && index_s4[0];
  assign write_data_s4 = {{SlotPadW{1'b0}}, next_state_s4, {SlotPadW{1'b0}}, even_state_q};

  always_ff @(posedge clk) begin
    if (valid_s4 && !index_s4[0]) even_state_q <= next_state_s4;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s5  <= 1'b0;
      lane_seq_done_q <= 1'b0;
    end else begin
      write_valid_s5  <= write_word_s4;
      lane_seq_done_q <= valid_s4 && (index_s4 == LastIndex);
    end
  end

  always_ff @(posedge clk) begin
    if (write_word_s4) begin
      write_addr_s5 <= index_s4[LOCAL_W-1:1];
      write_data_s5 <= write_data_s4;
    end
  end

  assign lane_write    = write_valid_s5;
  assign lane_seq_done = lane_seq_done_q;

endmodule
