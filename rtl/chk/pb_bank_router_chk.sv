// ============================================================================
// pb_bank_router_chk.sv : assertions for pb_bank_router
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_bank_router_chk
  import pb_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH   = 32,
    localparam int unsigned COUNT_W       = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned GROUP_COUNT_W = $clog2(SYN_PER_ROW + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [SYN_PER_ROW-1:0] fetch_router_valid,
    input logic                   router_fetch_ready,

    // Internal, one row per bank
    input logic        [NUM_BANKS-1:0][      COUNT_W-1:0] count_q,
    input logic        [NUM_BANKS-1:0][      COUNT_W-1:0] free_q,
    input logic        [NUM_BANKS-1:0][GROUP_COUNT_W-1:0] group_count,
    input logic        [NUM_BANKS-1:0][GROUP_COUNT_W-1:0] push_count,
    input logic        [NUM_BANKS-1:0][     RETIRE_W-1:0] bank_pop,
    input logic        [NUM_BANKS-1:0][   RING_LANES-1:0] head_valid,
    input pb_contrib_t [NUM_BANKS-1:0][   RING_LANES-1:0] head_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_BANKS-1:0] bank_room;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_room
    assign bank_room[b] = 32'(count_q[b]) + 32'(group_count[b]) <= QUEUE_DEPTH;
  end

  // ==========================================================================
  // Fetch side
  // ==========================================================================
  a_group_contiguous :
  assert property ((fetch_router_valid & (fetch_router_valid + 1'b1)) == '0);

  a_ready_needs_room :
  assert property (router_fetch_ready |-> &bank_room);

  a_ready_when_room :
  assert property (&bank_room |-> router_fetch_ready);

  // ==========================================================================
  // Bank side
  // ==========================================================================
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic [RING_LANES-1:0] valid_expected;
    logic [          31:0] shadow_count_q;

    always_comb begin
      for (int k = 0; k < RING_LANES; k++) valid_expected[k] = 32'(count_q[b]) > k;
    end

    // Occupancy rebuilt from the pushes and pops
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) shadow_count_q <= '0;
      else shadow_count_q <= shadow_count_q + 32'(push_count[b]) - 32'(bank_pop[b]);
    end

    a_count_range :
    assert property (32'(count_q[b]) <= QUEUE_DEPTH);

    a_count_tracks :
    assert property (32'(count_q[b]) == shadow_count_q);

    a_free_count :
    assert property (32'(count_q[b]) + 32'(free_q[b]) == QUEUE_DEPTH);

    a_valid_from_count :
    assert property (head_valid[b] == valid_expected);

    a_pop_limit :
    assert property (32'(bank_pop[b]) <= $countones(head_valid[b]));

    a_push_only_when_ready :
    assert property (!router_fetch_ready |-> push_count[b] == '0);

    // Entries move towards the head by the pop count and nothing else
    for (genvar k = 0; k < RING_LANES; k++) begin : g_head
      for (genvar p = 0; p + k < RING_LANES; p++) begin : g_pop
        a_head_shift :
        assert property (head_valid[b][k+p] && 32'(bank_pop[b]) == p |=> head_q[b][k] == $past(
            head_q[b][k+p]
        ));
      end
    end
  end

  // ==========================================================================
  // Formal properties
  // ==========================================================================
  // The bank router proof, as run in simulation. One contribution at a time
  // is tracked, on a lane that rotates every cycle, and the occupancy of each
  // bank is rebuilt from the handshakes. The group contents are read from the
  // unit by upward name.
  localparam int unsigned ModelW = COUNT_W + 2;
  localparam int unsigned LaneW = $clog2(SYN_PER_ROW);

  pb_contrib_t [SYN_PER_ROW-1:0]             group;
  logic                                      group_take;
  logic        [  NUM_BANKS-1:0][ModelW-1:0] model_count_q;
  logic        [  NUM_BANKS-1:0][ModelW-1:0] model_push;
  logic        [SYN_PER_ROW-1:0][ModelW-1:0] lane_older;

  assign group      = pb_bank_router.fetch_router_contrib;
  assign group_take = router_fetch_ready && (|fetch_router_valid);

  always_comb begin
    model_push = '0;
    for (int i = 0; i < SYN_PER_ROW; i++) begin
      lane_older[i] = '0;
      for (int j = 0; j < i; j++) begin
        if (fetch_router_valid[j]
            && group[j].neuron[BANK_W-1:0] == group[i].neuron[BANK_W-1:0]) begin
          lane_older[i] = lane_older[i] + 1'b1;
        end
      end
      if (group_take && fetch_router_valid[i]) begin
        model_push[group[i].neuron[BANK_W-1:0]] = model_push[group[i].neuron[BANK_W-1:0]] + 1'b1;
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_model
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) model_count_q[b] <= '0;
      else model_count_q[b] <= model_count_q[b] + model_push[b] - ModelW'(bank_pop[b]);
    end
  end

  // Tracked contribution and the older entries of its bank still ahead of it
  logic        [ LaneW-1:0] track_lane_q;
  logic                     track_start;
  logic                     tracking_q;
  pb_contrib_t              tracked_q;
  logic        [BANK_W-1:0] tracked_bank_q;
  logic        [ModelW-1:0] tracked_ahead_q;
  logic        [BANK_W-1:0] start_bank;

  assign start_bank  = group[track_lane_q].neuron[BANK_W-1:0];
  assign track_start = !tracking_q && group_take && fetch_router_valid[track_lane_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_lane_q <= '0;
      tracking_q   <= 1'b0;
    end else begin
      track_lane_q <= track_lane_q + 1'b1;
      if (track_start) begin
        tracking_q <= 1'b1;
      end else if (tracking_q && ModelW'(bank_pop[tracked_bank_q]) > tracked_ahead_q) begin
        tracking_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      tracked_q <= group[track_lane_q];
      tracked_bank_q <= start_bank;
      tracked_ahead_q <= model_count_q[start_bank] + lane_older[track_lane_q]
                       - ModelW'(bank_pop[start_bank]);
    end else if (tracking_q) begin
      tracked_ahead_q <= tracked_ahead_q - ModelW'(bank_pop[tracked_bank_q]);
    end
  end

  a_tracked_queued :
  assert property (tracking_q |-> tracked_ahead_q < model_count_q[tracked_bank_q]);

  a_tracked_at_head :
  assert property (tracking_q && tracked_ahead_q < ModelW'(RING_LANES)
    |-> head_valid[tracked_bank_q][tracked_ahead_q[1:0]]
        && head_q[tracked_bank_q][tracked_ahead_q[1:0]] == tracked_q);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_model_check
    logic [RING_LANES-1:0] valid_model;

    always_comb begin
      for (int k = 0; k < RING_LANES; k++) valid_model[k] = model_count_q[b] > ModelW'(k);
    end

    a_model_in_range :
    assert property (model_count_q[b] <= ModelW'(QUEUE_DEPTH));

    a_valid_from_model :
    assert property (head_valid[b] == valid_model);

    for (genvar k = 0; k < RING_LANES; k++) begin : g_head
      a_head_bank :
      assert property (head_valid[b][k] |-> head_q[b][k].neuron[BANK_W-1:0] == BANK_W'(b));
    end
  end

endmodule
