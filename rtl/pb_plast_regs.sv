// ============================================================================
// pb_plast_regs.sv : plasticity engine APB registers and table windows
// ============================================================================

module pb_plast_regs
  import pb_plast_pkg::*;
#(
    parameter int unsigned APB_ADDR_W = 20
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

    // Sequencer control
    output logic              regs_seq_enable,
    output logic              regs_seq_learn,
    output logic [ MOD_W-1:0] regs_seq_modulator,
    output logic              regs_seq_clear,
    output logic              regs_seq_step_wr,
    output logic [STEP_W-1:0] regs_seq_step_wdata,
    output logic              regs_seq_hold,

    // Rule and window
    output pb_plast_rule_t   regs_rule,
    output pb_plast_window_t regs_window,

    // Sequencer status
    input logic            [STEP_W-1:0] seq_regs_step,
    input logic                         seq_regs_stepping,
    input logic                         seq_regs_clearing,
    input pb_plast_phase_e              seq_regs_phase,
    input logic                         seq_regs_step_cycles_valid,
    input logic            [      31:0] seq_regs_step_cycles,
    input logic                         seq_regs_step_protocol_err,
    input logic                         seq_regs_step_done,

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

    // Plastic table window
    output logic                          regs_sweep_win_req,
    output logic                          regs_sweep_win_we,
    output logic          [PLASTIC_W-1:0] regs_sweep_win_index,
    output pb_plast_row_t                 regs_sweep_win_wdata,
    input  logic                          sweep_regs_win_ack,
    input  pb_plast_row_t                 sweep_regs_win_rdata,

    // Trace window
    output logic               regs_trace_win_req,
    output logic               regs_trace_win_we,
    output logic               regs_trace_win_sel,
    output logic [ AXON_W-1:0] regs_trace_win_index,
    output logic [TRACE_W-1:0] regs_trace_win_wdata,
    input  logic               trace_regs_win_ack,
    input  logic [TRACE_W-1:0] trace_regs_win_rdata
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned WordW = APB_ADDR_W - 2;

  if (APB_ADDR_W != 20) begin : g_addr_check
    $error("pb_plast_regs: the map needs APB_ADDR_W of 20");
  end

  localparam logic [WordW-1:0] RegId = WordW'('h000 >> 2);
  localparam logic [WordW-1:0] RegCtrl = WordW'('h004 >> 2);
  localparam logic [WordW-1:0] RegStatus = WordW'('h008 >> 2);
  localparam logic [WordW-1:0] RegError = WordW'('h00C >> 2);
  localparam logic [WordW-1:0] RegStep = WordW'('h010 >> 2);
  localparam logic [WordW-1:0] RegStepCycles = WordW'('h014 >> 2);
  localparam logic [WordW-1:0] RegModulator = WordW'('h018 >> 2);
  localparam logic [WordW-1:0] RegRuleTrace = WordW'('h020 >> 2);
  localparam logic [WordW-1:0] RegRuleElig = WordW'('h024 >> 2);
  localparam logic [WordW-1:0] RegRuleWeight = WordW'('h028 >> 2);
  localparam logic [WordW-1:0] RegPlasticBase = WordW'('h030 >> 2);
  localparam logic [WordW-1:0] RegPlasticCount = WordW'('h034 >> 2);
  localparam logic [WordW-1:0] RegSynAddr = WordW'('h038 >> 2);
  localparam logic [WordW-1:0] RegCntBase = WordW'('h040 >> 2);
  localparam logic [WordW-1:0] RegCntErrBase = WordW'('h060 >> 2);

  // X[a] at word 0x4000 + a, Y[n] at 0x6000 + n, PTAB[k] part p at
  // 0x8000 + 2k + p
  localparam int unsigned XTagW = WordW - AXON_W;
  localparam int unsigned YTagW = WordW - NEURON_W;
  localparam int unsigned PtabTagW = WordW - PLASTIC_W - 1;
  localparam logic [XTagW-1:0] XTag = XTagW'('h10000 >> (AXON_W + 2));
  localparam logic [YTagW-1:0] YTag = YTagW'('h18000 >> (NEURON_W + 2));
  localparam logic [PtabTagW-1:0] PtabTag = PtabTagW'('h20000 >> (PLASTIC_W + 3));

  localparam logic [31:0] BlockId = 32'h5050_0100;

  // SYN_ADDR holds a slot address, so its two low bits read as zero
  localparam int unsigned SlotAlignW = 2;

  // RULE_WEIGHT leaves reset with the widest clamp, -128 to 127
  localparam pb_plast_rule_t RuleReset = '{
      wmax: WEIGHT_W'(8'sh7F),
      wmin: WEIGHT_W'(8'sh80),
      default: '0
  };

  // Counter order follows the map, the error counters after CNT_STEPS
  localparam int unsigned CounterW = 32;
  localparam int unsigned NumEventCounters = 5;
  localparam int unsigned NumCounters = NumEventCounters + NUM_ERRORS;
  localparam int unsigned IncrementW = $bits(wb_regs_dropped);

  localparam int unsigned CntPre = 0;
  localparam int unsigned CntPost = 1;
  localparam int unsigned CntUpdates = 2;
  localparam int unsigned CntWrites = 3;
  localparam int unsigned CntSteps = 4;

  typedef enum logic {
    PART_ROW  = 1'b0,
    PART_ELIG = 1'b1
  } window_part_e;

  typedef struct packed {
    logic counter_clear;
    logic clear;
    logic learn;
    logic enable;
  } ctrl_t;

  typedef struct packed {
    pb_plast_phase_e phase;
    logic            wb_busy;
    logic            clearing;
    logic            stepping;
    logic            idle;
  } status_t;

  typedef struct packed {
    logic [TRACE_W-1:0]       yi;
    logic [TRACE_DECAY_W-1:0] dy;
    logic [TRACE_W-1:0]       xi;
    logic [TRACE_DECAY_W-1:0] dx;
  } rule_trace_t;

  typedef struct packed {
    logic [AMP_W-1:0]        am;
    logic [AMP_W-1:0]        ap;
    logic [3:0]              reserved;
    logic [ELIG_DECAY_W-1:0] de;
  } rule_elig_t;

  typedef struct packed {
    logic [7:0]                 reserved_high;
    logic signed [WEIGHT_W-1:0] wmax;
    logic signed [WEIGHT_W-1:0] wmin;
    logic [3:0]                 reserved_low;
    logic [SHIFT_W-1:0]         lr_shift;
  } rule_weight_t;

  typedef struct packed {
    logic [8:0]          reserved;
    logic [NEURON_W-1:0] neuron;
    logic [AXON_W-1:0]   axon;
  } ptab_row_t;

  typedef struct packed {
    logic [15:0]              reserved;
    logic signed [ELIG_W-1:0] elig;
  } ptab_elig_t;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                           live_q;
  logic                           apb_setup;
  logic                           apb_access;
  logic                           apb_unseen;
  logic                           apb_decode;
  logic                           apb_write;
  logic                           apb_refused;
  logic                           setup_write;
  logic                           setup_read;

  logic         [      WordW-1:0] addr_word;
  logic                           addr_x;
  logic                           addr_y;
  logic                           addr_ptab;
  window_part_e                   addr_part;
  logic                           addr_window;
  logic                           addr_rule_window;
  logic                           addr_config;
  logic                           addr_held;
  logic                           addr_counter;
  logic                           addr_register;
  logic         [NumCounters-1:0] addr_counter_hit;

  logic                           engine_busy;
  logic                           setup_refused;
  logic                           setup_error;
  logic                           window_start;
  ctrl_t                          apb_ctrl;
  logic         [           31:0] setup_rdata;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_access = s_apb_psel && s_apb_penable;

  // An access phase in the first cycle after reset has its setup phase in
  // reset. It is decoded like a setup of its own that answers PSLVERR and
  // zero, so it completes one cycle later with no effect.
  assign apb_unseen = apb_access && !live_q;
  assign apb_decode = apb_setup || apb_unseen;

  assign setup_write = apb_setup && s_apb_pwrite;
  assign setup_read = apb_setup && !s_apb_pwrite;

  assign addr_word = s_apb_paddr[APB_ADDR_W-1:2];
  assign addr_x = addr_word[WordW-1:AXON_W] == XTag;
  assign addr_y = addr_word[WordW-1:NEURON_W] == YTag;
  assign addr_ptab = addr_word[WordW-1:PLASTIC_W+1] == PtabTag;
  assign addr_part = window_part_e'(addr_word[0]);
  assign addr_window = addr_x || addr_y || addr_ptab;
  assign apb_ctrl = ctrl_t'(s_apb_pwdata[$bits(ctrl_t)-1:0]);

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      if (c < NumEventCounters) begin
        addr_counter_hit[c] = addr_word == RegCntBase + WordW'(c);
      end else begin
        addr_counter_hit[c] = addr_word == RegCntErrBase + WordW'(c - NumEventCounters);
      end
    end
  end

  assign addr_counter = addr_counter_hit != '0;

  always_comb begin
    addr_rule_window = 1'b0;
    addr_register    = addr_counter;
    case (addr_word)
      RegRuleTrace, RegRuleElig, RegRuleWeight, RegPlasticBase, RegPlasticCount, RegSynAddr: begin
        addr_rule_window = 1'b1;
        addr_register    = 1'b1;
      end
      RegId, RegCtrl, RegStatus, RegError, RegStep, RegStepCycles, RegModulator: begin
        addr_register = 1'b1;
      end
      default: ;
    endcase
  end

  assign addr_config = addr_rule_window || addr_word == RegStep;

  // A step request is not taken while an access that could be refused for a
  // running step is in its setup or access phase. The refusal below is then
  // decided in the setup phase and still holds when the write lands.
  assign addr_held = addr_window || (s_apb_pwrite && (addr_word == RegCtrl || addr_config));
  assign regs_seq_hold = s_apb_psel && addr_held;

  assign engine_busy = seq_regs_stepping || seq_regs_clearing;

  always_comb begin
    setup_refused = 1'b0;
    if (addr_window && engine_busy) setup_refused = 1'b1;
    if (s_apb_pwrite && addr_config && engine_busy) setup_refused = 1'b1;
    if (s_apb_pwrite && addr_rule_window && wb_regs_busy) setup_refused = 1'b1;
    if (s_apb_pwrite && addr_word == RegCtrl && apb_ctrl.clear && engine_busy) begin
      setup_refused = 1'b1;
    end
    if (s_apb_pwrite && addr_word == RegPlasticCount && s_apb_pwdata > 32'(NUM_PLASTIC)) begin
      setup_refused = 1'b1;
    end
  end

  assign setup_error = apb_unseen || !(addr_register || addr_window) || setup_refused;

  // A ROW write only fills the staging register, so it needs no macro
  assign window_start = apb_setup && addr_window && !setup_error
      && !(s_apb_pwrite && addr_ptab && addr_part == PART_ROW);

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  logic                         pready_q;
  logic                         pslverr_q;
  logic         [         31:0] prdata_q;
  logic                         ctrl_write_q;
  logic                         error_write_q;
  logic                         step_write_q;
  logic                         modulator_write_q;
  logic                         rule_trace_write_q;
  logic                         rule_elig_write_q;
  logic                         rule_weight_write_q;
  logic                         base_write_q;
  logic                         count_write_q;
  logic                         syn_addr_write_q;
  logic                         row_write_q;

  logic                         sweep_req_q;
  logic                         trace_req_q;
  logic                         window_we_q;
  logic                         window_sel_q;
  window_part_e                 window_part_q;
  logic         [PLASTIC_W-1:0] window_index_q;
  logic         [   ELIG_W-1:0] window_data_q;
  logic                         window_done;
  logic         [         31:0] window_rdata;
  ptab_row_t                    window_row;
  ptab_elig_t                   window_elig;

  // Only a clean setup phase reaches a register or a window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q              <= 1'b0;
      pslverr_q           <= 1'b0;
      ctrl_write_q        <= 1'b0;
      error_write_q       <= 1'b0;
      step_write_q        <= 1'b0;
      modulator_write_q   <= 1'b0;
      rule_trace_write_q  <= 1'b0;
      rule_elig_write_q   <= 1'b0;
      rule_weight_write_q <= 1'b0;
      base_write_q        <= 1'b0;
      count_write_q       <= 1'b0;
      syn_addr_write_q    <= 1'b0;
      row_write_q         <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (apb_decode) begin
        ctrl_write_q        <= setup_write && addr_word == RegCtrl;
        error_write_q       <= setup_write && addr_word == RegError;
        step_write_q        <= setup_write && addr_word == RegStep;
        modulator_write_q   <= setup_write && addr_word == RegModulator;
        rule_trace_write_q  <= setup_write && addr_word == RegRuleTrace;
        rule_elig_write_q   <= setup_write && addr_word == RegRuleElig;
        rule_weight_write_q <= setup_write && addr_word == RegRuleWeight;
        base_write_q        <= setup_write && addr_word == RegPlasticBase;
        count_write_q       <= setup_write && addr_word == RegPlasticCount;
        syn_addr_write_q    <= setup_write && addr_word == RegSynAddr;
        row_write_q         <= setup_write && addr_ptab && addr_part == PART_ROW;
        pslverr_q           <= setup_error;
      end
    end
  end

  // A window access holds PREADY low until its owner acknowledges
  assign window_done = (sweep_req_q && sweep_regs_win_ack) || (trace_req_q && trace_regs_win_ack);

  // PREADY is a flop, set for the access phase that follows a register setup
  // phase, an unseen access phase or a window acknowledge. It is high only in
  // an access phase because the master holds PSEL and PENABLE from every
  // setup phase until PREADY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= (apb_decode && !window_start) || window_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_req_q <= 1'b0;
      trace_req_q <= 1'b0;
    end else if (window_start) begin
      sweep_req_q <= addr_ptab;
      trace_req_q <= !addr_ptab;
    end else begin
      if (sweep_regs_win_ack) sweep_req_q <= 1'b0;
      if (trace_regs_win_ack) trace_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_we_q    <= 1'b0;
      window_sel_q   <= 1'b0;
      window_part_q  <= PART_ROW;
      window_index_q <= '0;
    end else if (window_start) begin
      window_we_q   <= s_apb_pwrite;
      window_sel_q  <= addr_y;
      window_part_q <= addr_part;
      if (addr_ptab) window_index_q <= addr_word[PLASTIC_W:1];
      else if (addr_y) window_index_q <= PLASTIC_W'(addr_word[NEURON_W-1:0]);
      else window_index_q <= PLASTIC_W'(addr_word[AXON_W-1:0]);
    end
  end

  // Write data is read only under a request, so it needs no reset
  always_ff @(posedge clk) begin
    if (window_start) window_data_q <= s_apb_pwdata[ELIG_W-1:0];
  end

  always_comb begin
    window_row        = '0;
    window_row.neuron = sweep_regs_win_rdata.neuron;
    window_row.axon   = sweep_regs_win_rdata.axon;
    window_elig       = '0;
    window_elig.elig  = sweep_regs_win_rdata.elig;
    window_rdata      = 32'(trace_regs_win_rdata);
    if (sweep_req_q) window_rdata = window_part_q == PART_ELIG ? window_elig : window_row;
  end

  // Register reads are decoded in the setup phase and window reads land with
  // the acknowledge, so PRDATA is always a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prdata_q <= '0;
    else if (apb_decode)
      prdata_q <= (setup_read && !addr_window && !setup_error) ? setup_rdata : '0;
    else if (window_done && !window_we_q) prdata_q <= window_rdata;
  end

  assign s_apb_pready  = pready_q;
  assign s_apb_prdata  = prdata_q;
  assign s_apb_pslverr = pslverr_q;
  assign apb_write     = apb_access && pready_q && !pslverr_q;
  assign apb_refused   = apb_access && pready_q && pslverr_q;

  // ==========================================================================
  // Control
  // ==========================================================================
  logic              enable_q;
  logic              learn_q;
  logic  [MOD_W-1:0] modulator_q;
  logic              counter_clear;
  ctrl_t             ctrl_view;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q    <= 1'b0;
      learn_q     <= 1'b0;
      modulator_q <= '0;
    end else begin
      if (apb_write && ctrl_write_q) begin
        enable_q <= apb_ctrl.enable;
        learn_q  <= apb_ctrl.learn;
      end
      if (apb_write && modulator_write_q) modulator_q <= s_apb_pwdata[MOD_W-1:0];
    end
  end

  // CLEAR, COUNTER_CLEAR and STEP act in the access phase of their write
  assign regs_seq_clear      = apb_write && ctrl_write_q && apb_ctrl.clear;
  assign counter_clear       = apb_write && ctrl_write_q && apb_ctrl.counter_clear;
  assign regs_seq_step_wr    = apb_write && step_write_q;
  assign regs_seq_step_wdata = s_apb_pwdata[STEP_W-1:0];

  assign regs_seq_enable     = enable_q;
  assign regs_seq_learn      = learn_q;
  assign regs_seq_modulator  = modulator_q;

  always_comb begin
    ctrl_view        = '0;
    ctrl_view.enable = enable_q;
    ctrl_view.learn  = learn_q;
  end

  // ==========================================================================
  // Rule and window
  // ==========================================================================
  pb_plast_rule_t                 rule_q;
  logic           [SYN_IDX_W-1:0] base_q;
  logic           [ PCOUNT_W-1:0] count_q;
  logic           [31:SlotAlignW] syn_addr_q;
  rule_trace_t                    apb_rule_trace;
  // Reserved bits of a written word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  rule_elig_t                     apb_rule_elig;
  rule_weight_t                   apb_rule_weight;
  /* verilator lint_on UNUSEDSIGNAL */

  assign apb_rule_trace  = rule_trace_t'(s_apb_pwdata);
  assign apb_rule_elig   = rule_elig_t'(s_apb_pwdata);
  assign apb_rule_weight = rule_weight_t'(s_apb_pwdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_q     <= RuleReset;
      base_q     <= '0;
      count_q    <= '0;
      syn_addr_q <= '0;
    end else begin
      if (apb_write && rule_trace_write_q) begin
        rule_q.dx <= apb_rule_trace.dx;
        rule_q.xi <= apb_rule_trace.xi;
        rule_q.dy <= apb_rule_trace.dy;
        rule_q.yi <= apb_rule_trace.yi;
      end
      if (apb_write && rule_elig_write_q) begin
        rule_q.de <= apb_rule_elig.de;
        rule_q.ap <= apb_rule_elig.ap;
        rule_q.am <= apb_rule_elig.am;
      end
      if (apb_write && rule_weight_write_q) begin
        rule_q.lr_shift <= apb_rule_weight.lr_shift;
        rule_q.wmin     <= apb_rule_weight.wmin;
        rule_q.wmax     <= apb_rule_weight.wmax;
      end
      if (apb_write && base_write_q) base_q <= s_apb_pwdata[SYN_IDX_W-1:0];
      if (apb_write && count_write_q) count_q <= s_apb_pwdata[PCOUNT_W-1:0];
      if (apb_write && syn_addr_write_q) syn_addr_q <= s_apb_pwdata[31:SlotAlignW];
    end
  end

  assign regs_rule            = rule_q;
  assign regs_window.syn_addr = {syn_addr_q, SlotAlignW'(0)};
  assign regs_window.count    = count_q;
  assign regs_window.base     = base_q;

  // ==========================================================================
  // Table windows
  // ==========================================================================
  // A ROW write fills the staging register whatever row it names. An ELIG
  // write commits the staged fields with its own eligibility in one macro
  // write.
  logic      [NEURON_W-1:0] staging_neuron_q;
  logic      [  AXON_W-1:0] staging_axon_q;
  /* verilator lint_off UNUSEDSIGNAL */
  ptab_row_t                apb_row;
  /* verilator lint_on UNUSEDSIGNAL */

  assign apb_row = ptab_row_t'(s_apb_pwdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_neuron_q <= '0;
      staging_axon_q   <= '0;
    end else if (apb_write && row_write_q) begin
      staging_neuron_q <= apb_row.neuron;
      staging_axon_q   <= apb_row.axon;
    end
  end

  assign regs_sweep_win_req          = sweep_req_q;
  assign regs_sweep_win_we           = window_we_q;
  assign regs_sweep_win_index        = window_index_q;
  assign regs_sweep_win_wdata.elig   = window_data_q;
  assign regs_sweep_win_wdata.neuron = staging_neuron_q;
  assign regs_sweep_win_wdata.axon   = staging_axon_q;

  assign regs_trace_win_req          = trace_req_q;
  assign regs_trace_win_we           = window_we_q;
  assign regs_trace_win_sel          = window_sel_q;
  assign regs_trace_win_index        = window_index_q[AXON_W-1:0];
  assign regs_trace_win_wdata        = window_data_q[TRACE_W-1:0];

  // ==========================================================================
  // Error flags
  // ==========================================================================
  logic [NUM_ERRORS-1:0] error_q;
  logic [NUM_ERRORS-1:0] error_set;
  logic [NUM_ERRORS-1:0] error_clear;
  logic [IncrementW-1:0] error_inc   [NUM_ERRORS];

  always_comb begin
    error_inc[ERR_LATE]          = IncrementW'(tap_regs_late);
    error_inc[ERR_OUT_OF_WINDOW] = IncrementW'(tap_regs_out_of_window);
    error_inc[ERR_STEP_PROTOCOL] = IncrementW'(seq_regs_step_protocol_err);
    error_inc[ERR_AXI_READ]      = IncrementW'(wb_regs_read_err);
    error_inc[ERR_AXI_WRITE]     = IncrementW'(wb_regs_write_err);
    error_inc[ERR_STRAY]         = IncrementW'(wb_regs_stray);
    error_inc[ERR_BUS_RESET]     = IncrementW'(wb_regs_dropped);
    error_inc[ERR_APB]           = IncrementW'(apb_refused);
    for (int e = 0; e < NUM_ERRORS; e++) begin
      error_set[e] = error_inc[e] != '0;
    end
  end

  assign error_clear = (apb_write && error_write_q) ? s_apb_pwdata[NUM_ERRORS-1:0] : '0;

  // A flag raised in the cycle of its clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ERRORS; e++) begin
        if (error_set[e] || error_clear[e]) error_q[e] <= error_set[e];
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [NumCounters-1:0][CounterW-1:0] counter_q;
  logic [ IncrementW-1:0]               counter_inc  [NumCounters];
  logic [NumCounters-1:0]               counter_load;

  always_comb begin
    counter_inc[CntPre]     = IncrementW'(tap_regs_pre_recorded);
    counter_inc[CntPost]    = IncrementW'(tap_regs_post_recorded);
    counter_inc[CntUpdates] = IncrementW'(sweep_regs_update);
    counter_inc[CntWrites]  = IncrementW'(wb_regs_write_ok);
    counter_inc[CntSteps]   = IncrementW'(seq_regs_step_done);
    for (int e = 0; e < NUM_ERRORS; e++) begin
      counter_inc[NumEventCounters+e] = error_inc[e];
    end
    for (int c = 0; c < NumCounters; c++) begin
      counter_load[c] = counter_clear || counter_inc[c] != '0;
    end
  end

  // Events in the cycle of a clearing write are counted from zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (counter_load[c]) begin
          counter_q[c] <= counter_clear ? CounterW'(counter_inc[c])
                                        : counter_q[c] + CounterW'(counter_inc[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Last step length
  // ==========================================================================
  logic [31:0] step_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_cycles_q <= '0;
    else if (seq_regs_step_cycles_valid) step_cycles_q <= seq_regs_step_cycles;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  status_t                     status;
  rule_trace_t                 rule_trace_view;
  rule_elig_t                  rule_elig_view;
  rule_weight_t                rule_weight_view;
  logic         [CounterW-1:0] counter_rdata;

  always_comb begin
    status.phase    = seq_regs_phase;
    status.wb_busy  = wb_regs_busy;
    status.clearing = seq_regs_clearing;
    status.stepping = seq_regs_stepping;
    status.idle     = !seq_regs_stepping && !seq_regs_clearing && !wb_regs_busy;
  end

  always_comb begin
    rule_trace_view           = '0;
    rule_trace_view.dx        = rule_q.dx;
    rule_trace_view.xi        = rule_q.xi;
    rule_trace_view.dy        = rule_q.dy;
    rule_trace_view.yi        = rule_q.yi;
    rule_elig_view            = '0;
    rule_elig_view.de         = rule_q.de;
    rule_elig_view.ap         = rule_q.ap;
    rule_elig_view.am         = rule_q.am;
    rule_weight_view          = '0;
    rule_weight_view.lr_shift = rule_q.lr_shift;
    rule_weight_view.wmin     = rule_q.wmin;
    rule_weight_view.wmax     = rule_q.wmax;
  end

  // The counters meet in an AND-OR on the one-hot decode
  always_comb begin
    counter_rdata = '0;
    for (int c = 0; c < NumCounters; c++) begin
      counter_rdata = counter_rdata | (counter_q[c] & {CounterW{addr_counter_hit[c]}});
    end
  end

  always_comb begin
    case (addr_word)
      RegId:           setup_rdata = BlockId;
      RegCtrl:         setup_rdata = 32'(ctrl_view);
      RegStatus:       setup_rdata = 32'(status);
      RegError:        setup_rdata = 32'(error_q);
      RegStep:         setup_rdata = 32'(seq_regs_step);
      RegStepCycles:   setup_rdata = step_cycles_q;
      RegModulator:    setup_rdata = 32'(modulator_q);
      RegRuleTrace:    setup_rdata = rule_trace_view;
      RegRuleElig:     setup_rdata = rule_elig_view;
      RegRuleWeight:   setup_rdata = rule_weight_view;
      RegPlasticBase:  setup_rdata = 32'(base_q);
      RegPlasticCount: setup_rdata = 32'(count_q);
      RegSynAddr:      setup_rdata = regs_window.syn_addr;
      default:         setup_rdata = counter_rdata;
    endcase
  end

endmodule
