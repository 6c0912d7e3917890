// ============================================================================
// pb_regs.sv : APB register file, counters and profiles
// ============================================================================

module pb_regs
  import pb_pkg::*;
#(
    parameter  int unsigned APB_ADDR_W = 12,
    localparam int unsigned RETIRED_W  = $clog2(2 * NUM_BANKS * RING_LANES + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB3 slave
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    // Byte address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          31:0] s_apb_pwdata,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    // Sequencer and lanes
    output logic                           regs_seq_enable,
    output logic                           regs_seq_ring_clear,
    output logic                           regs_seq_step_wr,
    output logic        [      STEP_W-1:0] regs_seq_step_wdata,
    output logic                           regs_seq_profile_pending,
    output pb_profile_t [NUM_PROFILES-1:0] regs_lane_profiles,
    input  logic        [      STEP_W-1:0] seq_regs_step,
    input  logic                           seq_regs_phase_busy,
    input  logic                           seq_regs_stepping,
    input  logic                           seq_regs_idle,
    input  logic                           seq_regs_sweep_busy,
    input  logic                           seq_regs_ring_clear_err,
    input  logic                           seq_regs_step_wr_err,
    input  logic                           seq_regs_step_wr_taken,
    input  logic                           seq_regs_step_req_err,
    input  logic                           seq_regs_step_done,
    input  logic                           seq_regs_phase_cycles_valid,
    input  logic        [            15:0] seq_regs_phase_cycles,
    input  logic        [   RETIRED_W-1:0] seq_regs_retired,

    // Event pulses
    input logic ingress_regs_accepted,
    input logic ingress_regs_late,
    input logic ingress_regs_out_of_window,
    input logic fetch_regs_list_error,
    input logic egress_regs_spike
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned WordW = APB_ADDR_W - 2;

  localparam logic [WordW-1:0] RegId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] RegCtrl = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] RegStatus = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] RegError = WordW'('h00C >> 2);
  localparam logic [WordW-1:0] RegStep = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] RegPhaseCycles = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] RegCntBase = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] RegProfileBase = WordW'('h100 >> 2);

  localparam logic [31:0] IdValue = 32'h5042_0100;

  localparam int unsigned ProfileLoW = 32;
  localparam int unsigned ProfileHiW = PROFILE_W - ProfileLoW;
  localparam int unsigned ErrorW = 6;

  // Counter order follows the map from CNT_ACCEPTED upwards
  typedef enum logic [2:0] {
    CNT_ACCEPTED      = 3'd0,
    CNT_LATE          = 3'd1,
    CNT_OUT_OF_WINDOW = 3'd2,
    CNT_RETIRED       = 3'd3,
    CNT_SPIKES        = 3'd4,
    CNT_STEPS         = 3'd5,
    CNT_LIST_ERRORS   = 3'd6
  } counter_e;

  localparam int unsigned NumCounters = 7;

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  logic                     live_q;
  logic                     hi_write_q;
  logic                     lo_write_q;
  logic                     ctrl_write_q;
  logic                     step_write_q;
  logic                     error_write_q;
  logic [PROFILE_IDX_W-1:0] write_index_q;
  logic                     pslverr_q;
  logic [             31:0] prdata_q;

  logic                     apb_setup;
  logic                     apb_access;
  logic                     apb_unseen;
  logic                     apb_decode;
  logic                     apb_write;
  logic                     setup_write;
  logic [        WordW-1:0] setup_word;
  logic                     setup_mapped;
  logic                     setup_profile;
  logic [PROFILE_IDX_W-1:0] setup_index;
  logic [             31:0] setup_rdata;
  logic                     profile_pending_q;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_access = s_apb_psel && s_apb_penable;

  // An access phase in the first cycle after reset has its setup phase in
  // reset. It is decoded like a setup of its own that answers PSLVERR and
  // zero, so it completes one cycle later with no effect.
  assign apb_unseen = apb_access && !live_q;
  assign apb_decode = apb_setup || apb_unseen;

  assign setup_write = apb_setup && s_apb_pwrite;
  assign setup_word = s_apb_paddr[APB_ADDR_W-1:2];

  assign s_apb_pready = live_q && !(hi_write_q && profile_pending_q);
  assign apb_write = apb_access && s_apb_pready && !pslverr_q;

  assign setup_profile = (setup_word >= RegProfileBase)
      && (setup_word < RegProfileBase + WordW'(2 * NUM_PROFILES));

  always_comb begin
    setup_mapped = setup_profile;
    if (setup_word <= RegPhaseCycles) setup_mapped = 1'b1;
    if (setup_word >= RegCntBase && setup_word < RegCntBase + WordW'(NumCounters)) begin
      setup_mapped = 1'b1;
    end
  end

  // Read data, the error answer and the write target are all decoded in the
  // setup phase, so the access phase sees flops only.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      hi_write_q    <= 1'b0;
      lo_write_q    <= 1'b0;
      ctrl_write_q  <= 1'b0;
      step_write_q  <= 1'b0;
      error_write_q <= 1'b0;
      write_index_q <= '0;
      pslverr_q     <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (apb_decode) begin
        hi_write_q    <= setup_write && setup_profile && setup_word[0];
        lo_write_q    <= setup_write && setup_profile && !setup_word[0];
        ctrl_write_q  <= setup_write && (setup_word == RegCtrl);
        step_write_q  <= setup_write && (setup_word == RegStep);
        error_write_q <= setup_write && (setup_word == RegError);
        write_index_q <= setup_index;
        pslverr_q     <= apb_unseen || !setup_mapped;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apb_decode) prdata_q <= (apb_setup && !s_apb_pwrite) ? setup_rdata : '0;
  end

  assign s_apb_prdata  = prdata_q;
  assign s_apb_pslverr = pslverr_q;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic              enable_q;
  logic              ring_clear_q;
  logic              step_wr_q;
  logic [STEP_W-1:0] step_wdata_q;
  logic              counter_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      ring_clear_q <= 1'b0;
      step_wr_q    <= 1'b0;
      step_wdata_q <= '0;
    end else begin
      ring_clear_q <= 1'b0;
      step_wr_q    <= 1'b0;
      if (apb_write && ctrl_write_q) begin
        enable_q     <= s_apb_pwdata[0];
        ring_clear_q <= s_apb_pwdata[1];
      end
      if (apb_write && step_write_q) begin
        step_wr_q    <= 1'b1;
        step_wdata_q <= s_apb_pwdata[STEP_W-1:0];
      end
    end
  end

  assign counter_clear       = apb_write && ctrl_write_q && s_apb_pwdata[2];

  assign regs_seq_enable     = enable_q;
  assign regs_seq_ring_clear = ring_clear_q;
  assign regs_seq_step_wr    = step_wr_q;
  assign regs_seq_step_wdata = step_wdata_q;

  // ==========================================================================
  // Error flags
  // ==========================================================================
  logic [ErrorW-1:0] error_q;
  logic [ErrorW-1:0] error_set;
  logic [ErrorW-1:0] error_clear;

  assign error_set = {
    seq_regs_step_req_err,
    seq_regs_step_wr_err,
    seq_regs_ring_clear_err,
    fetch_regs_list_error,
    ingress_regs_out_of_window,
    ingress_regs_late
  };

  assign error_clear = (apb_write && error_write_q) ? s_apb_pwdata[ErrorW-1:0] : '0;

  // A flag raised in the cycle of its clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) error_q <= '0;
    else error_q <= (error_q & ~error_clear) | error_set;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [         31:0] counter_q  [NumCounters];
  logic [RETIRED_W-1:0] counter_inc[NumCounters];

  always_comb begin
    counter_inc[CNT_ACCEPTED]      = RETIRED_W'(ingress_regs_accepted);
    counter_inc[CNT_LATE]          = RETIRED_W'(ingress_regs_late);
    counter_inc[CNT_OUT_OF_WINDOW] = RETIRED_W'(ingress_regs_out_of_window);
    counter_inc[CNT_RETIRED]       = seq_regs_retired;
    counter_inc[CNT_SPIKES]        = RETIRED_W'(egress_regs_spike);
    counter_inc[CNT_STEPS]         = RETIRED_W'(seq_regs_step_done);
    counter_inc[CNT_LIST_ERRORS]   = RETIRED_W'(fetch_regs_list_error);
  end

  // Events in the cycle of COUNTER_CLEAR are counted from zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCounters; c++) counter_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (counter_clear) counter_q[c] <= 32'(counter_inc[c]);
        else counter_q[c] <= counter_q[c] + 32'(counter_inc[c]);
      end
    end
  end

  // ==========================================================================
  // Phase length
  // ==========================================================================
  logic [15:0] phase_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase_cycles_q <= '0;
    else if (seq_regs_phase_cycles_valid) phase_cycles_q <= seq_regs_phase_cycles;
  end

  // ==========================================================================
  // Profiles
  // ==========================================================================
  // PROFILE_LO fills the shared staging word and PROFILE_HI commits both
  // halves. Inside a phase the commit is parked, and the sequencer holds the
  // next phase until it has landed.
  pb_profile_t [ NUM_PROFILES-1:0] profile_q;
  logic        [   ProfileLoW-1:0] staging_q;
  pb_profile_t                     pending_value_q;
  logic        [PROFILE_IDX_W-1:0] pending_index_q;

  logic                            hi_write;
  pb_profile_t                     hi_value;
  logic                            commit_now;
  logic                            commit_pending;

  assign hi_write       = apb_write && hi_write_q;
  assign hi_value       = pb_profile_t'({s_apb_pwdata[ProfileHiW-1:0], staging_q});

  assign commit_pending = profile_pending_q && !seq_regs_phase_busy;
  assign commit_now     = hi_write && !seq_regs_phase_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_pending_q <= 1'b0;
      for (int p = 0; p < NUM_PROFILES; p++) profile_q[p] <= '0;
      staging_q       <= '0;
      pending_value_q <= '0;
      pending_index_q <= '0;
    end else begin
      if (apb_write && lo_write_q) begin
        staging_q <= s_apb_pwdata;
      end

      // A second HI write waits with PREADY low, so at most one is parked
      if (commit_pending) begin
        profile_q[pending_index_q] <= pending_value_q;
        profile_pending_q          <= 1'b0;
      end
      if (commit_now) begin
        profile_q[write_index_q] <= hi_value;
      end else if (hi_write) begin
        profile_pending_q <= 1'b1;
        pending_index_q   <= write_index_q;
        pending_value_q   <= hi_value;
      end
    end
  end

  assign regs_seq_profile_pending = profile_pending_q;
  assign regs_lane_profiles       = profile_q;

  // ==========================================================================
  // Read data
  // ==========================================================================
  logic [PROFILE_IDX_W:0] profile_word;

  assign profile_word = (PROFILE_IDX_W + 1)'(setup_word - RegProfileBase);
  assign setup_index  = profile_word[PROFILE_IDX_W:1];

  always_comb begin
    setup_rdata = '0;
    if (setup_profile) begin
      if (profile_word[0]) setup_rdata = 32'(profile_q[setup_index][PROFILE_W-1:ProfileLoW]);
      else setup_rdata = profile_q[setup_index][ProfileLoW-1:0];
    end else if (setup_mapped) begin
      case (setup_word)
        RegId:          setup_rdata = IdValue;
        RegCtrl:        setup_rdata = 32'(enable_q);
        RegStatus: begin
          setup_rdata = 32'({
            profile_pending_q,
            seq_regs_phase_busy,
            seq_regs_stepping,
            seq_regs_sweep_busy,
            seq_regs_idle
          });
        end
        RegError:       setup_rdata = 32'(error_q);
        // N is loaded one cycle after the pulse of a taken STEP write, so a
        // read set up in the pulse cycle takes the written value
        RegStep:        setup_rdata = 32'(seq_regs_step_wr_taken ? step_wdata_q : seq_regs_step);
        RegPhaseCycles: setup_rdata = 32'(phase_cycles_q);
        default: begin
          for (int c = 0; c < NumCounters; c++) begin
            if (setup_word == RegCntBase + WordW'(c)) setup_rdata = counter_q[c];
          end
        end
      endcase
    end
  end

endmodule
