// ============================================================================
// accumulate_harness.sv : router and two ring banks, bounded proof
// ============================================================================

module accumulate_harness
  import pb_pkg::*;
(
    input logic clk,

    // Fetch groups, built below from these fields
    input logic        [SYN_PER_ROW-1:0]               fetch_valid,
    input logic        [SYN_PER_ROW-1:0][NEURON_W-1:0] fetch_neuron,
    input logic signed [SYN_PER_ROW-1:0][WEIGHT_W-1:0] fetch_weight,
    input logic        [SYN_PER_ROW-1:0][ DELAY_W-1:0] fetch_delay_m1,
    input logic        [SYN_PER_ROW-1:0]               fetch_tag_previous,

    // Ring reads
    input logic [         NUM_BANKS-1:0] tport_ring_req,
    input logic [SLOT_W+RING_WORD_W-1:0] tport_ring_addr,

    // Sequencer stub choice
    input logic phase_go,

    // Tracked neuron and slot, taken in reset
    input logic [NEURON_W-1:0] track_neuron_pick,
    input logic [  SLOT_W-1:0] track_slot_pick
);

  localparam int unsigned LANE_W = $clog2(RING_LANES);
  localparam int unsigned COUNT_W = 10;
  localparam int unsigned SUM_W = 24;
  localparam logic signed [WEIGHT_W-1:0] WEIGHT_LIMIT = 4;

  // Clears run from P+1 to P+1+4(W-1) and write four cycles later
  localparam int unsigned PHASE_CYCLES = RING_LANES * RING_WORDS + RING_LANES + 2;
  localparam int unsigned PHASE_W = $clog2(PHASE_CYCLES + 1);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Sequencer stub
  // ==========================================================================
  logic [   SLOT_W-1:0] step_q;
  logic                 phase_q;
  logic [  PHASE_W-1:0] phase_count_q;
  logic                 drained_q;
  logic                 sweep_seen_q;
  logic                 sweep_done_q;
  logic                 step_inc_q;
  logic                 phase_start;
  logic                 phase_end;
  logic                 previous_epoch;
  logic [  COUNT_W-1:0] inflight_q          [        2];
  logic [NUM_BANKS-1:0] bank_seq_sweep_busy;
  logic [ RETIRE_W-1:0] bank_seq_retire     [NUM_BANKS] [2];

  assign previous_epoch = !step_q[0];

  // The drain rule: nothing of epoch (N-1) mod 2 left anywhere
  assign phase_start = phase_go && sweep_done_q && !phase_q && !step_inc_q && !drained_q
                    && inflight_q[previous_epoch] == '0;
  assign phase_end = phase_q && phase_count_q == PHASE_W'(PHASE_CYCLES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      phase_q       <= 1'b0;
      phase_count_q <= '0;
      drained_q     <= 1'b0;
      sweep_seen_q  <= 1'b0;
      sweep_done_q  <= 1'b0;
      step_inc_q    <= 1'b0;
    end else begin
      step_inc_q <= phase_end;
      if (bank_seq_sweep_busy != '0) sweep_seen_q <= 1'b1;
      sweep_done_q <= sweep_seen_q && bank_seq_sweep_busy == '0;

      if (phase_start) begin
        phase_q       <= 1'b1;
        phase_count_q <= '0;
        drained_q     <= 1'b1;
      end else if (phase_end) begin
        phase_q   <= 1'b0;
        drained_q <= 1'b0;
        step_q    <= step_q + 1'b1;
      end else if (phase_q) begin
        phase_count_q <= phase_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fetch groups
  // ==========================================================================
  // Tag N-1 only before the drain, as the ingress drops it afterwards
  pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib;
  logic                          router_fetch_ready;
  logic                          group_take;

  for (genvar i = 0; i < SYN_PER_ROW; i++) begin : g_fetch
    logic [SLOT_W-1:0] tag;

    assign tag = step_q - SLOT_W'(fetch_tag_previous[i]);

    always_comb begin
      fetch_router_contrib[i].neuron  = fetch_neuron[i];
      fetch_router_contrib[i].weight  = fetch_weight[i];
      fetch_router_contrib[i].slot    = tag + fetch_delay_m1[i] + 1'b1;
      fetch_router_contrib[i].delay16 = fetch_delay_m1[i] == '1;
      fetch_router_contrib[i].epoch   = tag[0];
    end

    always_comb begin
      assume (!fetch_valid[i] || !fetch_tag_previous[i] || !(drained_q || phase_start));
    end

    // Small weights, so no charge can reach a rail within the depth
    always_comb begin
      assume (fetch_router_contrib[i].weight >= -WEIGHT_LIMIT
              && fetch_router_contrib[i].weight < WEIGHT_LIMIT);
    end
  end

  always_comb begin
    assume ((fetch_valid & (fetch_valid + 1'b1)) == '0);
  end

  assign group_take = router_fetch_ready && (|fetch_valid);

  // ==========================================================================
  // Router and banks
  // ==========================================================================
  logic        [ RING_LANES-1:0] router_bank_valid      [NUM_BANKS];
  pb_contrib_t [ RING_LANES-1:0] router_bank_head       [NUM_BANKS];
  logic        [   RETIRE_W-1:0] bank_router_pop        [NUM_BANKS];
  logic        [  NUM_BANKS-1:0] bank_lane_charge_valid;
  logic        [RING_DATA_W-1:0] bank_lane_charge       [NUM_BANKS];
  logic        [  NUM_BANKS-1:0] ring_tport_gnt;
  logic        [  NUM_BANKS-1:0] ring_tport_rvalid;
  logic        [RING_DATA_W-1:0] ring_tport_rdata       [NUM_BANKS];

  pb_bank_router u_router (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_router_valid  (fetch_valid),
      .fetch_router_contrib(fetch_router_contrib),
      .router_fetch_ready  (router_fetch_ready),
      .router_bank_valid   (router_bank_valid),
      .router_bank_head    (router_bank_head),
      .bank_router_pop     (bank_router_pop)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pb_ring_bank u_ring_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .router_bank_valid     (router_bank_valid[b]),
        .router_bank_head      (router_bank_head[b]),
        .bank_router_pop       (bank_router_pop[b]),
        .seq_bank_step         (step_q),
        .seq_bank_phase_start  (phase_start),
        .seq_bank_step_inc     (step_inc_q),
        .seq_bank_sweep_start  (1'b0),
        .bank_seq_sweep_busy   (bank_seq_sweep_busy[b]),
        .bank_seq_retire       (bank_seq_retire[b]),
        .bank_lane_charge_valid(bank_lane_charge_valid[b]),
        .bank_lane_charge      (bank_lane_charge[b]),
        .tport_ring_req        (tport_ring_req[b]),
        .tport_ring_addr       (tport_ring_addr),
        .ring_tport_gnt        (ring_tport_gnt[b]),
        .ring_tport_rvalid     (ring_tport_rvalid[b]),
        .ring_tport_rdata      (ring_tport_rdata[b])
    );
  end

  // Every bank retires a group four cycles after its pop
  logic [COUNT_W-1:0] dispatched_q[2];
  logic [COUNT_W-1:0] retired_q   [2];
  logic [COUNT_W-1:0] accepted    [2];
  logic [COUNT_W-1:0] retired     [2];

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      accepted[e] = '0;
      retired[e]  = '0;
      for (int i = 0; i < SYN_PER_ROW; i++) begin
        if (group_take && fetch_valid[i] && fetch_router_contrib[i].epoch == e[0]) begin
          accepted[e] = accepted[e] + 1'b1;
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) retired[e] = retired[e] + COUNT_W'(bank_seq_retire[b][e]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatched_q[0] <= '0;
      dispatched_q[1] <= '0;
      retired_q[0]    <= '0;
      retired_q[1]    <= '0;
    end else begin
      dispatched_q[0] <= dispatched_q[0] + accepted[0];
      dispatched_q[1] <= dispatched_q[1] + accepted[1];
      retired_q[0]    <= retired_q[0] + retired[0];
      retired_q[1]    <= retired_q[1] + retired[1];
    end
  end

  // Pops of the last four cycles, with the epoch of their group
  logic [RETIRE_W-1:0] pop_count_q[NUM_BANKS][4];
  logic                pop_epoch_q[NUM_BANKS][4];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pop
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < 4; k++) begin
          pop_count_q[b][k] <= '0;
          pop_epoch_q[b][k] <= 1'b0;
        end
      end else begin
        pop_count_q[b][0] <= bank_router_pop[b];
        pop_epoch_q[b][0] <= router_bank_head[b][0].epoch;
        for (int k = 1; k < 4; k++) begin
          pop_count_q[b][k] <= pop_count_q[b][k-1];
          pop_epoch_q[b][k] <= pop_epoch_q[b][k-1];
        end
      end
    end

    for (genvar e = 0; e < 2; e++) begin : g_epoch
      a_retire_after_pop :
      assert property (@(posedge clk) !rst_n || bank_seq_retire[b][e]
          == (pop_epoch_q[b][3] == e[0] ? pop_count_q[b][3] : '0));
    end
  end

  assign inflight_q[0] = dispatched_q[0] - retired_q[0];
  assign inflight_q[1] = dispatched_q[1] - retired_q[1];

  // ==========================================================================
  // Tracked location
  // ==========================================================================
  // One neuron of one bank in one slot, chosen freely. Its word and lane in
  // the slot macro and in the wrap stage are shadowed from the write ports.
  // Taken from free inputs in reset and held afterwards
  logic [NEURON_W-1:0] track_neuron;
  logic [  SLOT_W-1:0] track_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_neuron <= track_neuron_pick;
      track_slot   <= track_slot_pick;
    end
  end

  logic [     BANK_W-1:0] track_bank;
  logic [RING_WORD_W-1:0] track_word;
  logic [     LANE_W-1:0] track_lane;
  logic                   track_in_stage;

  assign track_bank = track_neuron[BANK_W-1:0];
  assign track_word = track_neuron[NEURON_W-1:BANK_W+LANE_W];
  assign track_lane = track_neuron[BANK_W+LANE_W-1:BANK_W];

  // The stage holds charge for slot N mod 16 only
  assign track_in_stage = track_slot == step_q;

  // Write ports of both banks
  logic [NUM_BANKS-1:0]                                    bank_acc_we;
  logic [NUM_BANKS-1:0][RING_MACRO_W-1:0]                  bank_acc_macro;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0]                  bank_ram_we;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0][            6:0] bank_ram_waddr;
  logic [NUM_BANKS-1:0][ RING_MACROS-1:0][RING_DATA_W-1:0] bank_ram_wdata;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    assign bank_acc_we[b]    = g_bank[b].u_ring_bank.rmw_ram_acc_we_s4;
    assign bank_acc_macro[b] = g_bank[b].u_ring_bank.rmw_ram_acc_macro_s4;
    for (genvar m = 0; m < RING_MACROS; m++) begin : g_ram
      assign bank_ram_we[b][m]    = g_bank[b].u_ring_bank.g_ram[m].u_ram.we;
      assign bank_ram_waddr[b][m] = g_bank[b].u_ring_bank.g_ram[m].u_ram.waddr;
      assign bank_ram_wdata[b][m] = g_bank[b].u_ring_bank.g_ram[m].u_ram.wdata;
    end
  end

  // The tracked bank's slot macro and stage
  logic                    slot_we;
  logic [             6:0] slot_waddr;
  logic [ RING_DATA_W-1:0] slot_wdata;
  logic                    stage_we;
  logic [             6:0] stage_waddr;
  logic [ RING_DATA_W-1:0] stage_wdata;
  logic                    acc_we;
  logic [RING_MACRO_W-1:0] acc_macro;

  assign slot_we     = bank_ram_we[track_bank][track_slot];
  assign slot_waddr  = bank_ram_waddr[track_bank][track_slot];
  assign slot_wdata  = bank_ram_wdata[track_bank][track_slot];
  assign stage_we    = bank_ram_we[track_bank][RING_STAGE_MACRO];
  assign stage_waddr = bank_ram_waddr[track_bank][RING_STAGE_MACRO];
  assign stage_wdata = bank_ram_wdata[track_bank][RING_STAGE_MACRO];
  assign acc_we      = bank_acc_we[track_bank];
  assign acc_macro   = bank_acc_macro[track_bank];

  // Shadows of the tracked charge in the slot and in the stage
  logic signed [CHARGE_W-1:0] slot_charge_q;
  logic signed [CHARGE_W-1:0] stage_charge_q;
  logic signed [CHARGE_W-1:0] slot_new;
  logic signed [CHARGE_W-1:0] stage_new;
  logic                       slot_hit;
  logic                       stage_hit;

  assign slot_hit  = slot_we && slot_waddr == 7'(track_word);
  assign stage_hit = stage_we && stage_waddr == 7'(track_word);
  assign slot_new  = slot_wdata[track_lane*CHARGE_W+:CHARGE_W];
  assign stage_new = stage_wdata[track_lane*CHARGE_W+:CHARGE_W];

  always_ff @(posedge clk) begin
    if (slot_hit) slot_charge_q <= slot_new;
    if (stage_hit) stage_charge_q <= stage_new;
  end

  // ==========================================================================
  // Clear walk
  // ==========================================================================
  // Rebuilt from the sequencer pulses: one Clear every four cycles from the
  // cycle after the phase start, and the pointer counts the Clears issued.
  localparam int unsigned POINTER_W = RING_WORD_W + 1;

  logic                 walk_q;
  logic [   LANE_W-1:0] cadence_q;
  logic [POINTER_W-1:0] pointer_q;
  logic [POINTER_W-1:0] pointer;
  logic                 clear_now;

  assign clear_now = walk_q && cadence_q == '0;
  assign pointer   = step_inc_q ? '0 : pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q    <= 1'b0;
      cadence_q <= '0;
      pointer_q <= '0;
    end else begin
      if (phase_start) walk_q <= 1'b1;
      else if (clear_now && pointer_q == POINTER_W'(RING_WORDS - 1)) walk_q <= 1'b0;

      if (phase_start) cadence_q <= '0;
      else if (walk_q) cadence_q <= cadence_q + 1'b1;

      if (phase_start || step_inc_q) pointer_q <= '0;
      else if (clear_now) pointer_q <= pointer_q + 1'b1;
    end
  end

  // ==========================================================================
  // Popped weights of the tracked location
  // ==========================================================================
  // For the last four pops of the tracked bank: the sum of the members that
  // target the tracked neuron and slot, and whether the group goes to the
  // stage. A delay-16 group of epoch N mod 2 goes to the stage until the
  // Clear of its word has been issued.
  localparam int unsigned WRITE_DELAY = 4;

  logic signed [SUM_W-1:0] pop_sum;
  logic                    pop_to_stage;
  pb_contrib_t             pop_head;
  logic signed [SUM_W-1:0] pop_sum_q    [WRITE_DELAY];
  logic                    pop_stage_q  [WRITE_DELAY];

  assign pop_head = router_bank_head[track_bank][0];
  assign pop_to_stage = pop_head.delay16 && pop_head.epoch == step_q[0]
                     && {1'b0, pop_head.neuron[NEURON_W-1:BANK_W+LANE_W]} >= pointer;

  always_comb begin
    pop_sum = '0;
    for (int j = 0; j < RING_LANES; j++) begin
      if (32'(j) < 32'(bank_router_pop[track_bank])
          && router_bank_head[track_bank][j].neuron == track_neuron
          && router_bank_head[track_bank][j].slot == track_slot) begin
        pop_sum = pop_sum + SUM_W'(router_bank_head[track_bank][j].weight);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < WRITE_DELAY; k++) begin
        pop_sum_q[k]   <= '0;
        pop_stage_q[k] <= 1'b0;
      end
    end else begin
      pop_sum_q[0]   <= pop_sum;
      pop_stage_q[0] <= pop_to_stage;
      for (int k = 1; k < WRITE_DELAY; k++) begin
        pop_sum_q[k]   <= pop_sum_q[k-1];
        pop_stage_q[k] <= pop_stage_q[k-1];
      end
    end
  end

  // ==========================================================================
  // Charge handed to the lane
  // ==========================================================================
  // Clears hand the words of a phase over in word order
  logic                   handed;
  logic [RING_WORD_W-1:0] charge_word_q[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_charge
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) charge_word_q[b] <= '0;
      else if (phase_start) charge_word_q[b] <= '0;
      else if (bank_lane_charge_valid[b]) charge_word_q[b] <= charge_word_q[b] + 1'b1;
    end
  end

  assign handed = bank_lane_charge_valid[track_bank] && track_in_stage
               && charge_word_q[track_bank] == track_word;

  // ==========================================================================
  // Landing and Clear properties
  // ==========================================================================
  // Charges far from the rails only, which every reachable charge is within
  // the depth, so that no clamp is involved.
  localparam logic signed [CHARGE_W-1:0] CHARGE_LIMIT = 4096;

  logic                    slot_acc;
  logic                    stage_acc;
  logic signed [SUM_W-1:0] slot_delta;
  logic signed [SUM_W-1:0] stage_delta;
  logic signed [SUM_W-1:0] slot_expect;
  logic signed [SUM_W-1:0] stage_expect;
  logic                    far_from_rails;

  assign slot_acc = slot_hit && acc_we && acc_macro == RING_MACRO_W'(track_slot);
  assign stage_acc = stage_hit && acc_we && acc_macro == RING_STAGE_MACRO;
  assign slot_delta = slot_acc ? SUM_W'(slot_new) - SUM_W'(slot_charge_q) : '0;
  assign stage_delta = stage_acc ? SUM_W'(stage_new) - SUM_W'(stage_charge_q) : '0;
  assign slot_expect = pop_stage_q[WRITE_DELAY-1] ? '0 : pop_sum_q[WRITE_DELAY-1];
  assign stage_expect = pop_stage_q[WRITE_DELAY-1] ? pop_sum_q[WRITE_DELAY-1] : '0;
  assign far_from_rails = slot_charge_q < CHARGE_LIMIT && slot_charge_q > -CHARGE_LIMIT
                       && stage_charge_q < CHARGE_LIMIT && stage_charge_q > -CHARGE_LIMIT;

  // Every popped weight lands once, four cycles later, in its slot or stage
  a_slot_lands :
  assert property (@(posedge clk) !rst_n || !sweep_done_q || !far_from_rails
      || slot_delta == slot_expect);

  a_stage_lands :
  assert property (@(posedge clk) !rst_n || !sweep_done_q || !far_from_rails || !track_in_stage
      || stage_delta == stage_expect);

  // A Clear hands the slot over, moves the stage into the slot and zeroes it
  a_clear_hands_slot :
  assert property (@(posedge clk) !rst_n || !handed
      || bank_lane_charge[track_bank][track_lane*CHARGE_W+:CHARGE_W] == slot_charge_q);

  a_clear_moves_stage :
  assert property (@(posedge clk) !rst_n || !sweep_done_q || !slot_hit || slot_acc
      || slot_new == stage_charge_q);

  a_clear_zeroes_stage :
  assert property (@(posedge clk) !rst_n || !sweep_done_q || !stage_hit || stage_acc
      || stage_new == '0);

  // The stage is empty when N moves on
  a_stage_empty_at_step :
  assert property (@(posedge clk) !rst_n || !step_inc_q || stage_charge_q == '0);

endmodule
