// ============================================================================
// accumulate_harness.sv : router and two ring banks, unbounded proof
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
    input logic [         NUM_BANKS-1:0] ring_req,
    input logic [SLOT_W+RING_WORD_W-1:0] ring_addr,

    // Sequencer choices
    input logic phase_go,
    input logic step_go,
    input logic sweep_go,

    // Tracked contribution
    input logic                           track_go,
    input logic [$clog2(SYN_PER_ROW)-1:0] track_lane_pick,

    // Ghost location, taken in reset
    input logic [NEURON_W-1:0] ghost_neuron_pick,
    input logic [  SLOT_W-1:0] ghost_slot_pick
);

  localparam int unsigned LANE_W = $clog2(RING_LANES);
  localparam int unsigned GROUP_LANE_W = $clog2(SYN_PER_ROW);
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned WINDOW = 2 * RING_LANES;
  localparam int unsigned POINTER_W = RING_WORD_W + 1;
  localparam int unsigned STAGES = 4;
  localparam int unsigned ADDR_W = SLOT_W + RING_WORD_W;

  // Wide enough that a fault cannot hide behind a wrap
  localparam int unsigned MODEL_W = 8;

  localparam logic signed [CHARGE_W-1:0] CHARGE_MAX = {1'b0, {(CHARGE_W - 1) {1'b1}}};
  localparam logic signed [CHARGE_W-1:0] CHARGE_MIN = {1'b1, {(CHARGE_W - 1) {1'b0}}};

  function automatic logic signed [CHARGE_W-1:0] add_weight(
      input logic signed [CHARGE_W-1:0] charge, input logic signed [WEIGHT_W-1:0] weight);
    logic signed [CHARGE_W:0] total;
    total = (CHARGE_W + 1)'(charge) + (CHARGE_W + 1)'(weight);
    if (total > (CHARGE_W + 1)'(CHARGE_MAX)) return CHARGE_MAX;
    if (total < (CHARGE_W + 1)'(CHARGE_MIN)) return CHARGE_MIN;
    return total[CHARGE_W-1:0];
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  // Pulses as the step sequencer can issue them. The phase starts only with
  // epoch (N-1) mod 2 drained, N increments after the last Clear has written,
  // and a sweep starts only with nothing in flight and no phase running.
  logic [     SLOT_W-1:0]                  step_q;
  logic                                    in_phase_q;
  logic                                    step_inc_q;
  logic                                    sweep_start_q;
  logic                                    sweep_armed_q;
  logic                                    sweep_active;
  logic                                    phase_start;
  logic                                    step_inc_ok;
  logic                                    sweep_ok;
  logic                                    previous_epoch;
  logic [  NUM_BANKS-1:0]                  bank_seq_sweep_busy;
  logic                                    group_take;

  // Clear walk, rebuilt from the pulses
  logic                                    walk_q;
  logic [     LANE_W-1:0]                  cadence_q;
  logic [  POINTER_W-1:0]                  pointer_q;
  logic                                    clear_now;
  logic [RING_WORD_W-1:0]                  clear_word;
  logic [     STAGES-1:0]                  clear_valid_q;
  logic [     STAGES-1:0][     SLOT_W-1:0] clear_slot_q;
  logic [     STAGES-1:0][RING_WORD_W-1:0] clear_word_q;

  // Contributions of epoch (N-1) mod 2, and any contribution, in flight
  logic                                    previous_queued;
  logic                                    previous_in_pipe;
  logic                                    write_in_pipe;
  logic [  NUM_BANKS-1:0][    MODEL_W-1:0] model_count_q;

  assign previous_epoch = !step_q[0];
  assign sweep_active = sweep_armed_q || (bank_seq_sweep_busy != '0);

  assign phase_start = rst_n && phase_go && !in_phase_q && !step_inc_q && !sweep_active
                    && !previous_queued && !previous_in_pipe;

  assign step_inc_ok = in_phase_q && !walk_q && !clear_valid_q[0] && !clear_valid_q[1]
                    && !clear_valid_q[2];

  assign sweep_ok = !in_phase_q && !step_inc_q && !sweep_active && !phase_start && !group_take
                 && model_count_q == '0 && !write_in_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q        <= '0;
      in_phase_q    <= 1'b0;
      step_inc_q    <= 1'b0;
      sweep_start_q <= 1'b0;
      sweep_armed_q <= 1'b1;
    end else begin
      step_inc_q    <= step_go && step_inc_ok;
      sweep_start_q <= sweep_go && sweep_ok;

      if (step_go && step_inc_ok) step_q <= step_q + 1'b1;

      if (phase_start) in_phase_q <= 1'b1;
      else if (step_go && step_inc_ok) in_phase_q <= 1'b0;

      if (sweep_go && sweep_ok) sweep_armed_q <= 1'b1;
      else if (bank_seq_sweep_busy != '0) sweep_armed_q <= 1'b0;
    end
  end

  assign clear_now  = walk_q && cadence_q == '0;
  assign clear_word = pointer_q[RING_WORD_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q    <= 1'b0;
      cadence_q <= '0;
      pointer_q <= '0;
      for (int k = 0; k < STAGES; k++) clear_valid_q[k] <= 1'b0;
    end else begin
      if (phase_start) walk_q <= 1'b1;
      else if (clear_now && pointer_q == POINTER_W'(RING_WORDS - 1)) walk_q <= 1'b0;

      if (phase_start) cadence_q <= '0;
      else if (walk_q) cadence_q <= cadence_q + 1'b1;

      if (phase_start || step_inc_q) pointer_q <= '0;
      else if (clear_now) pointer_q <= pointer_q + 1'b1;

      clear_valid_q[0] <= clear_now;
      for (int k = 1; k < STAGES; k++) clear_valid_q[k] <= clear_valid_q[k-1];
    end
  end

  always_ff @(posedge clk) begin
    clear_slot_q[0] <= step_q;
    clear_word_q[0] <= clear_word;
    for (int k = 1; k < STAGES; k++) begin
      clear_slot_q[k] <= clear_slot_q[k-1];
      clear_word_q[k] <= clear_word_q[k-1];
    end
  end

  // Sweep word, counted from the busy flag
  logic [RING_WORD_W-1:0] sweep_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_word_q <= '0;
    else if (bank_seq_sweep_busy[0]) sweep_word_q <= sweep_word_q + 1'b1;
    else sweep_word_q <= '0;
  end

  // ==========================================================================
  // Fetch groups
  // ==========================================================================
  pb_contrib_t [SYN_PER_ROW-1:0]             fetch_router_contrib;
  logic        [SYN_PER_ROW-1:0][SLOT_W-1:0] fetch_tag;
  logic                                      router_fetch_ready;

  for (genvar i = 0; i < SYN_PER_ROW; i++) begin : g_fetch
    assign fetch_tag[i] = step_q - SLOT_W'(fetch_tag_previous[i]);

    always_comb begin
      fetch_router_contrib[i].neuron  = fetch_neuron[i];
      fetch_router_contrib[i].weight  = fetch_weight[i];
      fetch_router_contrib[i].slot    = fetch_tag[i] + fetch_delay_m1[i] + 1'b1;
      fetch_router_contrib[i].delay16 = fetch_delay_m1[i] == '1;
      fetch_router_contrib[i].epoch   = fetch_tag[i][0];
    end
  end

  // Valid lanes are contiguous. Nothing arrives in reset or while a sweep is
  // armed or running, and tag N-1 never from the phase start until N changes.
  always_comb begin
    assume ((fetch_valid & (fetch_valid + 1'b1)) == '0);
    if (!rst_n || sweep_active) assume (fetch_valid == '0);
    if (in_phase_q || phase_start) assume ((fetch_valid & fetch_tag_previous) == '0);
  end

  assign group_take = router_fetch_ready && (|fetch_valid);

  // ==========================================================================
  // Ring read contract
  // ==========================================================================
  // A request is held with its address until its bank grants it
  logic [NUM_BANKS-1:0] ring_tport_gnt;
  logic [NUM_BANKS-1:0] ring_wait_q;
  logic [   ADDR_W-1:0] ring_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ring_wait_q <= '0;
    else ring_wait_q <= ring_req & ~ring_tport_gnt;
  end

  always_ff @(posedge clk) ring_addr_q <= ring_addr;

  always_comb begin
    assume ((ring_wait_q & ~ring_req) == '0);
    if (ring_wait_q != '0) assume (ring_addr == ring_addr_q);
  end

  // ==========================================================================
  // Router and banks
  // ==========================================================================
  logic        [ RING_LANES-1:0] router_bank_valid      [NUM_BANKS];
  pb_contrib_t [ RING_LANES-1:0] router_bank_head       [NUM_BANKS];
  logic        [   RETIRE_W-1:0] bank_router_pop        [NUM_BANKS];
  logic        [   RETIRE_W-1:0] bank_seq_retire        [NUM_BANKS] [2];
  logic        [  NUM_BANKS-1:0] bank_lane_charge_valid;
  logic        [RING_DATA_W-1:0] bank_lane_charge       [NUM_BANKS];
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
        .seq_bank_sweep_start  (sweep_start_q),
        .bank_seq_sweep_busy   (bank_seq_sweep_busy[b]),
        .bank_seq_retire       (bank_seq_retire[b]),
        .bank_lane_charge_valid(bank_lane_charge_valid[b]),
        .bank_lane_charge      (bank_lane_charge[b]),
        .tport_ring_req        (ring_req[b]),
        .tport_ring_addr       (ring_addr),
        .ring_tport_gnt        (ring_tport_gnt[b]),
        .ring_tport_rvalid     (ring_tport_rvalid[b]),
        .ring_tport_rdata      (ring_tport_rdata[b])
    );
  end

  // ==========================================================================
  // Occupancy and epoch accounting
  // ==========================================================================
  logic [  NUM_BANKS-1:0][MODEL_W-1:0] model_push;
  logic [SYN_PER_ROW-1:0][MODEL_W-1:0] lane_older;

  always_comb begin
    model_push = '0;
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      lane_older[i] = '0;
      for (int j = 0; j < i; j++) begin
        if (fetch_valid[j] && fetch_neuron[j][BANK_W-1:0] == fetch_neuron[i][BANK_W-1:0]) begin
          lane_older[i] = lane_older[i] + 1'b1;
        end
      end
      if (group_take && fetch_valid[i]) begin
        model_push[fetch_neuron[i][BANK_W-1:0]] = model_push[fetch_neuron[i][BANK_W-1:0]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        model_count_q[b] <= model_count_q[b] + model_push[b] - MODEL_W'(bank_router_pop[b]);
      end
    end
  end

  // ==========================================================================
  // Issued operations
  // ==========================================================================
  // Every accumulate group and ring read, with the target chosen here from
  // the head entry, the step and the clear pointer, carried to its write.
  logic [POINTER_W-1:0] head_pointer;

  assign head_pointer = step_inc_q ? '0 : pointer_q;

  logic [   NUM_BANKS-1:0][STAGES-1:0]                                 op_valid_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0]                                 op_write_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0][RING_MACRO_W-1:0]               op_macro_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0][ RING_WORD_W-1:0]               op_word_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0][      LANE_W-1:0]               op_lane_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0]                                 op_epoch_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0][    RETIRE_W-1:0]               op_count_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0][  RING_LANES-1:0][WEIGHT_W-1:0] op_weight_q;
  logic [   NUM_BANKS-1:0][STAGES-1:0]                                 op_swept_q;
  logic                                                                head_to_stage[NUM_BANKS];
  logic [RING_MACRO_W-1:0]                                             head_macro   [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_op
    pb_contrib_t                                 head;
    logic        [RING_WORD_W-1:0]               head_word;
    logic signed [ RING_LANES-1:0][WEIGHT_W-1:0] head_weight;

    assign head = router_bank_head[b][0];
    assign head_word = head.neuron[NEURON_W-1:BANK_W+LANE_W];
    assign head_to_stage[b] = head.delay16 && head.epoch == step_q[0]
                           && {1'b0, head_word} >= head_pointer;
    assign head_macro[b] = head_to_stage[b] ? RING_STAGE_MACRO : RING_MACRO_W'(head.slot);

    always_comb begin
      for (int j = 0; j < RING_LANES; j++) begin
        head_weight[j] = 32'(j) < 32'(bank_router_pop[b]) ? router_bank_head[b][j].weight : '0;
      end
    end

    // Ring reads issue from the bank's own buffer, not at the port grant
    logic              read_issue;
    logic [ADDR_W-1:0] read_addr;

    assign read_issue = g_bank[b].u_ring_bank.read_issue;
    assign read_addr  = g_bank[b].u_ring_bank.read_addr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < STAGES; k++) op_valid_q[b][k] <= 1'b0;
      end else begin
        op_valid_q[b][0] <= bank_router_pop[b] != '0 || read_issue;
        for (int k = 1; k < STAGES; k++) op_valid_q[b][k] <= op_valid_q[b][k-1];
      end
    end

    always_ff @(posedge clk) begin
      op_write_q[b][0] <= bank_router_pop[b] != '0;
      op_macro_q[b][0]  <= bank_router_pop[b] != '0 ? head_macro[b]
                                                     : RING_MACRO_W'(read_addr[ADDR_W-1:RING_WORD_W]);
      op_word_q[b][0] <= bank_router_pop[b] != '0 ? head_word : read_addr[RING_WORD_W-1:0];
      op_lane_q[b][0] <= head.neuron[BANK_W+LANE_W-1:BANK_W];
      op_epoch_q[b][0] <= head.epoch;
      op_count_q[b][0] <= bank_router_pop[b];
      op_weight_q[b][0] <= head_weight;
      op_swept_q[b][0] <= 1'b0;
      for (int k = 1; k < STAGES; k++) begin
        op_write_q[b][k]  <= op_write_q[b][k-1];
        op_macro_q[b][k]  <= op_macro_q[b][k-1];
        op_word_q[b][k]   <= op_word_q[b][k-1];
        op_lane_q[b][k]   <= op_lane_q[b][k-1];
        op_epoch_q[b][k]  <= op_epoch_q[b][k-1];
        op_count_q[b][k]  <= op_count_q[b][k-1];
        op_weight_q[b][k] <= op_weight_q[b][k-1];
        op_swept_q[b][k]  <= op_swept_q[b][k-1] || bank_seq_sweep_busy[b];
      end
    end
  end

  // Epochs held in the queues, written beside the router's storage, and
  // epochs between issue and retirement
  logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] queue_epoch_q;
  logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] queue_held;
  logic [NUM_BANKS-1:0][      PTR_W-1:0] router_read_ptr;
  logic [NUM_BANKS-1:0][      PTR_W-1:0] router_write_ptr;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_queue
    assign router_read_ptr[b]  = u_router.g_bank[b].rd_ptr_q;
    assign router_write_ptr[b] = u_router.g_bank[b].wr_ptr_q;
    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      logic [PTR_W-1:0] position;

      assign position = PTR_W'(i) - router_read_ptr[b];
      assign queue_held[b][i] = MODEL_W'(position) < model_count_q[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      if (group_take && fetch_valid[i]) begin
        queue_epoch_q[fetch_neuron[i][BANK_W-1:0]][router_write_ptr[fetch_neuron[i][BANK_W-1:0]]
                                                   +PTR_W'(lane_older[i])] <=
            fetch_router_contrib[i].epoch;
      end
    end
  end

  always_comb begin
    previous_queued  = 1'b0;
    previous_in_pipe = 1'b0;
    write_in_pipe    = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        if (queue_held[b][i] && queue_epoch_q[b][i] == previous_epoch) previous_queued = 1'b1;
      end
      for (int k = 0; k < STAGES; k++) begin
        if (op_valid_q[b][k] && op_write_q[b][k]) begin
          write_in_pipe = 1'b1;
          if (op_epoch_q[b][k] == previous_epoch) previous_in_pipe = 1'b1;
        end
      end
    end
  end


  // ==========================================================================
  // Ghost ring location
  // ==========================================================================
  // One neuron in one slot and in the stage, chosen freely in reset. The
  // ghost charges follow the writes that the issued operations should make,
  // one saturating addition per member in group order.
  logic [NEURON_W-1:0] ghost_neuron_held_q;
  logic [  SLOT_W-1:0] ghost_slot_held_q;
  logic [NEURON_W-1:0] ghost_neuron;
  logic [  SLOT_W-1:0] ghost_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_neuron_held_q <= ghost_neuron_pick;
      ghost_slot_held_q   <= ghost_slot_pick;
    end
  end

  // The pick itself in reset, so the ghost charges load from its words
  assign ghost_neuron = rst_n ? ghost_neuron_held_q : ghost_neuron_pick;
  assign ghost_slot   = rst_n ? ghost_slot_held_q : ghost_slot_pick;

  logic [     BANK_W-1:0] ghost_bank;
  logic [RING_WORD_W-1:0] ghost_word;
  logic [     LANE_W-1:0] ghost_lane;

  assign ghost_bank = ghost_neuron[BANK_W-1:0];
  assign ghost_word = ghost_neuron[NEURON_W-1:BANK_W+LANE_W];
  assign ghost_lane = ghost_neuron[BANK_W+LANE_W-1:BANK_W];

  // Word kept by every macro model
  logic [NUM_BANKS-1:0][RING_MACROS-1:0][RING_DATA_W-1:0] stored;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_stored
    for (genvar m = 0; m < RING_MACROS; m++) begin : g_macro
      assign stored[b][m] = g_bank[b].u_ring_bank.g_ram[m].u_ram.u_macro.kept_q;
    end
  end

  logic        [RING_DATA_W-1:0] stored_slot_word;
  logic        [RING_DATA_W-1:0] stored_stage_word;
  logic signed [   CHARGE_W-1:0] stored_slot;
  logic signed [   CHARGE_W-1:0] stored_stage;

  assign stored_slot_word  = stored[ghost_bank][RING_MACRO_W'(ghost_slot)];
  assign stored_stage_word = stored[ghost_bank][RING_STAGE_MACRO];
  assign stored_slot       = stored_slot_word[ghost_lane*CHARGE_W+:CHARGE_W];
  assign stored_stage      = stored_stage_word[ghost_lane*CHARGE_W+:CHARGE_W];

  logic signed [CHARGE_W-1:0] ghost_slot_q;
  logic signed [CHARGE_W-1:0] ghost_stage_q;
  logic signed [CHARGE_W-1:0] ghost_slot_next;
  logic signed [CHARGE_W-1:0] ghost_stage_next;
  logic signed [CHARGE_W-1:0] ghost_chain;
  logic                       ghost_op;

  assign ghost_op = op_valid_q[ghost_bank][STAGES-1] && op_write_q[ghost_bank][STAGES-1]
                 && op_word_q[ghost_bank][STAGES-1] == ghost_word
                 && op_lane_q[ghost_bank][STAGES-1] == ghost_lane;

  always_comb begin
    ghost_chain = op_macro_q[ghost_bank][STAGES-1] == RING_STAGE_MACRO ? ghost_stage_q : ghost_slot_q;
    for (int j = 0; j < RING_LANES; j++) begin
      ghost_chain = add_weight(ghost_chain, op_weight_q[ghost_bank][STAGES-1][j]);
    end
  end

  always_comb begin
    ghost_slot_next  = ghost_slot_q;
    ghost_stage_next = ghost_stage_q;
    if (clear_valid_q[STAGES-1] && clear_word_q[STAGES-1] == ghost_word) begin
      ghost_stage_next = '0;
      if (clear_slot_q[STAGES-1] == ghost_slot) ghost_slot_next = ghost_stage_q;
    end
    if (ghost_op && op_macro_q[ghost_bank][STAGES-1] == RING_MACRO_W'(ghost_slot)) begin
      ghost_slot_next = ghost_chain;
    end
    if (ghost_op && op_macro_q[ghost_bank][STAGES-1] == RING_STAGE_MACRO) begin
      ghost_stage_next = ghost_chain;
    end
    if (bank_seq_sweep_busy[ghost_bank] && sweep_word_q == ghost_word) begin
      ghost_slot_next  = '0;
      ghost_stage_next = '0;
    end
  end

  // No write happens in reset, so the ghost starts from the stored charge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ghost_slot_q  <= stored_slot;
      ghost_stage_q <= stored_stage;
    end else begin
      ghost_slot_q  <= ghost_slot_next;
      ghost_stage_q <= ghost_stage_next;
    end
  end

  // ==========================================================================
  // Tracked contribution
  // ==========================================================================
  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_QUEUED,
    TRACK_PIPE,
    TRACK_HELD,
    TRACK_DONE
  } track_state_e;

  track_state_e                    track_state_q;
  pb_contrib_t                     track_q;
  logic         [      SLOT_W-1:0] track_tag_q;
  logic         [     DELAY_W-1:0] track_delay_q;
  logic         [     MODEL_W-1:0] track_ahead_q;
  logic         [      LANE_W-1:0] track_position_q;
  logic         [      LANE_W-1:0] track_age_q;
  logic                            track_to_stage_q;
  logic                            track_moving_q;
  logic         [      LANE_W-1:0] track_move_age_q;
  logic                            track_start;
  logic                            track_pop;
  logic                            track_take;
  pb_contrib_t                     track_offer;

  logic         [      BANK_W-1:0] track_bank;
  logic         [ RING_WORD_W-1:0] track_word;
  logic         [      LANE_W-1:0] track_lane;
  logic         [RING_MACRO_W-1:0] track_macro;
  logic                            track_staged;

  assign track_offer = fetch_router_contrib[track_lane_pick];
  assign track_start = rst_n && track_go && track_state_q == TRACK_IDLE && group_take
                    && fetch_valid[track_lane_pick];

  assign track_bank = track_q.neuron[BANK_W-1:0];
  assign track_word = track_q.neuron[NEURON_W-1:BANK_W+LANE_W];
  assign track_lane = track_q.neuron[BANK_W+LANE_W-1:BANK_W];
  assign track_macro = track_to_stage_q ? RING_STAGE_MACRO : RING_MACRO_W'(track_q.slot);

  assign track_pop = track_state_q == TRACK_QUEUED
                  && MODEL_W'(bank_router_pop[track_bank]) > track_ahead_q;

  // In the stage, or on its way there, and not yet taken by a Clear
  assign track_staged = ((track_state_q == TRACK_PIPE && track_to_stage_q)
                        || track_state_q == TRACK_HELD) && !track_moving_q;
  assign track_take = track_staged && clear_now && clear_word == track_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_state_q  <= TRACK_IDLE;
      track_moving_q <= 1'b0;
    end else begin
      unique case (track_state_q)
        TRACK_IDLE: begin
          if (track_start) track_state_q <= TRACK_QUEUED;
        end
        TRACK_QUEUED: begin
          if (track_pop) track_state_q <= TRACK_PIPE;
        end
        TRACK_PIPE: begin
          if (track_age_q == '1) track_state_q <= track_to_stage_q ? TRACK_HELD : TRACK_DONE;
        end
        TRACK_HELD: begin
          if (track_moving_q && track_move_age_q == '1) track_state_q <= TRACK_DONE;
          else if (!track_moving_q && sweep_start_q) track_state_q <= TRACK_DONE;
        end
        default: ;
      endcase

      if (track_take) track_moving_q <= 1'b1;
      else if (track_move_age_q == '1) track_moving_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_q <= track_offer;
      track_tag_q <= fetch_tag[track_lane_pick];
      track_delay_q <= fetch_delay_m1[track_lane_pick];
      track_ahead_q <= model_count_q[track_offer.neuron[BANK_W-1:0]] + lane_older[track_lane_pick]
                     - MODEL_W'(bank_router_pop[track_offer.neuron[BANK_W-1:0]]);
    end else if (track_state_q == TRACK_QUEUED) begin
      track_ahead_q <= track_ahead_q - MODEL_W'(bank_router_pop[track_bank]);
    end

    if (track_pop) begin
      track_position_q <= track_ahead_q[LANE_W-1:0];
      track_to_stage_q <= head_to_stage[track_bank];
      track_age_q      <= '0;
    end else begin
      track_age_q <= track_age_q + 1'b1;
    end

    if (track_take) track_move_age_q <= '0;
    else track_move_age_q <= track_move_age_q + 1'b1;
  end

  // ==========================================================================
  // Exactly once
  // ==========================================================================
  logic                                issue_write [NUM_BANKS];
  logic        [RING_MACRO_W-1:0]      issue_macro [NUM_BANKS];
  logic        [ RING_WORD_W-1:0]      issue_word  [NUM_BANKS];
  logic        [      LANE_W-1:0]      issue_lane  [NUM_BANKS];
  logic signed [    WEIGHT_W-1:0]      issue_weight[NUM_BANKS] [RING_LANES];
  logic                                acc_we      [NUM_BANKS];
  logic        [RING_MACRO_W-1:0]      acc_macro   [NUM_BANKS];
  logic        [ RING_MACROS-1:0]      ram_we      [NUM_BANKS];
  logic        [ RING_MACROS-1:0][6:0] ram_waddr   [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_port
    assign issue_write[b]  = g_bank[b].u_ring_bank.issue_rmw_valid_s0
                          && g_bank[b].u_ring_bank.issue_rmw_write_s0;
    assign issue_macro[b] = g_bank[b].u_ring_bank.issue_rmw_macro_s0;
    assign issue_word[b] = g_bank[b].u_ring_bank.issue_rmw_word_s0;
    assign issue_lane[b] = g_bank[b].u_ring_bank.issue_rmw_lane_s0;
    assign issue_weight[b] = g_bank[b].u_ring_bank.issue_rmw_weight_s0;
    assign acc_we[b] = g_bank[b].u_ring_bank.rmw_ram_acc_we_s4;
    assign acc_macro[b] = g_bank[b].u_ring_bank.rmw_ram_acc_macro_s4;
    for (genvar m = 0; m < RING_MACROS; m++) begin : g_ram
      assign ram_we[b][m]    = g_bank[b].u_ring_bank.g_ram[m].u_ram.we;
      assign ram_waddr[b][m] = g_bank[b].u_ring_bank.g_ram[m].u_ram.waddr;
    end
  end

  // Held in its bank queue until popped, at the head once near the front
  a_track_queued :
  assert property (@(posedge clk) !rst_n || track_state_q != TRACK_QUEUED
      || track_ahead_q < model_count_q[track_bank]);

  a_track_at_head :
  assert property (@(posedge clk) !rst_n || track_state_q != TRACK_QUEUED
      || track_ahead_q >= MODEL_W'(RING_LANES)
      || (router_bank_valid[track_bank][track_ahead_q[LANE_W-1:0]]
          && router_bank_head[track_bank][track_ahead_q[LANE_W-1:0]] == track_q));

  // Issued once, as a member of one group, to its word and lane
  a_track_issued :
  assert property (@(posedge clk) !rst_n || !track_pop
      || (issue_write[track_bank] && issue_macro[track_bank] == head_macro[track_bank]
          && issue_word[track_bank] == track_word && issue_lane[track_bank] == track_lane
          && issue_weight[track_bank][track_ahead_q[LANE_W-1:0]] == track_q.weight));

  // Goes to the stage only while due at N+16 and its word not yet cleared
  a_track_target :
  assert property (@(posedge clk) !rst_n || !track_pop
      || head_macro[track_bank] == (track_q.delay16 && track_tag_q == step_q
                                     && {1'b0, track_word} >= head_pointer
                                    ? RING_STAGE_MACRO : RING_MACRO_W'(SLOT_W'(track_tag_q + track_delay_q + 1'b1))));

  // Written four cycles after its pop into the chosen macro and word
  a_track_written :
  assert property (@(posedge clk) !rst_n || track_state_q != TRACK_PIPE || track_age_q != '1
      || (acc_we[track_bank] && acc_macro[track_bank] == track_macro
          && ram_we[track_bank][track_macro]
          && ram_waddr[track_bank][track_macro] == 7'(track_word)
          && bank_seq_retire[track_bank][track_q.epoch] > RETIRE_W'(track_position_q)));

  // A Clear takes it from the stage into slot (t+d) mod 16 before N moves on
  a_track_take_slot :
  assert property (@(posedge clk) !rst_n || !track_take || step_q == track_q.slot);

  a_track_not_dropped :
  assert property (@(posedge clk) !rst_n || !track_staged || !step_inc_q);

  a_track_moved :
  assert property (@(posedge clk) !rst_n || !track_moving_q || track_move_age_q != '1
      || (track_state_q == TRACK_HELD
          && ram_we[track_bank][RING_MACRO_W'(track_q.slot)]
          && ram_waddr[track_bank][RING_MACRO_W'(track_q.slot)] == 7'(track_word)));

  // ==========================================================================
  // Drain
  // ==========================================================================
  // No Clear reads a slot word while a contribution due to it waits
  logic track_due_now;

  assign track_due_now = track_q.slot == step_q && !(track_q.delay16 && track_q.epoch == step_q[0]);

  a_clear_after_drain :
  assert property (@(posedge clk) !rst_n || !clear_now || clear_word != track_word
      || !((track_state_q == TRACK_QUEUED && track_due_now)
           || (track_state_q == TRACK_PIPE && track_age_q != '1 && !track_to_stage_q
               && track_q.slot == step_q)));

  // ==========================================================================
  // Sums
  // ==========================================================================
  // The ghost charge is what the macro holds, what a Clear hands the lane and
  // what a ring read returns. The value properties sit in their own module,
  // so that a task can prove them with the others taken as assumptions.
  logic                       clear_hands;
  logic signed [CHARGE_W-1:0] clear_charge;
  logic                       read_returns;
  logic signed [CHARGE_W-1:0] read_charge;

  assign clear_hands = clear_valid_q[2] && clear_word_q[2] == ghost_word
                    && clear_slot_q[2] == ghost_slot;
  assign clear_charge = bank_lane_charge[ghost_bank][ghost_lane*CHARGE_W+:CHARGE_W];
  assign read_returns = op_valid_q[ghost_bank][STAGES-1] && !op_write_q[ghost_bank][STAGES-1]
                     && !op_swept_q[ghost_bank][STAGES-1]
                     && op_macro_q[ghost_bank][STAGES-1] == RING_MACRO_W'(ghost_slot)
                     && op_word_q[ghost_bank][STAGES-1] == ghost_word;
  assign read_charge = ring_tport_rdata[ghost_bank][ghost_lane*CHARGE_W+:CHARGE_W];

  // Ghost word inside the pipeline of the ghost bank: the S3 base and the S4
  // result of an operation on it, and the stage word a Clear moves
  logic [NUM_BANKS-1:0][RING_DATA_W-1:0] bank_base_s3;
  logic [NUM_BANKS-1:0][RING_DATA_W-1:0] bank_result_s4;
  logic [NUM_BANKS-1:0][RING_DATA_W-1:0] bank_moved_s3;
  logic [NUM_BANKS-1:0][RING_DATA_W-1:0] bank_moved_s4;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inside
    assign bank_base_s3[b]   = g_bank[b].u_ring_bank.u_rmw.acc_base_s3;
    assign bank_result_s4[b] = g_bank[b].u_ring_bank.u_rmw.acc_result_s4;
    assign bank_moved_s3[b]  = g_bank[b].u_ring_bank.u_rmw.clear_moved_s3;
    assign bank_moved_s4[b]  = g_bank[b].u_ring_bank.u_rmw.clear_moved_s4;
  end

  logic                          base_held;
  logic signed [   CHARGE_W-1:0] base_charge;
  logic signed [   CHARGE_W-1:0] base_expect;
  logic                          result_held;
  logic signed [   CHARGE_W-1:0] result_charge;
  logic signed [   CHARGE_W-1:0] result_expect;
  logic                          moved_s3_held;
  logic signed [   CHARGE_W-1:0] moved_s3_charge;
  logic                          moved_s4_held;
  logic signed [   CHARGE_W-1:0] moved_s4_charge;
  logic        [RING_DATA_W-1:0] base_word;
  logic        [RING_DATA_W-1:0] result_word;
  logic        [RING_DATA_W-1:0] moved_s3_word;
  logic        [RING_DATA_W-1:0] moved_s4_word;

  assign base_word = bank_base_s3[ghost_bank];
  assign result_word = bank_result_s4[ghost_bank];
  assign moved_s3_word = bank_moved_s3[ghost_bank];
  assign moved_s4_word = bank_moved_s4[ghost_bank];

  assign base_held = op_valid_q[ghost_bank][2] && !op_swept_q[ghost_bank][2]
                  && !bank_seq_sweep_busy[ghost_bank]
                  && op_word_q[ghost_bank][2] == ghost_word
                  && (op_macro_q[ghost_bank][2] == RING_MACRO_W'(ghost_slot)
                      || op_macro_q[ghost_bank][2] == RING_STAGE_MACRO);
  assign base_charge = base_word[ghost_lane*CHARGE_W+:CHARGE_W];
  assign base_expect = op_macro_q[ghost_bank][2] == RING_STAGE_MACRO ? ghost_stage_next
                                                                      : ghost_slot_next;

  assign result_held = op_valid_q[ghost_bank][3] && !op_swept_q[ghost_bank][3]
                  && !bank_seq_sweep_busy[ghost_bank]
                    && op_word_q[ghost_bank][3] == ghost_word
                    && (op_macro_q[ghost_bank][3] == RING_MACRO_W'(ghost_slot)
                        || op_macro_q[ghost_bank][3] == RING_STAGE_MACRO);
  assign result_charge = result_word[ghost_lane*CHARGE_W+:CHARGE_W];
  assign result_expect = ghost_op ? ghost_chain
                       : op_macro_q[ghost_bank][3] == RING_STAGE_MACRO ? ghost_stage_q : ghost_slot_q;

  assign moved_s3_held = clear_valid_q[2] && clear_word_q[2] == ghost_word;
  assign moved_s3_charge = moved_s3_word[ghost_lane*CHARGE_W+:CHARGE_W];
  assign moved_s4_held = clear_valid_q[3] && clear_word_q[3] == ghost_word;
  assign moved_s4_charge = moved_s4_word[ghost_lane*CHARGE_W+:CHARGE_W];

  accumulate_values u_values (
      .clk             (clk),
      .rst_n           (rst_n),
      .stored_slot     (stored_slot),
      .stored_stage    (stored_stage),
      .ghost_slot      (ghost_slot_q),
      .ghost_stage     (ghost_stage_q),
      .ghost_stage_next(ghost_stage_next),
      .clear_hands     (clear_hands),
      .clear_charge    (clear_charge),
      .read_returns    (read_returns),
      .read_charge     (read_charge),
      .base_held       (base_held),
      .base_charge     (base_charge),
      .base_expect     (base_expect),
      .result_held     (result_held),
      .result_charge   (result_charge),
      .result_expect   (result_expect),
      .moved_s3_held   (moved_s3_held),
      .moved_s3_charge (moved_s3_charge),
      .moved_s4_held   (moved_s4_held),
      .moved_s4_charge (moved_s4_charge)
  );


  // ==========================================================================
  // Invariants
  // ==========================================================================
  // Router bookkeeping, as in the router proof
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_router_inv
    for (genvar k = 0; k < RING_LANES; k++) begin : g_head
      a_head_bank :
      assert property (@(posedge clk) !rst_n || !router_bank_valid[b][k]
          || router_bank_head[b][k].neuron[BANK_W-1:0] == BANK_W'(b));

      a_valid_from_model :
      assert property (@(posedge clk) !rst_n
          || router_bank_valid[b][k] == (model_count_q[b] > MODEL_W'(k)));
    end

    a_model_in_range :
    assert property (@(posedge clk) !rst_n || model_count_q[b] <= MODEL_W'(QUEUE_DEPTH));

    a_count_matches :
    assert property (@(posedge clk) !rst_n || MODEL_W'(u_router.count_q[b]) == model_count_q[b]);

    a_free_matches :
    assert property (@(posedge clk) !rst_n
        || MODEL_W'(u_router.free_q[b]) + model_count_q[b] == MODEL_W'(QUEUE_DEPTH));

    a_pointers_match :
    assert property (@(posedge clk) !rst_n
        || u_router.g_bank[b].wr_ptr_q - u_router.g_bank[b].rd_ptr_q
           == PTR_W'(u_router.count_q[b]));

    for (genvar j = 0; j < WINDOW; j++) begin : g_window
      a_window_matches :
      assert property (@(posedge clk) !rst_n
          || u_router.g_bank[b].held_beyond_q[j] == (model_count_q[b] > MODEL_W'(j)));
    end
  end

  // Queue storage: tracked entry, entry banks, epoch counts and tag window
  logic track_in_queue;
  logic track_in_head;

  assign track_in_queue = track_state_q == TRACK_QUEUED;
  assign track_in_head  = track_ahead_q < MODEL_W'(RING_LANES);

  bind pb_bank_router router_storage u_router_storage (
      .clk            (clk),
      .rst_n          (rst_n),
      .storage        ('{g_bank[0].mem_q, g_bank[1].mem_q}),
      .read_ptr       ({g_bank[1].rd_ptr_q, g_bank[0].rd_ptr_q}),
      .count          (count_q),
      .tracking       (accumulate_harness.track_in_queue),
      .tracked_in_head(accumulate_harness.track_in_head),
      .tracked_bank   (accumulate_harness.track_bank),
      .tracked_ahead  (accumulate_harness.track_ahead_q[4:0]),
      .tracked        (accumulate_harness.track_q)
  );

  bind pb_bank_router accumulate_queue u_accumulate_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .storage ('{g_bank[0].mem_q, g_bank[1].mem_q}),
      .head    (head_q),
      .read_ptr({g_bank[1].rd_ptr_q, g_bank[0].rd_ptr_q}),
      .count   (count_q),
      .step    (accumulate_harness.step_q),
      .held    (accumulate_harness.queue_held),
      .epoch   (accumulate_harness.queue_epoch_q)
  );

  // Sequencer state
  a_drained_in_phase :
  assert property (@(posedge clk) !rst_n || !in_phase_q || (!previous_queued && !previous_in_pipe));

  a_walk_in_phase :
  assert property (@(posedge clk) !rst_n || in_phase_q
      || (!walk_q && clear_valid_q == '0
          && pointer_q == (step_inc_q ? POINTER_W'(RING_WORDS) : '0)));

  a_walk_pointer :
  assert property (@(posedge clk) !rst_n || !in_phase_q
      || (walk_q ? pointer_q < POINTER_W'(RING_WORDS) : pointer_q == POINTER_W'(RING_WORDS)));

  // At most one Clear in flight, of slot N mod 16 and the word just passed
  a_clear_single :
  assert property (@(posedge clk) !rst_n || (clear_valid_q & (clear_valid_q - 1'b1)) == '0);

  for (genvar k = 0; k < STAGES; k++) begin : g_clear_inv
    a_clear_state :
    assert property (@(posedge clk) !rst_n || !clear_valid_q[k]
        || (in_phase_q && clear_slot_q[k] == step_q
            && {1'b0, clear_word_q[k]} == pointer_q - 1'b1
            && (!walk_q || cadence_q == LANE_W'(k + 1))));

    // An accumulate issued beside a Clear uses neither of its macros
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      a_clear_apart :
      assert property (@(posedge clk) !rst_n || !clear_valid_q[k] || !op_valid_q[b][k]
          || !op_write_q[b][k]
          || (op_macro_q[b][k] != RING_STAGE_MACRO
              && op_macro_q[b][k] != RING_MACRO_W'(clear_slot_q[k])));
    end
  end

  a_no_phase_in_sweep :
  assert property (@(posedge clk) !rst_n || !sweep_active || !in_phase_q);

  a_empty_in_sweep :
  assert property (@(posedge clk) !rst_n || !(sweep_active || sweep_start_q)
      || (model_count_q == '0 && !write_in_pipe));

  // Tracked contribution
  a_track_fields :
  assert property (@(posedge clk) !rst_n || track_state_q == TRACK_IDLE
      || track_state_q == TRACK_DONE
      || (track_q.epoch == track_tag_q[0]
          && track_q.slot == track_tag_q + track_delay_q + 1'b1
          && track_q.delay16 == (track_delay_q == '1)));

  a_track_held_in_stage :
  assert property (@(posedge clk) !rst_n || track_state_q != TRACK_HELD || track_to_stage_q);

  a_track_tag_window :
  assert property (@(posedge clk) !rst_n
      || !(track_state_q == TRACK_QUEUED || (track_state_q == TRACK_PIPE && track_age_q != '1))
      || track_tag_q == step_q || (track_tag_q == step_q - 1'b1 && !in_phase_q));

  a_track_staged_state :
  assert property (@(posedge clk) !rst_n || !track_staged
      || (track_q.delay16 && track_tag_q == step_q && {1'b0, track_word} >= pointer_q));

  a_track_pipe_state :
  assert property (@(posedge clk) !rst_n || track_state_q != TRACK_PIPE
      || (op_valid_q[track_bank][track_age_q] && op_write_q[track_bank][track_age_q]
          && op_macro_q[track_bank][track_age_q] == track_macro
          && op_word_q[track_bank][track_age_q] == track_word
          && op_lane_q[track_bank][track_age_q] == track_lane
          && op_epoch_q[track_bank][track_age_q] == track_q.epoch
          && op_count_q[track_bank][track_age_q] > RETIRE_W'(track_position_q)
          && op_weight_q[track_bank][track_age_q][track_position_q] == track_q.weight));

  a_track_moving_state :
  assert property (@(posedge clk) !rst_n || !track_moving_q
      || (track_to_stage_q && clear_valid_q[track_move_age_q] && clear_word_q[track_move_age_q] == track_word
          && clear_slot_q[track_move_age_q] == track_q.slot
          && (track_state_q == TRACK_HELD
              || (track_state_q == TRACK_PIPE && track_age_q > track_move_age_q))));

  // Pipelines of both banks against the issued operations
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pipe_inv
    // Operations to slot N mod 16 of epoch N mod 2 issue only after the Clear
    // of their word, and stage operations only before it
    for (genvar k = 0; k < STAGES; k++) begin : g_stage
      a_slot_op_after_clear :
      assert property (@(posedge clk) !rst_n || !op_valid_q[b][k] || !op_write_q[b][k]
          || op_epoch_q[b][k] != step_q[0] || op_macro_q[b][k] != RING_MACRO_W'(step_q)
          || (in_phase_q && {1'b0, op_word_q[b][k]} < pointer_q));

      logic taken;

      always_comb begin
        taken = 1'b0;
        for (int j = 0; j < k; j++) begin
          if (clear_valid_q[j] && clear_word_q[j] == op_word_q[b][k]) taken = 1'b1;
        end
      end

      a_stage_op_before_clear :
      assert property (@(posedge clk) !rst_n || !op_valid_q[b][k] || !op_write_q[b][k]
          || op_macro_q[b][k] != RING_STAGE_MACRO
          || (op_epoch_q[b][k] == step_q[0] && ({1'b0, op_word_q[b][k]} >= pointer_q || taken)));

      a_op_macro :
      assert property (@(posedge clk) !rst_n || !op_valid_q[b][k]
          || (op_write_q[b][k] ? op_macro_q[b][k] <= RING_STAGE_MACRO
                               : op_macro_q[b][k] < RING_STAGE_MACRO));

      // Members past the group count, and every member of a ring read, carry
      // zero weights
      for (genvar j = 0; j < RING_LANES; j++) begin : g_member
        a_op_weight_zero :
        assert property (@(posedge clk) !rst_n || !op_valid_q[b][k]
            || (op_write_q[b][k] && 32'(j) < 32'(op_count_q[b][k]))
            || op_weight_q[b][k][j] == '0);
      end

      a_op_swept_read :
      assert property (@(posedge clk) !rst_n || !op_valid_q[b][k] || !op_swept_q[b][k]
          || !op_write_q[b][k]);

      a_op_count :
      assert property (@(posedge clk) !rst_n || !op_valid_q[b][k] || !op_write_q[b][k]
          || op_count_q[b][k] != '0);
    end

    a_pipe_s1 :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_rmw.acc_valid_s1 == op_valid_q[b][0]
            && (!op_valid_q[b][0]
                || (g_bank[b].u_ring_bank.u_rmw.acc_write_s1 == op_write_q[b][0]
                    && g_bank[b].u_ring_bank.u_rmw.acc_macro_s1 == op_macro_q[b][0]
                    && g_bank[b].u_ring_bank.u_rmw.acc_word_s1 == op_word_q[b][0]
                    && g_bank[b].u_ring_bank.u_rmw.acc_lane_s1 == op_lane_q[b][0]
                    && g_bank[b].u_ring_bank.u_rmw.acc_weight_s1[0] == op_weight_q[b][0][0]
                    && g_bank[b].u_ring_bank.u_rmw.acc_weight_s1[1] == op_weight_q[b][0][1]
                    && g_bank[b].u_ring_bank.u_rmw.acc_weight_s1[2] == op_weight_q[b][0][2]
                    && g_bank[b].u_ring_bank.u_rmw.acc_weight_s1[3] == op_weight_q[b][0][3]
                    && (!op_write_q[b][0]
                        || (g_bank[b].u_ring_bank.u_rmw.acc_epoch_s1 == op_epoch_q[b][0]
                            && g_bank[b].u_ring_bank.u_rmw.acc_count_s1 == op_count_q[b][0]))))));

    a_pipe_s2 :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_rmw.acc_valid_s2 == op_valid_q[b][1]
            && (!op_valid_q[b][1]
                || (g_bank[b].u_ring_bank.u_rmw.acc_write_s2 == op_write_q[b][1]
                    && g_bank[b].u_ring_bank.u_rmw.acc_macro_s2 == op_macro_q[b][1]
                    && g_bank[b].u_ring_bank.u_rmw.acc_word_s2 == op_word_q[b][1]
                    && g_bank[b].u_ring_bank.u_rmw.acc_lane_s2 == op_lane_q[b][1]
                    && (!op_write_q[b][1]
                        || (g_bank[b].u_ring_bank.u_rmw.acc_epoch_s2 == op_epoch_q[b][1]
                            && g_bank[b].u_ring_bank.u_rmw.acc_count_s2 == op_count_q[b][1]))))));

    a_pipe_s3 :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_rmw.acc_valid_s3 == op_valid_q[b][2]
            && (!op_valid_q[b][2]
                || (g_bank[b].u_ring_bank.u_rmw.acc_write_s3 == op_write_q[b][2]
                    && g_bank[b].u_ring_bank.u_rmw.acc_macro_s3 == op_macro_q[b][2]
                    && g_bank[b].u_ring_bank.u_rmw.acc_word_s3 == op_word_q[b][2]
                    && g_bank[b].u_ring_bank.u_rmw.acc_lane_s3 == op_lane_q[b][2]
                    && (!op_write_q[b][2]
                        || (g_bank[b].u_ring_bank.u_rmw.acc_epoch_s3 == op_epoch_q[b][2]
                            && g_bank[b].u_ring_bank.u_rmw.acc_count_s3 == op_count_q[b][2]))))));

    a_pipe_s4 :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_rmw.acc_valid_s4 == op_valid_q[b][3]
            && (!op_valid_q[b][3]
                || (g_bank[b].u_ring_bank.u_rmw.acc_write_s4 == op_write_q[b][3]
                    && g_bank[b].u_ring_bank.u_rmw.acc_macro_s4 == op_macro_q[b][3]
                    && g_bank[b].u_ring_bank.u_rmw.acc_word_s4 == op_word_q[b][3]
                    && (!op_write_q[b][3]
                        || (g_bank[b].u_ring_bank.u_rmw.acc_epoch_s4 == op_epoch_q[b][3]
                            && g_bank[b].u_ring_bank.u_rmw.acc_count_s4 == op_count_q[b][3]))))));

    a_clear_pipe :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_rmw.clear_valid_s1 == clear_valid_q[0]
            && g_bank[b].u_ring_bank.u_rmw.clear_valid_s2 == clear_valid_q[1]
            && g_bank[b].u_ring_bank.u_rmw.clear_valid_s3 == clear_valid_q[2]
            && g_bank[b].u_ring_bank.u_rmw.clear_valid_s4 == clear_valid_q[3]
            && (!clear_valid_q[0]
                || (g_bank[b].u_ring_bank.u_rmw.clear_slot_s1 == clear_slot_q[0]
                    && g_bank[b].u_ring_bank.u_rmw.clear_word_s1 == clear_word_q[0]))
            && (!clear_valid_q[1]
                || (g_bank[b].u_ring_bank.u_rmw.clear_slot_s2 == clear_slot_q[1]
                    && g_bank[b].u_ring_bank.u_rmw.clear_word_s2 == clear_word_q[1]))
            && (!clear_valid_q[2]
                || (g_bank[b].u_ring_bank.u_rmw.clear_slot_s3 == clear_slot_q[2]
                    && g_bank[b].u_ring_bank.u_rmw.clear_word_s3 == clear_word_q[2]))
            && (!clear_valid_q[3]
                || (g_bank[b].u_ring_bank.u_rmw.clear_slot_s4 == clear_slot_q[3]
                    && g_bank[b].u_ring_bank.u_rmw.clear_word_s4 == clear_word_q[3]))));

    a_walk_matches :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.u_issue.walk_active_q == walk_q
            && g_bank[b].u_ring_bank.u_issue.walk_cadence_q == cadence_q
            && g_bank[b].u_ring_bank.u_issue.clear_pointer_q == pointer_q));

    a_sweep_matches :
    assert property (@(posedge clk) !rst_n
        || (g_bank[b].u_ring_bank.sweep_word_q == sweep_word_q
            && bank_seq_sweep_busy[b] == bank_seq_sweep_busy[0]
            && (sweep_armed_q || g_bank[b].u_ring_bank.sweep_state_q != 2'd1)
            && g_bank[b].u_ring_bank.sweep_state_q != 2'd3
            && (!sweep_start_q || (sweep_armed_q && g_bank[b].u_ring_bank.sweep_state_q == 2'd0))));
  end

  // ==========================================================================
  // Cover
  // ==========================================================================
  logic [NUM_BANKS-1:0] hit_one;
  logic [NUM_BANKS-1:0] hit_two;
  logic [NUM_BANKS-1:0] hit_three;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_hit
    assign hit_one[b] = op_valid_q[b][0] && op_valid_q[b][1] && op_write_q[b][0]
        && op_write_q[b][1] && op_macro_q[b][0] == op_macro_q[b][1]
        && op_word_q[b][0] == op_word_q[b][1];
    assign hit_two[b] = op_valid_q[b][0] && op_valid_q[b][2] && op_write_q[b][0]
        && op_write_q[b][2] && op_macro_q[b][0] == op_macro_q[b][2]
        && op_word_q[b][0] == op_word_q[b][2];
    assign hit_three[b] = op_valid_q[b][0] && op_valid_q[b][3] && op_write_q[b][0]
        && op_write_q[b][3] && op_macro_q[b][0] == op_macro_q[b][3]
        && op_word_q[b][0] == op_word_q[b][3];
  end

  c_delay16_cleared :
  cover property (@(posedge clk) rst_n && track_moving_q && track_move_age_q == '1);

  c_step_inc :
  cover property (@(posedge clk) rst_n && step_inc_q);

  c_sweep :
  cover property (@(posedge clk) rst_n && sweep_start_q);

  c_hit_one :
  cover property (@(posedge clk) rst_n && hit_one != '0);

  c_hit_two :
  cover property (@(posedge clk) rst_n && hit_two != '0);

  c_hit_three :
  cover property (@(posedge clk) rst_n && hit_three != '0);

endmodule
