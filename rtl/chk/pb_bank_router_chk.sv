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

endmodule
