// ============================================================================
// pb_ring_bank_chk.sv : ring bank checker with a shadow ring
// ============================================================================

// disable iff samples rst_n on the clock, which is not a synchronous reset
// verilator lint_off SYNCASYNCNET
module pb_ring_bank_chk
  import pb_pkg::*;
#(
    parameter int unsigned RAM_ADDR_W = 7
) (
    input logic clk,
    input logic rst_n,

    // Ports of the bank
    input logic        [RING_LANES-1:0] router_bank_valid,
    input pb_contrib_t [RING_LANES-1:0] router_bank_head,
    input logic        [  RETIRE_W-1:0] bank_router_pop,

    input logic [  SLOT_W-1:0] seq_bank_step,
    input logic                seq_bank_phase_start,
    input logic                seq_bank_step_inc,
    input logic                seq_bank_sweep_start,
    input logic                bank_seq_sweep_busy,
    input logic [RETIRE_W-1:0] bank_seq_retire     [2],

    input logic                   bank_lane_charge_valid,
    input logic [RING_DATA_W-1:0] bank_lane_charge,

    input logic                          tport_ring_req,
    input logic [SLOT_W+RING_WORD_W-1:0] tport_ring_addr,
    input logic                          ring_tport_gnt,
    input logic                          ring_tport_rvalid,
    input logic [       RING_DATA_W-1:0] ring_tport_rdata,

    // Internals
    input logic                    sweep_block,
    input logic                    issue_valid_s0,
    input logic [RING_MACRO_W-1:0] issue_macro_s0,
    input logic                    issue_clear_s0,
    input logic                    ram_re        [RING_MACROS],
    input logic [  RAM_ADDR_W-1:0] ram_raddr     [RING_MACROS],
    input logic                    ram_we        [RING_MACROS],
    input logic [  RAM_ADDR_W-1:0] ram_waddr     [RING_MACROS],
    input logic [ RING_DATA_W-1:0] ram_wdata     [RING_MACROS]
);

  // ==========================================================================
  // Constants and helpers
  // ==========================================================================
  localparam int unsigned LaneW = $clog2(RING_LANES);
  localparam int unsigned PointerW = RING_WORD_W + 1;
  localparam int unsigned ClearSpacing = RING_LANES;
  localparam int unsigned CadenceW = $clog2(ClearSpacing);
  localparam int unsigned WriteLatency = 4;
  localparam int unsigned ChargeLatency = 3;
  localparam int unsigned GrantLimit = 8;

  function automatic logic signed [CHARGE_W-1:0] add_weight(
      input logic signed [CHARGE_W-1:0] charge, input logic signed [WEIGHT_W-1:0] weight);
    return sat_charge((CHARGE_W + 2)'(charge) + (CHARGE_W + 2)'(weight));
  endfunction

  // ==========================================================================
  // Clear walk as the sequencer pulses define it
  // ==========================================================================
  logic                   walk_q;
  logic [   CadenceW-1:0] cadence_q;
  logic [   PointerW-1:0] pointer_q;
  logic                   clear_now;
  logic [     SLOT_W-1:0] clear_slot;
  logic [RING_WORD_W-1:0] clear_word;

  assign clear_now  = walk_q && (cadence_q == '0);
  assign clear_slot = seq_bank_step;
  assign clear_word = pointer_q[RING_WORD_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q    <= 1'b0;
      cadence_q <= '0;
      pointer_q <= '0;
    end else begin
      if (seq_bank_phase_start) walk_q <= 1'b1;
      else if (clear_now && (pointer_q == PointerW'(RING_WORDS - 1))) walk_q <= 1'b0;

      if (seq_bank_phase_start) cadence_q <= '0;
      else if (walk_q) cadence_q <= cadence_q + 1'b1;

      if (seq_bank_phase_start || seq_bank_step_inc) pointer_q <= '0;
      else if (clear_now) pointer_q <= pointer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Shadow ring
  // ==========================================================================
  // Updated when the bank pops, clears and sweeps, one saturating addition
  // per contribution, and compared with every macro write and every output.
  logic [RING_DATA_W-1:0] shadow_q[RING_MACROS][RING_WORDS];
  logic busy_q;

  // Accumulate group popped in this cycle
  logic [LOCAL_W-1:0] pop_local;
  logic [RING_WORD_W-1:0] pop_word;
  logic [LaneW-1:0] pop_lane;
  logic [PointerW-1:0] pop_pointer;
  logic [RING_MACRO_W-1:0] pop_macro;
  logic [RING_DATA_W-1:0] pop_result;

  assign pop_local = router_bank_head[0].neuron[NEURON_W-1:BANK_W];
  assign pop_word = pop_local[LOCAL_W-1:LaneW];
  assign pop_lane = pop_local[LaneW-1:0];
  assign pop_pointer = seq_bank_step_inc ? '0 : pointer_q;
  assign pop_macro = (router_bank_head[0].delay16 && (router_bank_head[0].epoch == seq_bank_step[0])
                      && ({1'b0, pop_word} >= pop_pointer))
      ? RING_STAGE_MACRO : RING_MACRO_W'(router_bank_head[0].slot);

  always_comb begin
    logic signed [CHARGE_W-1:0] charge;
    pop_result = shadow_q[pop_macro][pop_word];
    charge = pop_result[pop_lane*CHARGE_W+:CHARGE_W];
    for (int j = 0; j < RING_LANES; j++) begin
      if (j < int'(bank_router_pop)) charge = add_weight(charge, router_bank_head[j].weight);
    end
    pop_result[pop_lane*CHARGE_W+:CHARGE_W] = charge;
  end

  // Ring read issued in this cycle, from the bank's own request register
  logic                          read_held;
  logic                          read_issue;
  logic [SLOT_W+RING_WORD_W-1:0] read_addr;
  logic [            SLOT_W-1:0] read_slot;
  logic [       RING_WORD_W-1:0] read_word;

  assign read_held  = pb_ring_bank.read_valid;
  assign read_issue = pb_ring_bank.read_issue;
  assign read_addr  = pb_ring_bank.read_addr;
  assign read_slot  = read_addr[SLOT_W+RING_WORD_W-1:RING_WORD_W];
  assign read_word  = read_addr[RING_WORD_W-1:0];

  always_ff @(posedge clk) begin
    if (bank_seq_sweep_busy && !busy_q) begin
      for (int m = 0; m < RING_MACROS; m++) begin
        for (int w = 0; w < RING_WORDS; w++) shadow_q[m][w] <= '0;
      end
    end else begin
      if (clear_now) begin
        shadow_q[RING_MACRO_W'(clear_slot)][clear_word] <= shadow_q[RING_STAGE_MACRO][clear_word];
        shadow_q[RING_STAGE_MACRO][clear_word]          <= '0;
      end
      if (bank_router_pop != '0) shadow_q[pop_macro][pop_word] <= pop_result;
    end
  end

  // ==========================================================================
  // Expected outputs, by cycles since issue
  // ==========================================================================
  logic                    acc_valid_q [WriteLatency];
  logic [RING_MACRO_W-1:0] acc_macro_q [WriteLatency];
  logic [ RING_WORD_W-1:0] acc_word_q  [WriteLatency];
  logic [ RING_DATA_W-1:0] acc_data_q  [WriteLatency];
  logic                    acc_epoch_q [WriteLatency];
  logic [    RETIRE_W-1:0] acc_count_q [WriteLatency];

  logic                    clr_valid_q [WriteLatency];
  logic [      SLOT_W-1:0] clr_slot_q  [WriteLatency];
  logic [ RING_WORD_W-1:0] clr_word_q  [WriteLatency];
  logic [ RING_DATA_W-1:0] clr_data_q  [WriteLatency];
  logic [ RING_DATA_W-1:0] lane_data_q [WriteLatency];

  logic                    read_valid_q[WriteLatency];
  logic [ RING_DATA_W-1:0] read_data_q [WriteLatency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      for (int k = 0; k < WriteLatency; k++) begin
        acc_valid_q[k]  <= 1'b0;
        clr_valid_q[k]  <= 1'b0;
        read_valid_q[k] <= 1'b0;
      end
    end else begin
      busy_q          <= bank_seq_sweep_busy;
      acc_valid_q[0]  <= bank_router_pop != '0;
      clr_valid_q[0]  <= clear_now;
      read_valid_q[0] <= read_issue;
      for (int k = 1; k < WriteLatency; k++) begin
        acc_valid_q[k]  <= acc_valid_q[k-1];
        clr_valid_q[k]  <= clr_valid_q[k-1];
        read_valid_q[k] <= read_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    acc_macro_q[0] <= pop_macro;
    acc_word_q[0]  <= pop_word;
    acc_data_q[0]  <= pop_result;
    acc_epoch_q[0] <= router_bank_head[0].epoch;
    acc_count_q[0] <= bank_router_pop;
    clr_slot_q[0]  <= clear_slot;
    clr_word_q[0]  <= clear_word;
    clr_data_q[0]  <= shadow_q[RING_STAGE_MACRO][clear_word];
    lane_data_q[0] <= shadow_q[RING_MACRO_W'(clear_slot)][clear_word];
    read_data_q[0] <= shadow_q[RING_MACRO_W'(read_slot)][read_word];
    for (int k = 1; k < WriteLatency; k++) begin
      acc_macro_q[k] <= acc_macro_q[k-1];
      acc_word_q[k]  <= acc_word_q[k-1];
      acc_data_q[k]  <= acc_data_q[k-1];
      acc_epoch_q[k] <= acc_epoch_q[k-1];
      acc_count_q[k] <= acc_count_q[k-1];
      clr_slot_q[k]  <= clr_slot_q[k-1];
      clr_word_q[k]  <= clr_word_q[k-1];
      clr_data_q[k]  <= clr_data_q[k-1];
      lane_data_q[k] <= lane_data_q[k-1];
      read_data_q[k] <= read_data_q[k-1];
    end
  end

  localparam int unsigned Due = WriteLatency - 1;
  localparam int unsigned LaneDue = ChargeLatency - 1;

  // ==========================================================================
  // Router head
  // ==========================================================================
  a_head_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((router_bank_valid + 1'b1) & router_bank_valid) == '0);

  a_pop_within_valid :
  assert property (@(posedge clk) disable iff (!rst_n) int'(bank_router_pop) <= $countones(
      router_bank_valid
  ));

  // Combining key: local neuron, slot, epoch and delay16
  localparam int unsigned KeyW = LOCAL_W + SLOT_W + 2;

  logic [KeyW-1:0] head_key[RING_LANES];

  for (genvar j = 0; j < RING_LANES; j++) begin : g_key
    assign head_key[j] = {
      router_bank_head[j].neuron[NEURON_W-1:BANK_W],
      router_bank_head[j].slot,
      router_bank_head[j].epoch,
      router_bank_head[j].delay16
    };
  end

  for (genvar j = 1; j < RING_LANES; j++) begin : g_group
    a_pop_same_key :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(bank_router_pop) > j |-> head_key[j] == head_key[0]);

    a_pop_whole_group :
    assert property (@(posedge clk) disable iff (!rst_n)
      (int'(bank_router_pop) == j) && router_bank_valid[j] |-> head_key[j] != head_key[0]);
  end

  a_retire_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_seq_retire[0] == ((acc_valid_q[Due] && !acc_epoch_q[Due]) ? acc_count_q[Due] : '0)
    && bank_seq_retire[1] == ((acc_valid_q[Due] && acc_epoch_q[Due]) ? acc_count_q[Due] : '0));

  // ==========================================================================
  // Clear walk
  // ==========================================================================
  a_clear_cadence :
  assert property (@(posedge clk) disable iff (!rst_n) issue_clear_s0 == clear_now);

  a_clear_macro_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_clear_s0 && issue_valid_s0
    |-> (issue_macro_s0 != RING_MACRO_W'(seq_bank_step)) && (issue_macro_s0 != RING_STAGE_MACRO));

  // The slot word of a Clear has no write in flight when the Clear reads it
  for (genvar k = 0; k < Due; k++) begin : g_clear_slot
    a_clear_slot_settled :
    assert property (@(posedge clk) disable iff (!rst_n)
      clear_now && acc_valid_q[k]
      |-> (acc_macro_q[k] != RING_MACRO_W'(clear_slot)) || (acc_word_q[k] != clear_word));
  end

  a_lane_charge_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid == clr_valid_q[LaneDue]);

  a_lane_charge_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_lane_charge_valid |-> bank_lane_charge == lane_data_q[LaneDue]);

  // ==========================================================================
  // Sequencer rules
  // ==========================================================================
  a_phase_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_bank_phase_start |-> !walk_q && (pointer_q == '0) && !sweep_block);

  // The step increments only after the last Clear of the phase has written
  a_step_inc_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_bank_step_inc |-> !walk_q && !clr_valid_q[0] && !clr_valid_q[1] && !clr_valid_q[2]
                           && !clr_valid_q[3]);

  a_sweep_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_bank_sweep_start |-> !walk_q && !acc_valid_q[0] && !acc_valid_q[1] && !acc_valid_q[2]
                              && !acc_valid_q[3] && !clr_valid_q[0] && !clr_valid_q[1]
                              && !clr_valid_q[2] && !clr_valid_q[3]);

  // ==========================================================================
  // Sweep
  // ==========================================================================
  logic after_reset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset_q <= 1'b1;
    else after_reset_q <= 1'b0;
  end

  // rst_n in the antecedent keeps the edge of the release itself out
  a_sweep_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    after_reset_q && rst_n |=> bank_seq_sweep_busy);

  a_sweep_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) seq_bank_sweep_start |=> bank_seq_sweep_busy);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      bank_seq_sweep_busy
  ) |-> bank_seq_sweep_busy [* RING_WORDS] ##1 !bank_seq_sweep_busy);

  a_sweep_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_block |-> (bank_router_pop == '0) && !read_issue && !clear_now);

  a_busy_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) bank_seq_sweep_busy |-> sweep_block);

  logic [RAM_ADDR_W-1:0] sweep_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_word_q <= '0;
    else if (bank_seq_sweep_busy) sweep_word_q <= sweep_word_q + 1'b1;
    else sweep_word_q <= '0;
  end

  // ==========================================================================
  // Ring reads
  // ==========================================================================
  // The port grant takes the request into the register, and the read then
  // waits there for its issue cycle.
  logic [$clog2(GrantLimit)-1:0] read_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_wait_q <= '0;
    else if (!read_held || read_issue || sweep_block) read_wait_q <= '0;
    else read_wait_q <= read_wait_q + 1'b1;
  end

  a_grant_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) ring_tport_gnt |-> tport_ring_req);

  a_issue_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> read_held);

  a_issue_within_eight :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_held && !sweep_block && (read_wait_q == '1) |-> read_issue);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_ring_req && !ring_tport_gnt |=> tport_ring_req && $stable(
      tport_ring_addr
  ));

  // A request that found the register full is taken once it has room
  a_grant_when_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    tport_ring_req && !ring_tport_gnt |-> pb_ring_bank.u_read_skid.spare_valid_q);

  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ring_tport_rvalid == read_valid_q[Due]);

  a_read_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_tport_rvalid |-> ring_tport_rdata == read_data_q[Due]);

  // ==========================================================================
  // Macro ports
  // ==========================================================================
  for (genvar m = 0; m < RING_MACROS; m++) begin : g_ram
    localparam logic [RING_MACRO_W-1:0] Macro = RING_MACRO_W'(m);
    localparam bit IsStage = Macro == RING_STAGE_MACRO;

    logic                   acc_hit;
    logic                   clear_hit;
    logic                   expect_we;
    logic [ RAM_ADDR_W-1:0] expect_waddr;
    logic [RING_DATA_W-1:0] expect_wdata;

    assign acc_hit   = acc_valid_q[Due] && (acc_macro_q[Due] == Macro);
    assign clear_hit = clr_valid_q[Due] && (IsStage || (RING_MACRO_W'(clr_slot_q[Due]) == Macro));

    always_comb begin
      expect_we    = bank_seq_sweep_busy || acc_hit || clear_hit;
      expect_waddr = RAM_ADDR_W'(clr_word_q[Due]);
      expect_wdata = IsStage ? '0 : clr_data_q[Due];
      if (bank_seq_sweep_busy) begin
        expect_waddr = sweep_word_q;
        expect_wdata = '0;
      end else if (acc_hit) begin
        expect_waddr = RAM_ADDR_W'(acc_word_q[Due]);
        expect_wdata = acc_data_q[Due];
      end
    end

    a_write_expected :
    assert property (@(posedge clk) disable iff (!rst_n) ram_we[m] == expect_we);

    a_write_data :
    assert property (@(posedge clk) disable iff (!rst_n)
      ram_we[m] |-> (ram_waddr[m] == expect_waddr) && (ram_wdata[m] == expect_wdata));

    a_no_write_pair :
    assert property (@(posedge clk) disable iff (!rst_n) !(acc_hit && clear_hit));

    a_no_read_write_collision :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(ram_re[m] && ram_we[m] && (ram_raddr[m] == ram_waddr[m])));
  end

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The accumulate proof's bank properties, as run in simulation. The ghost
  // location is the neuron and slot of the first pop after reset, when every
  // charge is still zero. One popped contribution at a time is tracked from
  // its pop to its landing in the slot.
  logic [       LaneW-1:0]               op_lane_q   [WriteLatency];
  logic [  RING_LANES-1:0][WEIGHT_W-1:0] op_weight_q [WriteLatency];
  logic [RING_MACRO_W-1:0]               read_macro_q[WriteLatency];
  logic [ RING_WORD_W-1:0]               read_word_q [WriteLatency];
  logic                                  read_swept_q[WriteLatency];

  always_ff @(posedge clk) begin
    op_lane_q[0]    <= pop_lane;
    read_macro_q[0] <= RING_MACRO_W'(read_slot);
    read_word_q[0]  <= read_word;
    read_swept_q[0] <= 1'b0;
    for (int j = 0; j < RING_LANES; j++) begin
      op_weight_q[0][j] <= j < int'(bank_router_pop) ? router_bank_head[j].weight : '0;
    end
    for (int k = 1; k < WriteLatency; k++) begin
      op_lane_q[k]    <= op_lane_q[k-1];
      op_weight_q[k]  <= op_weight_q[k-1];
      read_macro_q[k] <= read_macro_q[k-1];
      read_word_q[k]  <= read_word_q[k-1];
      read_swept_q[k] <= read_swept_q[k-1] || bank_seq_sweep_busy;
    end
  end

  // Ghost location and charges
  logic                           ghost_valid_q;
  logic        [ RING_WORD_W-1:0] ghost_word_q;
  logic        [       LaneW-1:0] ghost_lane_q;
  logic        [RING_MACRO_W-1:0] ghost_macro_q;
  logic signed [    CHARGE_W-1:0] ghost_slot_q;
  logic signed [    CHARGE_W-1:0] ghost_stage_q;
  logic signed [    CHARGE_W-1:0] ghost_slot_next;
  logic signed [    CHARGE_W-1:0] ghost_stage_next;
  logic signed [    CHARGE_W-1:0] ghost_chain;
  logic                           ghost_op;

  assign ghost_op = acc_valid_q[Due] && acc_word_q[Due] == ghost_word_q
                 && op_lane_q[Due] == ghost_lane_q;

  always_comb begin
    ghost_chain = acc_macro_q[Due] == RING_STAGE_MACRO ? ghost_stage_q : ghost_slot_q;
    for (int j = 0; j < RING_LANES; j++) ghost_chain = add_weight(ghost_chain, op_weight_q[Due][j]);
  end

  always_comb begin
    ghost_slot_next  = ghost_slot_q;
    ghost_stage_next = ghost_stage_q;
    if (clr_valid_q[Due] && clr_word_q[Due] == ghost_word_q) begin
      ghost_stage_next = '0;
      if (RING_MACRO_W'(clr_slot_q[Due]) == ghost_macro_q) ghost_slot_next = ghost_stage_q;
    end
    if (ghost_op && acc_macro_q[Due] == ghost_macro_q) ghost_slot_next = ghost_chain;
    if (ghost_op && acc_macro_q[Due] == RING_STAGE_MACRO) ghost_stage_next = ghost_chain;
    if (bank_seq_sweep_busy && sweep_word_q == RAM_ADDR_W'(ghost_word_q)) begin
      ghost_slot_next  = '0;
      ghost_stage_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ghost_valid_q <= 1'b0;
      ghost_slot_q  <= '0;
      ghost_stage_q <= '0;
    end else if (!ghost_valid_q) begin
      if (bank_router_pop != '0) begin
        ghost_valid_q <= 1'b1;
        ghost_word_q  <= pop_word;
        ghost_lane_q  <= pop_lane;
        ghost_macro_q <= RING_MACRO_W'(router_bank_head[0].slot);
      end
    end else begin
      ghost_slot_q  <= ghost_slot_next;
      ghost_stage_q <= ghost_stage_next;
    end
  end

  // Sums: every write of the ghost word, the Clear and the ring read
  logic [RING_DATA_W-1:0] ghost_slot_wdata;
  logic [RING_DATA_W-1:0] ghost_stage_wdata;

  assign ghost_slot_wdata  = ram_wdata[ghost_macro_q];
  assign ghost_stage_wdata = ram_wdata[RING_STAGE_MACRO];

  a_ghost_slot_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_q && ram_we[ghost_macro_q] && ram_waddr[ghost_macro_q] == RAM_ADDR_W'(ghost_word_q)
    |-> ghost_slot_wdata[ghost_lane_q*CHARGE_W+:CHARGE_W] == ghost_slot_next);

  a_ghost_stage_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_q && ram_we[RING_STAGE_MACRO]
    && ram_waddr[RING_STAGE_MACRO] == RAM_ADDR_W'(ghost_word_q)
    |-> ghost_stage_wdata[ghost_lane_q*CHARGE_W+:CHARGE_W] == ghost_stage_next);

  a_clear_hands_ghost :
  assert property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_q && clr_valid_q[LaneDue] && clr_word_q[LaneDue] == ghost_word_q
    && RING_MACRO_W'(clr_slot_q[LaneDue]) == ghost_macro_q
    |-> bank_lane_charge[ghost_lane_q*CHARGE_W+:CHARGE_W] == ghost_slot_q);

  a_read_returns_ghost :
  assert property (@(posedge clk) disable iff (!rst_n)
    ghost_valid_q && read_valid_q[Due] && !read_swept_q[Due] && read_macro_q[Due] == ghost_macro_q
    && read_word_q[Due] == ghost_word_q
    |-> ring_tport_rdata[ghost_lane_q*CHARGE_W+:CHARGE_W] == ghost_slot_q);

  // A step change without the increment is a taken STEP write. The ring is
  // not changed, and charge held aside moves with N to the new slot N mod 16.
  // A write that keeps the slot is not seen here and needs no move.
  logic [SLOT_W-1:0] step_last_q;
  logic              step_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_last_q <= '0;
    else step_last_q <= seq_bank_step;
  end

  assign step_written = !seq_bank_step_inc && (seq_bank_step != step_last_q);

  // Tracked contribution: member 0 of a pop while none is followed
  typedef enum logic [1:0] {
    TRACK_IDLE,
    TRACK_PIPE,
    TRACK_HELD
  } track_state_e;

  track_state_e                    track_state_q;
  logic         [      SLOT_W-1:0] track_slot_q;
  logic                            track_epoch_q;
  logic         [RING_MACRO_W-1:0] track_macro_q;
  logic         [       LaneW-1:0] track_age_q;
  logic                            track_moving_q;
  logic         [       LaneW-1:0] track_move_age_q;
  logic         [ RING_WORD_W-1:0] track_word_q;
  logic                            track_staged;
  logic                            track_take;

  assign track_staged = track_state_q != TRACK_IDLE && track_macro_q == RING_STAGE_MACRO
                     && !track_moving_q;
  assign track_take = track_staged && clear_now && clear_word == track_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_state_q  <= TRACK_IDLE;
      track_moving_q <= 1'b0;
    end else begin
      unique case (track_state_q)
        TRACK_IDLE: begin
          if (bank_router_pop != '0) track_state_q <= TRACK_PIPE;
        end
        TRACK_PIPE: begin
          if (track_age_q == '1) begin
            track_state_q <= track_macro_q == RING_STAGE_MACRO ? TRACK_HELD : TRACK_IDLE;
          end
        end
        TRACK_HELD: begin
          if ((track_moving_q && track_move_age_q == '1) || (!track_moving_q && bank_seq_sweep_busy)) begin
            track_state_q <= TRACK_IDLE;
          end
        end
        default: track_state_q <= TRACK_IDLE;
      endcase

      if (track_take) track_moving_q <= 1'b1;
      else if (track_move_age_q == '1) track_moving_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_state_q == TRACK_IDLE) begin
      track_word_q  <= pop_word;
      track_slot_q  <= router_bank_head[0].slot;
      track_epoch_q <= router_bank_head[0].epoch;
      track_macro_q <= pop_macro;
      track_age_q   <= '0;
    end else begin
      track_age_q <= track_age_q + 1'b1;
      if (track_staged && step_written) track_slot_q <= seq_bank_step;
    end
    if (track_take) track_move_age_q <= '0;
    else track_move_age_q <= track_move_age_q + 1'b1;
  end

  // Exactly once: written to its macro and word, then moved by one Clear
  a_track_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_state_q == TRACK_PIPE && track_age_q == '1
    |-> ram_we[track_macro_q] && ram_waddr[track_macro_q] == RAM_ADDR_W'(track_word_q)
        && acc_valid_q[Due] && acc_macro_q[Due] == track_macro_q
        && bank_seq_retire[track_epoch_q] != '0);

  a_track_take_slot :
  assert property (@(posedge clk) disable iff (!rst_n) track_take |-> seq_bank_step == track_slot_q);

  a_track_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) track_staged |-> !seq_bank_step_inc);

  a_track_moved :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_moving_q && track_move_age_q == '1
    |-> track_state_q == TRACK_HELD && ram_we[RING_MACRO_W'(track_slot_q)]
        && ram_waddr[RING_MACRO_W'(track_slot_q)] == RAM_ADDR_W'(track_word_q));

  // Drain: no Clear of a slot word with a write to it still in flight
  a_clear_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_now && track_state_q == TRACK_PIPE && track_age_q != '1
    && track_macro_q == RING_MACRO_W'(clear_slot)
    |-> track_word_q != clear_word);

endmodule
// verilator lint_on SYNCASYNCNET
