// ============================================================================
// pb_plast_regs_chk.sv : assertions for pb_plast_regs
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_plast_regs_chk
  import pb_plast_pkg::*;
#(
    parameter  int unsigned APB_ADDR_W    = 20,
    localparam int unsigned EventCounters = 5,
    localparam int unsigned NumCounters   = EventCounters + NUM_ERRORS
) (
    input logic clk,
    input logic rst_n,

    // APB3 slave
    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    // Byte address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [          31:0] s_apb_pwdata,
    input logic [          31:0] s_apb_prdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr,

    // Sequencer
    input logic             regs_seq_enable,
    input logic             regs_seq_learn,
    input logic [MOD_W-1:0] regs_seq_modulator,
    input logic             regs_seq_clear,
    input logic             regs_seq_step_wr,
    input logic             regs_seq_hold,
    input logic             seq_regs_stepping,
    input logic             seq_regs_clearing,
    input logic             seq_regs_step_protocol_err,
    input logic             seq_regs_step_done,

    // Rule and window
    input pb_plast_rule_t   regs_rule,
    input pb_plast_window_t regs_window,

    // Event pulses
    input logic       tap_regs_pre_recorded,
    input logic       tap_regs_post_recorded,
    input logic [1:0] tap_regs_late,
    input logic [1:0] tap_regs_out_of_window,
    input logic       sweep_regs_update,
    input logic       wb_regs_busy,
    input logic       wb_regs_write_ok,
    input logic       wb_regs_read_err,
    input logic       wb_regs_write_err,
    input logic [1:0] wb_regs_stray,
    input logic [6:0] wb_regs_dropped,

    // Windows
    input logic                          regs_sweep_win_req,
    input logic                          regs_sweep_win_we,
    input logic          [PLASTIC_W-1:0] regs_sweep_win_index,
    input pb_plast_row_t                 regs_sweep_win_wdata,
    input logic                          sweep_regs_win_ack,
    input logic                          regs_trace_win_req,
    input logic                          regs_trace_win_we,
    input logic                          regs_trace_win_sel,
    input logic          [   AXON_W-1:0] regs_trace_win_index,
    input logic          [  TRACE_W-1:0] regs_trace_win_wdata,
    input logic                          trace_regs_win_ack,

    // Flags and counters, from inside the register file
    input logic [ NUM_ERRORS-1:0]       error_q,
    input logic [NumCounters-1:0][31:0] counter_q
);

  localparam int unsigned IncrementW = $bits(wb_regs_dropped);

  // Byte addresses of the map
  localparam int unsigned AddrCtrl = 'h004;
  localparam int unsigned AddrError = 'h00C;
  localparam int unsigned AddrStep = 'h010;
  localparam int unsigned AddrModulator = 'h018;
  localparam int unsigned AddrRuleFirst = 'h020;
  localparam int unsigned AddrRuleLast = 'h028;
  localparam int unsigned AddrPlasticBase = 'h030;
  localparam int unsigned AddrPlasticCount = 'h034;
  localparam int unsigned AddrSynAddr = 'h038;
  localparam int unsigned AddrCntFirst = 'h040;
  localparam int unsigned AddrCntLast = 'h050;
  localparam int unsigned AddrErrFirst = 'h060;
  localparam int unsigned AddrErrLast = 'h07C;
  localparam int unsigned AddrXFirst = 'h10000;
  localparam int unsigned AddrXLast = 'h13FFC;
  localparam int unsigned AddrYFirst = 'h18000;
  localparam int unsigned AddrYLast = 'h19FFC;
  localparam int unsigned AddrPtabFirst = 'h20000;
  localparam int unsigned AddrPtabLast = 'h3FFFC;

  localparam int unsigned BitClear = 2;
  localparam int unsigned BitCounterClear = 3;

  // The longest window access the owners may take, in wait states
  localparam int unsigned WindowWaitMax = 16;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Decode, written apart from the design
  // ==========================================================================
  logic [31:0] addr;
  logic        setup;
  logic        access;
  logic        done;
  logic        is_register;
  logic        is_rule_window;
  logic        is_config;
  logic        is_window;
  logic        is_row_write;
  logic        busy;
  logic        refused;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign done = access && s_apb_pready;
  assign addr = 32'({s_apb_paddr[APB_ADDR_W-1:2], 2'b00});

  assign is_rule_window = (addr >= AddrRuleFirst && addr <= AddrRuleLast)
      || (addr >= AddrPlasticBase && addr <= AddrSynAddr);
  assign is_config = is_rule_window || addr == AddrStep;
  assign is_register = addr <= AddrModulator || is_rule_window
      || (addr >= AddrCntFirst && addr <= AddrCntLast)
      || (addr >= AddrErrFirst && addr <= AddrErrLast);
  assign is_window = (addr >= AddrXFirst && addr <= AddrXLast)
      || (addr >= AddrYFirst && addr <= AddrYLast)
      || (addr >= AddrPtabFirst && addr <= AddrPtabLast);
  assign is_row_write = s_apb_pwrite && addr >= AddrPtabFirst && addr <= AddrPtabLast && !addr[2];

  assign busy = seq_regs_stepping || seq_regs_clearing;

  always_comb begin
    refused = !(is_register || is_window);
    if (is_window && busy) refused = 1'b1;
    if (s_apb_pwrite && is_config && busy) refused = 1'b1;
    if (s_apb_pwrite && is_rule_window && wb_regs_busy) refused = 1'b1;
    if (s_apb_pwrite && addr == AddrCtrl && s_apb_pwdata[BitClear] && busy) refused = 1'b1;
    if (s_apb_pwrite && addr == AddrPlasticCount && s_apb_pwdata > NUM_PLASTIC) begin
      refused = 1'b1;
    end
  end

  logic       setup_seen_q;
  logic       error_expected_q;
  logic       macro_q;
  logic       ctrl_write_q;
  logic       error_write_q;
  logic       step_write_q;
  logic       config_write_q;
  logic       modulator_write_q;
  logic [1:0] acks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q      <= 1'b0;
      error_expected_q  <= 1'b0;
      macro_q           <= 1'b0;
      ctrl_write_q      <= 1'b0;
      error_write_q     <= 1'b0;
      step_write_q      <= 1'b0;
      config_write_q    <= 1'b0;
      modulator_write_q <= 1'b0;
      acks_q            <= '0;
    end else begin
      if (setup) begin
        setup_seen_q      <= 1'b1;
        error_expected_q  <= refused;
        macro_q           <= is_window && !refused && !is_row_write;
        ctrl_write_q      <= s_apb_pwrite && addr == AddrCtrl;
        error_write_q     <= s_apb_pwrite && addr == AddrError;
        step_write_q      <= s_apb_pwrite && addr == AddrStep;
        config_write_q    <= s_apb_pwrite && is_rule_window;
        modulator_write_q <= s_apb_pwrite && addr == AddrModulator;
        acks_q            <= '0;
      end else begin
        if (done) setup_seen_q <= 1'b0;
        if ((sweep_regs_win_ack || trace_regs_win_ack) && acks_q != 2'd3) begin
          acks_q <= acks_q + 2'd1;
        end
      end
    end
  end

  // ==========================================================================
  // APB protocol
  // ==========================================================================
  // The master is not reset with the block and may finish an access that
  // began in reset. Its rules start only where rst_n is sampled high.
  a_setup_then_access :
  assert property (setup |=> access);

  a_access_held :
  assert property ($past(
      rst_n
  ) && access && !s_apb_pready |=> access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ));

  a_ready_only_in_access :
  assert property (s_apb_pready |-> access);

  a_ready_one_cycle :
  assert property (s_apb_pready |=> !s_apb_pready);

  a_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_apb_pready);

  a_not_ready_first_cycle :
  assert property (!$past(rst_n) |-> !s_apb_pready);

  a_no_x :
  assert property (!$isunknown(
      {s_apb_pready, s_apb_pslverr, regs_seq_hold, regs_seq_clear, regs_seq_step_wr}
  ));

  a_no_x_read :
  assert property (s_apb_pready |-> !$isunknown(s_apb_prdata));

  // ==========================================================================
  // Wait states and windows
  // ==========================================================================
  // A setup phase seen in reset is answered one cycle late, with PSLVERR
  a_register_no_wait :
  assert property (rst_n && setup && !(is_window && !refused && !is_row_write) |=> s_apb_pready);

  a_window_bounded_wait :
  assert property (rst_n && setup && is_window && !refused && !is_row_write |=> !s_apb_pready ##1
      (##[0:WindowWaitMax-1] s_apb_pready));

  a_one_macro_access :
  assert property (done && setup_seen_q |-> acks_q == (macro_q ? 2'd1 : 2'd0)
      && !regs_sweep_win_req && !regs_trace_win_req);

  a_one_owner :
  assert property (!(regs_sweep_win_req && regs_trace_win_req));

  a_req_in_access :
  assert property (regs_sweep_win_req || regs_trace_win_req |-> access && !s_apb_pready);

  a_sweep_req_held :
  assert property (regs_sweep_win_req && !sweep_regs_win_ack |=> regs_sweep_win_req && $stable(
      {regs_sweep_win_we, regs_sweep_win_index, regs_sweep_win_wdata}
  ));

  a_trace_req_held :
  assert property (regs_trace_win_req && !trace_regs_win_ack |=> regs_trace_win_req && $stable(
      {regs_trace_win_we, regs_trace_win_sel, regs_trace_win_index, regs_trace_win_wdata}
  ));

  a_sweep_req_drops :
  assert property (regs_sweep_win_req && sweep_regs_win_ack |=> !regs_sweep_win_req);

  a_trace_req_drops :
  assert property (regs_trace_win_req && trace_regs_win_ack |=> !regs_trace_win_req);

  a_no_window_while_busy :
  assert property (regs_sweep_win_req || regs_trace_win_req |-> !busy);

  // ==========================================================================
  // Request hold
  // ==========================================================================
  a_hold_expected :
  assert property (regs_seq_hold == (s_apb_psel && (is_window
      || (s_apb_pwrite && (addr == AddrCtrl || is_config)))));

  // ==========================================================================
  // Error answers
  // ==========================================================================
  a_error_expected :
  assert property (done && setup_seen_q |-> s_apb_pslverr == error_expected_q);

  a_error_reads_zero :
  assert property (done && s_apb_pslverr |-> s_apb_prdata == '0);

  a_unseen_access_error :
  assert property (done && !setup_seen_q |-> s_apb_pslverr && s_apb_prdata == '0);

  a_refused_no_pulse :
  assert property (done && s_apb_pslverr |-> !regs_seq_step_wr && !regs_seq_clear);

  a_refused_no_effect :
  assert property (done && s_apb_pslverr |=> $stable(
      {regs_seq_enable, regs_seq_learn, regs_seq_modulator, regs_rule, regs_window}
  ));

  // ==========================================================================
  // Writes
  // ==========================================================================
  a_step_wr_taken :
  assert property (regs_seq_step_wr == (done && setup_seen_q && step_write_q && !s_apb_pslverr));

  a_clear_taken :
  assert property (regs_seq_clear == (done && setup_seen_q && ctrl_write_q && !s_apb_pslverr
      && s_apb_pwdata[BitClear]));

  a_step_wr_when_idle :
  assert property (regs_seq_step_wr |-> !busy);

  a_clear_when_idle :
  assert property (regs_seq_clear |-> !busy);

  a_config_changes_on_write :
  assert property ($changed(
      {regs_rule, regs_window}
  ) |-> $past(
      done && setup_seen_q && config_write_q && !s_apb_pslverr
  ));

  a_control_changes_on_write :
  assert property ($changed(
      {regs_seq_enable, regs_seq_learn}
  ) |-> $past(
      done && setup_seen_q && ctrl_write_q && !s_apb_pslverr
  ));

  a_modulator_changes_on_write :
  assert property ($changed(
      regs_seq_modulator
  ) |-> $past(
      done && setup_seen_q && modulator_write_q && !s_apb_pslverr
  ));

  a_syn_addr_aligned :
  assert property (regs_window.syn_addr[1:0] == '0);

  a_count_in_range :
  assert property (32'(regs_window.count) <= NUM_PLASTIC);

  // ==========================================================================
  // Error flags
  // ==========================================================================
  logic [NumCounters-1:0][IncrementW-1:0] increment;
  logic [ NUM_ERRORS-1:0][IncrementW-1:0] error_increment;
  logic                                   counter_clear;
  logic [ NUM_ERRORS-1:0]                 error_clear;

  always_comb begin
    error_increment[ERR_LATE]          = IncrementW'(tap_regs_late);
    error_increment[ERR_OUT_OF_WINDOW] = IncrementW'(tap_regs_out_of_window);
    error_increment[ERR_STEP_PROTOCOL] = IncrementW'(seq_regs_step_protocol_err);
    error_increment[ERR_AXI_READ]      = IncrementW'(wb_regs_read_err);
    error_increment[ERR_AXI_WRITE]     = IncrementW'(wb_regs_write_err);
    error_increment[ERR_STRAY]         = IncrementW'(wb_regs_stray);
    error_increment[ERR_BUS_RESET]     = IncrementW'(wb_regs_dropped);
    error_increment[ERR_APB]           = IncrementW'(done && s_apb_pslverr);
    increment[0]                       = IncrementW'(tap_regs_pre_recorded);
    increment[1]                       = IncrementW'(tap_regs_post_recorded);
    increment[2]                       = IncrementW'(sweep_regs_update);
    increment[3]                       = IncrementW'(wb_regs_write_ok);
    increment[4]                       = IncrementW'(seq_regs_step_done);
    for (int e = 0; e < NUM_ERRORS; e++) begin
      increment[EventCounters+e] = error_increment[e];
    end
  end

  assign counter_clear = done && setup_seen_q && ctrl_write_q && !s_apb_pslverr
      && s_apb_pwdata[BitCounterClear];
  assign error_clear = (done && setup_seen_q && error_write_q && !s_apb_pslverr)
      ? s_apb_pwdata[NUM_ERRORS-1:0] : '0;

  for (genvar e = 0; e < NUM_ERRORS; e++) begin : g_error
    a_error_set :
    assert property (error_increment[e] != '0 |=> error_q[e]);

    a_error_sticky :
    assert property (error_q[e] && !error_clear[e] |=> error_q[e]);

    a_error_cause :
    assert property (!error_q[e] ##1 error_q[e] |-> $past(error_increment[e] != '0));
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // Between clears every counter moves by exactly the events of the cycle
  // before, modulo 2^32, so it never steps back.
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    a_counter_step :
    assert property (1'b1 |=> counter_q[c] == ($past(
        counter_clear
    ) ? 32'(0) : $past(
        counter_q[c]
    )) + 32'($past(
        increment[c]
    )));
  end

endmodule
// verilator lint_on SYNCASYNCNET
