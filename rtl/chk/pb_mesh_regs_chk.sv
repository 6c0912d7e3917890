// ============================================================================
// pb_mesh_regs_chk.sv : assertions for pb_mesh_regs
// ============================================================================

// Assertions sample rst_n through disable iff, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_mesh_regs_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned APB_ADDR_W = 17
) (
    input logic clk,
    input logic rst_n,

    // APB3 slave
    input logic                  s_apb_psel,
    input logic                  s_apb_penable,
    input logic                  s_apb_pwrite,
    input logic [APB_ADDR_W-1:0] s_apb_paddr,
    input logic [          31:0] s_apb_pwdata,
    input logic [          31:0] s_apb_prdata,
    input logic                  s_apb_pready,
    input logic                  s_apb_pslverr,

    // Control
    input logic regs_ctrl_run,
    input logic regs_ctrl_tile_en,
    input logic regs_ctrl_flush,
    input logic regs_barrier_step_write,
    input logic barrier_regs_busy,
    input logic router_regs_empty,
    input logic eject_regs_evt_waiting,

    // Table access
    input logic                    regs_inject_req,
    input logic                    regs_inject_we,
    input logic                    regs_inject_record,
    input logic [RECORD_IDX_W-1:0] regs_inject_addr,
    input logic                    inject_regs_gnt
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Word addresses of the map
  localparam int unsigned WordW = APB_ADDR_W - 2;
  localparam int unsigned WordCtrl = 'h00 >> 2;
  localparam int unsigned WordStep = 'h04 >> 2;
  localparam int unsigned WordStatus = 'h0C >> 2;
  localparam int unsigned WordConfig = 'h14 >> 2;
  localparam int unsigned WordCntFirst = 'h20 >> 2;
  localparam int unsigned WordCntLast = 'h4C >> 2;
  localparam int unsigned WordErrFirst = 'h60 >> 2;
  localparam int unsigned WordErrLast = WordErrFirst + NUM_ERRORS - 1;
  localparam int unsigned WordNeuronFirst = 'h08000 >> 2;
  localparam int unsigned WordNeuronLast = WordNeuronFirst + NUM_NEURONS - 1;
  localparam int unsigned WordRecordFirst = 'h10000 >> 2;
  localparam int unsigned PartAxon = 2;
  localparam int unsigned PartNone = 3;

  // ==========================================================================
  // Setup-phase expectations
  // ==========================================================================
  logic [WordW-1:0] word;
  logic             setup;
  logic             access;
  logic             done;
  logic             is_register;
  logic             is_neuron;
  logic             is_record;
  logic             is_table;
  logic             ctrl_refused;
  logic             step_refused;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign done = access && s_apb_pready;
  assign word = s_apb_paddr[APB_ADDR_W-1:2];

  assign is_register = 32'(word) <= WordConfig
      || (32'(word) >= WordCntFirst && 32'(word) <= WordCntLast)
      || (32'(word) >= WordErrFirst && 32'(word) <= WordErrLast);
  assign is_neuron = 32'(word) >= WordNeuronFirst && 32'(word) <= WordNeuronLast;
  assign is_record = 32'(word) >= WordRecordFirst && 32'(word[1:0]) != PartNone;
  assign is_table = is_neuron || (is_record && (!s_apb_pwrite || 32'(word[1:0]) == PartAxon));

  assign ctrl_refused = s_apb_pwrite && 32'(word) == WordCtrl
      && s_apb_pwdata[1] != regs_ctrl_tile_en && (regs_ctrl_run || barrier_regs_busy);
  assign step_refused = s_apb_pwrite && 32'(word) == WordStep
      && (regs_ctrl_run || barrier_regs_busy || !router_regs_empty);

  logic       setup_seen_q;
  logic       table_q;
  logic       error_q;
  logic       ctrl_refused_q;
  logic       step_refused_q;
  logic       step_write_q;
  logic       status_read_q;
  logic       empty_q;
  logic       waiting_q;
  logic [1:0] grants_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_seen_q   <= 1'b0;
      table_q        <= 1'b0;
      error_q        <= 1'b0;
      ctrl_refused_q <= 1'b0;
      step_refused_q <= 1'b0;
      step_write_q   <= 1'b0;
      status_read_q  <= 1'b0;
      empty_q        <= 1'b0;
      waiting_q      <= 1'b0;
      grants_q       <= '0;
    end else begin
      if (setup) begin
        setup_seen_q   <= 1'b1;
        table_q        <= is_table;
        error_q        <= !(is_register || is_neuron || is_record) || ctrl_refused || step_refused;
        ctrl_refused_q <= ctrl_refused;
        step_refused_q <= step_refused;
        step_write_q   <= s_apb_pwrite && 32'(word) == WordStep;
        status_read_q  <= !s_apb_pwrite && 32'(word) == WordStatus;
        empty_q        <= router_regs_empty;
        waiting_q      <= eject_regs_evt_waiting;
        grants_q       <= '0;
      end else begin
        if (done) setup_seen_q <= 1'b0;
        if (inject_regs_gnt && grants_q != 2'd3) grants_q <= grants_q + 2'd1;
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

  // PREADY comes from a flop that is set for one access phase at a time
  a_ready_one_cycle :
  assert property (s_apb_pready |=> !s_apb_pready);

  a_not_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_apb_pready);

  a_not_ready_first_cycle :
  assert property (!$past(rst_n) |-> !s_apb_pready);

  // ==========================================================================
  // Wait states
  // ==========================================================================
  a_register_no_wait :
  assert property (setup && !is_table |=> s_apb_pready);

  a_table_bounded_wait :
  assert property (setup && is_table |=> ##[0:3] s_apb_pready);

  a_one_macro_access :
  assert property (done && setup_seen_q |-> grants_q == (table_q ? 2'd1 : 2'd0)
      && !regs_inject_req);

  a_req_held :
  assert property (regs_inject_req && !inject_regs_gnt |=> regs_inject_req && $stable(
      {regs_inject_we, regs_inject_record, regs_inject_addr}
  ));

  // ==========================================================================
  // Error answers
  // ==========================================================================
  a_error_expected :
  assert property (done && setup_seen_q |-> s_apb_pslverr == error_q);

  a_error_reads_zero :
  assert property (done && s_apb_pslverr |-> s_apb_prdata == '0);

  a_unseen_access_error :
  assert property (done && !setup_seen_q |-> s_apb_pslverr && s_apb_prdata == '0);

  a_unseen_access_no_effect :
  assert property (done && !setup_seen_q |=> !regs_barrier_step_write && !regs_inject_req
      && $stable(
      {regs_ctrl_run, regs_ctrl_tile_en, regs_ctrl_flush}
  ));

  // ==========================================================================
  // Refusals
  // ==========================================================================
  a_ctrl_refused_no_effect :
  assert property (done && setup_seen_q && ctrl_refused_q |=> $stable(
      {regs_ctrl_run, regs_ctrl_tile_en, regs_ctrl_flush}
  ));

  // A register write lands one cycle after its setup, so RUN and BUSY are
  // taken from the setup cycle.
  a_tile_en_changes_when_idle :
  assert property ($past(
      rst_n, 2
  ) && $changed(
      regs_ctrl_tile_en
  ) |-> !$past(
      regs_ctrl_run
  ) && !$past(
      barrier_regs_busy, 2
  ));

  a_step_refused_no_pulse :
  assert property (done && setup_seen_q && step_refused_q |=> !regs_barrier_step_write);

  a_step_taken_pulse :
  assert property (done && setup_seen_q && step_write_q && !s_apb_pslverr |=>
      regs_barrier_step_write);

  // EMPTY is taken in the setup phase, like RUN and BUSY, and is the value a
  // STATUS read with the same setup phase returns
  a_step_pulse_when_idle :
  assert property ($past(
      rst_n, 2
  ) && regs_barrier_step_write |-> !$past(
      regs_ctrl_run
  ) && !$past(
      barrier_regs_busy, 2
  ) && $past(
      router_regs_empty, 2
  ));

  a_step_refused_not_empty :
  assert property (done && setup_seen_q && step_write_q && !empty_q |-> s_apb_pslverr);

  a_status_empty :
  assert property (done && setup_seen_q && status_read_q |-> s_apb_prdata[6] == empty_q);

  a_status_evt_waiting :
  assert property (done && setup_seen_q && status_read_q |-> s_apb_prdata[21] == waiting_q);

  a_step_pulse_single :
  assert property (regs_barrier_step_write |=> !regs_barrier_step_write);

endmodule
// verilator lint_on SYNCASYNCNET
