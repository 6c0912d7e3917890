// ============================================================================
// pb_plast_seq.sv : plasticity step handshake and phase control
// ============================================================================

module pb_plast_seq
  import pb_plast_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Barrier
    input  logic step_req,
    output logic step_done,

    // Registers
    input  logic                         regs_seq_enable,
    input  logic                         regs_seq_learn,
    input  logic            [ MOD_W-1:0] regs_seq_modulator,
    input  logic                         regs_seq_clear,
    input  logic                         regs_seq_step_wr,
    input  logic            [STEP_W-1:0] regs_seq_step_wdata,
    input  logic                         regs_seq_hold,
    output logic            [STEP_W-1:0] seq_regs_step,
    output logic                         seq_regs_stepping,
    output logic                         seq_regs_clearing,
    output pb_plast_phase_e              seq_regs_phase,
    output logic                         seq_regs_step_cycles_valid,
    output logic            [      31:0] seq_regs_step_cycles,
    output logic                         seq_regs_step_protocol_err,
    output logic                         seq_regs_step_done,

    // Taps
    output logic [STEP_W-1:0] seq_tap_step,
    output logic              seq_tap_closed,
    output logic              seq_tap_read_bank,
    output logic [       1:0] seq_tap_clear,
    input  logic              tap_seq_drained,

    // Sweep
    output logic             seq_sweep_start,
    output logic             seq_sweep_learn,
    output logic [MOD_W-1:0] seq_sweep_modulator,
    input  logic             sweep_seq_done,
    output logic             seq_sweep_clear_start,
    input  logic             sweep_seq_clear_done,

    // Traces
    output logic seq_trace_pass_start,
    input  logic trace_seq_pass_done,
    output logic seq_trace_clear_start,
    input  logic trace_seq_clear_done
);

  localparam int unsigned FLAG_BANKS = 2;
  localparam int unsigned CYCLES_W = $bits(seq_regs_step_cycles);

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_SWEEP,
    SEQ_TRACE,
    SEQ_FLAGS,
    SEQ_SKIP,
    SEQ_DONE,
    SEQ_CLEAR
  } seq_state_e;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  seq_state_e                  state_q;
  seq_state_e                  state_next;
  logic                        step_req_q;
  logic                        step_done_q;
  logic                        step_done_rise_q;
  logic                        early_drop_q;
  logic                        protocol_err_q;
  logic                        request_take;
  logic                        request_fall;
  logic                        request_rise;
  logic                        clear_take;
  logic                        done_enter;
  logic                        flags_enter;

  logic       [    STEP_W-1:0] step_q;
  logic       [FLAG_BANKS-1:0] flag_clear_q;
  logic                        learn_q;
  logic       [     MOD_W-1:0] modulator_q;

  logic                        sweep_start_q;
  logic                        trace_start_q;
  logic                        clear_start_q;
  logic                        sweep_cleared_q;
  logic                        trace_cleared_q;
  logic                        clear_finished;

  logic       [  CYCLES_W-1:0] cycles_q;

  // ==========================================================================
  // Barrier handshake
  // ==========================================================================
  // Requests wait while an APB access that holds them is in its setup or
  // access phase, and in the pulse cycle of a CLEAR or STEP write.
  assign request_take = (state_q == SEQ_IDLE) && step_req && !step_done_q && !regs_seq_hold
                     && !regs_seq_clear && !regs_seq_step_wr;
  assign clear_take = (state_q == SEQ_IDLE) && regs_seq_clear;
  assign request_fall = step_req_q && !step_req && !step_done_q;
  assign request_rise = !step_req_q && step_req && step_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_req_q     <= 1'b0;
      protocol_err_q <= 1'b0;
    end else begin
      step_req_q     <= step_req;
      protocol_err_q <= request_fall || request_rise;
    end
  end

  // A request dropped before step_done still completes its step, and then
  // step_done is high for exactly one cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_drop_q <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      early_drop_q <= 1'b0;
    end else if (request_fall && seq_regs_stepping) begin
      early_drop_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Step state
  // ==========================================================================
  // A step requested with ENABLE clear only clears its flags, in SKIP. The
  // sweep answers a count of 0 by itself, so every enabled step starts it.
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      SEQ_IDLE: begin
        if (request_take) state_next = regs_seq_enable ? SEQ_DRAIN : SEQ_SKIP;
        else if (clear_take) state_next = SEQ_CLEAR;
      end
      SEQ_DRAIN: begin
        if (tap_seq_drained) state_next = SEQ_SWEEP;
      end
      SEQ_SWEEP: begin
        if (sweep_seq_done) state_next = SEQ_TRACE;
      end
      SEQ_TRACE: begin
        if (trace_seq_pass_done) state_next = SEQ_FLAGS;
      end
      SEQ_FLAGS, SEQ_SKIP: begin
        state_next = SEQ_DONE;
      end
      SEQ_DONE: begin
        if (early_drop_q || !step_req) state_next = SEQ_IDLE;
      end
      SEQ_CLEAR: begin
        if (clear_finished) state_next = SEQ_IDLE;
      end
      default: state_next = SEQ_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= SEQ_IDLE;
    else state_q <= state_next;
  end

  assign done_enter  = (state_q != SEQ_DONE) && (state_next == SEQ_DONE);
  assign flags_enter = (state_next == SEQ_FLAGS) || (state_next == SEQ_SKIP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_done_q      <= 1'b0;
      step_done_rise_q <= 1'b0;
    end else begin
      step_done_q      <= state_next == SEQ_DONE;
      step_done_rise_q <= done_enter;
    end
  end

  assign step_done = step_done_q;

  // ==========================================================================
  // Step number
  // ==========================================================================
  // N changes at the edge that raises step_done. A written value is in
  // place from the cycle after the access phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= '0;
    else if (done_enter) step_q <= step_q + STEP_W'(1);
    else if (regs_seq_step_wr) step_q <= regs_seq_step_wdata;
  end

  // ==========================================================================
  // Request sample
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_q     <= 1'b0;
      modulator_q <= '0;
    end else if (request_take) begin
      learn_q     <= regs_seq_learn && (regs_seq_modulator != '0);
      modulator_q <= regs_seq_modulator;
    end
  end

  // ==========================================================================
  // Unit starts and flag clears
  // ==========================================================================
  // A STEP write or a CLEAR clears both banks in the cycle after the pulse.
  // A step clears bank P mod 2 in its one FLAGS or SKIP cycle, ahead of
  // step_done.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_start_q <= 1'b0;
      trace_start_q <= 1'b0;
      clear_start_q <= 1'b0;
      flag_clear_q  <= '0;
    end else begin
      sweep_start_q <= (state_q == SEQ_DRAIN) && tap_seq_drained;
      trace_start_q <= (state_q == SEQ_SWEEP) && sweep_seq_done;
      clear_start_q <= clear_take;
      for (int unsigned b = 0; b < FLAG_BANKS; b++) begin
        flag_clear_q[b] <= regs_seq_step_wr || clear_take || (flags_enter && (step_q[0] != b[0]));
      end
    end
  end

  // ==========================================================================
  // CLEAR
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_cleared_q <= 1'b0;
      trace_cleared_q <= 1'b0;
    end else if (clear_take) begin
      sweep_cleared_q <= 1'b0;
      trace_cleared_q <= 1'b0;
    end else if (state_q == SEQ_CLEAR) begin
      if (sweep_seq_clear_done) sweep_cleared_q <= 1'b1;
      if (trace_seq_clear_done) trace_cleared_q <= 1'b1;
    end
  end

  assign clear_finished = (sweep_cleared_q || sweep_seq_clear_done)
                       && (trace_cleared_q || trace_seq_clear_done);

  // ==========================================================================
  // Step length
  // ==========================================================================
  // The count is 1 in the cycle after the request and stops when step_done
  // rises, so it holds c_done - c_taken while step_done is high.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= '0;
    end else if (request_take) begin
      cycles_q <= CYCLES_W'(1);
    end else if (seq_regs_stepping && !step_done_q && (cycles_q != '1)) begin
      cycles_q <= cycles_q + CYCLES_W'(1);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    unique case (state_q)
      SEQ_IDLE:  seq_regs_phase = PHASE_IDLE;
      SEQ_DRAIN: seq_regs_phase = PHASE_DRAIN;
      SEQ_SWEEP: seq_regs_phase = PHASE_SWEEP;
      SEQ_TRACE: seq_regs_phase = PHASE_TRACE;
      SEQ_FLAGS: seq_regs_phase = PHASE_TRACE;
      SEQ_SKIP:  seq_regs_phase = PHASE_DRAIN;
      SEQ_DONE:  seq_regs_phase = PHASE_DONE;
      SEQ_CLEAR: seq_regs_phase = PHASE_CLEAR;
      default:   seq_regs_phase = PHASE_IDLE;
    endcase
  end

  assign seq_regs_stepping          = (state_q != SEQ_IDLE) && (state_q != SEQ_CLEAR);
  assign seq_regs_clearing          = state_q == SEQ_CLEAR;
  assign seq_regs_step              = step_q;
  assign seq_regs_step_done         = step_done_rise_q;
  assign seq_regs_step_cycles_valid = step_done_rise_q;
  assign seq_regs_step_cycles       = cycles_q;
  assign seq_regs_step_protocol_err = protocol_err_q;

  assign seq_tap_step               = step_q;
  assign seq_tap_closed             = seq_regs_stepping && !step_done_q;
  assign seq_tap_read_bank          = !step_q[0];
  assign seq_tap_clear              = flag_clear_q;

  assign seq_sweep_start            = sweep_start_q;
  assign seq_sweep_learn            = learn_q;
  assign seq_sweep_modulator        = modulator_q;
  assign seq_sweep_clear_start      = clear_start_q;

  assign seq_trace_pass_start       = trace_start_q;
  assign seq_trace_clear_start      = clear_start_q;

endmodule
