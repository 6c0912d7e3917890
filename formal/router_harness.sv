// ============================================================================
// router_harness.sv : bank router proof at two banks
// ============================================================================

module router_harness
  import pb_pkg::*;
(
    input logic clk,

    input logic        [SYN_PER_ROW-1:0] fetch_router_valid,
    input pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib,
    input logic        [   RETIRE_W-1:0] bank_router_pop     [NUM_BANKS],

    // Picks the tracked contribution
    input logic                           track_pick,
    input logic [$clog2(SYN_PER_ROW)-1:0] track_lane
);

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned WINDOW = 2 * RING_LANES;

  // Wide enough that a fault cannot hide behind a wrap
  localparam int unsigned MODEL_W = COUNT_W + 2;

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // ==========================================================================
  // Unit
  // ==========================================================================
  logic                         router_fetch_ready;
  logic        [RING_LANES-1:0] router_bank_valid  [NUM_BANKS];
  pb_contrib_t [RING_LANES-1:0] router_bank_head   [NUM_BANKS];

  pb_bank_router u_router (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_router_valid  (fetch_router_valid),
      .fetch_router_contrib(fetch_router_contrib),
      .router_fetch_ready  (router_fetch_ready),
      .router_bank_valid   (router_bank_valid),
      .router_bank_head    (router_bank_head),
      .bank_router_pop     (bank_router_pop)
  );

  // ==========================================================================
  // Input contracts
  // ==========================================================================
  always_comb begin
    assume ((fetch_router_valid & (fetch_router_valid + 1'b1)) == '0);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pop_limit
    always_comb begin
      assume (32'(bank_router_pop[b]) <= $countones(router_bank_valid[b]));
    end
  end

  // ==========================================================================
  // Occupancy model
  // ==========================================================================
  // Kept from the handshakes alone, apart from the unit's own counts.
  logic                                group_take;
  logic [  NUM_BANKS-1:0][MODEL_W-1:0] model_count_q;
  logic [  NUM_BANKS-1:0][MODEL_W-1:0] model_push;
  logic [SYN_PER_ROW-1:0][MODEL_W-1:0] lane_older;

  assign group_take = router_fetch_ready && (|fetch_router_valid);

  // Pushes per bank, and for each lane the older lanes of its bank
  always_comb begin
    model_push = '0;
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      lane_older[i] = '0;
      for (int j = 0; j < i; j++) begin
        if (fetch_router_valid[j]
            && fetch_router_contrib[j].neuron[BANK_W-1:0]
               == fetch_router_contrib[i].neuron[BANK_W-1:0]) begin
          lane_older[i] = lane_older[i] + 1'b1;
        end
      end
      if (group_take && fetch_router_valid[i]) begin
        model_push[fetch_router_contrib[i].neuron[BANK_W-1:0]] =
            model_push[fetch_router_contrib[i].neuron[BANK_W-1:0]] + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) model_count_q[b] <= '0;
      else model_count_q[b] <= model_count_q[b] + model_push[b] - MODEL_W'(bank_router_pop[b]);
    end
  end

  // ==========================================================================
  // Tracked contribution
  // ==========================================================================
  logic                       track_start;
  logic                       tracking_q;
  logic                       delivered_q;
  pb_contrib_t                tracked_q;
  logic        [  BANK_W-1:0] tracked_bank_q;
  logic        [ MODEL_W-1:0] tracked_ahead_q;
  logic        [RETIRE_W-1:0] tracked_pop;
  pb_contrib_t                track_contrib;

  assign track_contrib = fetch_router_contrib[track_lane];
  assign track_start = !tracking_q && !delivered_q && track_pick && group_take
                    && fetch_router_valid[track_lane];
  assign tracked_pop = bank_router_pop[tracked_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q  <= 1'b0;
      delivered_q <= 1'b0;
    end else if (track_start) begin
      tracking_q <= 1'b1;
    end else if (tracking_q && MODEL_W'(tracked_pop) > tracked_ahead_q) begin
      tracking_q  <= 1'b0;
      delivered_q <= 1'b1;
    end
  end

  // Older entries of the same bank still ahead of the tracked one
  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_q <= track_contrib;
      tracked_bank_q <= track_contrib.neuron[BANK_W-1:0];
      tracked_ahead_q <= model_count_q[track_contrib.neuron[BANK_W-1:0]]
                       + lane_older[track_lane]
                       - MODEL_W'(bank_router_pop[track_contrib.neuron[BANK_W-1:0]]);
    end else if (tracking_q) begin
      tracked_ahead_q <= tracked_ahead_q - MODEL_W'(tracked_pop);
    end
  end

  // ==========================================================================
  // Nothing lost or duplicated, order kept
  // ==========================================================================
  logic tracked_in_head;

  assign tracked_in_head = tracked_ahead_q < MODEL_W'(RING_LANES);

  a_tracked_queued :
  assert property (@(posedge clk) !rst_n || !tracking_q
      || tracked_ahead_q < model_count_q[tracked_bank_q]);

  a_tracked_at_head :
  assert property (@(posedge clk) !rst_n || !tracking_q || !tracked_in_head
      || (router_bank_valid[tracked_bank_q][tracked_ahead_q[1:0]]
          && router_bank_head[tracked_bank_q][tracked_ahead_q[1:0]] == tracked_q));

  // The storage is a memory, which the proof reads through a bound module.
  bind pb_bank_router router_storage u_router_storage (
      .clk            (clk),
      .rst_n          (rst_n),
      .storage        ('{g_bank[0].mem_q, g_bank[1].mem_q}),
      .read_ptr       ({g_bank[1].rd_ptr_q, g_bank[0].rd_ptr_q}),
      .count          (count_q),
      .tracking       (router_harness.tracking_q),
      .tracked_in_head(router_harness.tracked_in_head),
      .tracked_bank   (router_harness.tracked_bank_q),
      .tracked_ahead  (router_harness.tracked_ahead_q[4:0]),
      .tracked        (router_harness.tracked_q)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    // Entries in the head window must belong to this bank, which also keeps
    // the tracked contribution out of every other bank.
    for (genvar k = 0; k < RING_LANES; k++) begin : g_head
      a_head_bank :
      assert property (@(posedge clk) !rst_n || !router_bank_valid[b][k]
          || router_bank_head[b][k].neuron[BANK_W-1:0] == BANK_W'(b));
    end

    a_valid_from_model :
    assert property (@(posedge clk) !rst_n || (
        router_bank_valid[b][0] == (model_count_q[b] > 0)
        && router_bank_valid[b][1] == (model_count_q[b] > 1)
        && router_bank_valid[b][2] == (model_count_q[b] > 2)
        && router_bank_valid[b][3] == (model_count_q[b] > 3)));

    // ========================================================================
    // Occupancy bookkeeping
    // ========================================================================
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

endmodule
