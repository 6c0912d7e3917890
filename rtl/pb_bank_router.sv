// ============================================================================
// pb_bank_router.sv : crossbar and per-bank contribution queues
// ============================================================================

module pb_bank_router
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Fetch groups
    input  logic        [SYN_PER_ROW-1:0] fetch_router_valid,
    input  pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib,
    output logic                          router_fetch_ready,

    // Bank heads
    output logic        [RING_LANES-1:0] router_bank_valid[NUM_BANKS],
    output pb_contrib_t [RING_LANES-1:0] router_bank_head [NUM_BANKS],
    input  logic        [  RETIRE_W-1:0] bank_router_pop  [NUM_BANKS]
);

  localparam int unsigned GROUP_LANES = SYN_PER_ROW;
  localparam int unsigned RANK_W = $clog2(GROUP_LANES);
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_LANES + 1);
  localparam int unsigned HEAD_ENTRIES = RING_LANES;
  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Positions from the queue head that a pop of up to four can reach
  localparam int unsigned WINDOW = 2 * HEAD_ENTRIES;

  // ==========================================================================
  // Group decode
  // ==========================================================================
  logic [   BANK_W-1:0]                    lane_bank     [GROUP_LANES];
  logic [   RANK_W-1:0]                    lane_rank     [GROUP_LANES];
  logic [NUM_BANKS-1:0][  GROUP_LANES-1:0] bank_lane_hit;
  logic [NUM_BANKS-1:0][GROUP_COUNT_W-1:0] group_count;
  logic [NUM_BANKS-1:0]                    bank_room;

  for (genvar i = 0; i < GROUP_LANES; i++) begin : g_lane
    assign lane_bank[i] = fetch_router_contrib[i].neuron[BANK_W-1:0];
  end

  // Rank of each lane among the earlier valid lanes of the same bank
  always_comb begin
    for (int i = 0; i < GROUP_LANES; i++) begin
      lane_rank[i] = '0;
      for (int j = 0; j < i; j++) begin
        if (fetch_router_valid[j] && lane_bank[j] == lane_bank[i]) lane_rank[i] += RANK_W'(1);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      group_count[b] = '0;
      for (int i = 0; i < GROUP_LANES; i++) begin
        bank_lane_hit[b][i] = fetch_router_valid[i] && lane_bank[i] == BANK_W'(b);
        group_count[b] += GROUP_COUNT_W'(bank_lane_hit[b][i]);
      end
    end
  end

  // ==========================================================================
  // Per-bank queues
  // ==========================================================================
  logic        [NUM_BANKS-1:0][      COUNT_W-1:0] free_q;
  logic        [NUM_BANKS-1:0][      COUNT_W-1:0] count_q;
  logic        [NUM_BANKS-1:0][GROUP_COUNT_W-1:0] push_count;
  logic        [NUM_BANKS-1:0][     RETIRE_W-1:0] bank_pop;
  logic        [NUM_BANKS-1:0][ HEAD_ENTRIES-1:0] head_valid;
  pb_contrib_t [NUM_BANKS-1:0][ HEAD_ENTRIES-1:0] head_q;

  // Whole groups only, judged against free counts registered last cycle
  assign router_fetch_ready = &bank_room;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pb_contrib_t                    mem_q            [QUEUE_DEPTH];
    logic        [       PTR_W-1:0] rd_ptr_q;
    logic        [       PTR_W-1:0] wr_ptr_q;
    logic        [      WINDOW-1:0] held_beyond_q;

    pb_contrib_t                    incoming         [GROUP_LANES];
    pb_contrib_t                    window           [     WINDOW];
    pb_contrib_t [HEAD_ENTRIES-1:0] head_next;
    logic        [      WINDOW-1:0] held_beyond_next;
    logic        [     COUNT_W-1:0] count_next;

    assign bank_pop[b]   = bank_router_pop[b];
    assign bank_room[b]  = COUNT_W'(group_count[b]) <= free_q[b];
    assign push_count[b] = router_fetch_ready ? group_count[b] : '0;

    // Crossbar: the m-th lane of the group that targets this bank
    always_comb begin
      for (int m = 0; m < GROUP_LANES; m++) begin
        incoming[m] = '0;
        for (int i = 0; i < GROUP_LANES; i++) begin
          if (bank_lane_hit[b][i] && lane_rank[i] == RANK_W'(m))
            incoming[m] |= fetch_router_contrib[i];
        end
      end
    end

    // Storage, written in lane order at the tail
    always_ff @(posedge clk) begin
      for (int m = 0; m < GROUP_LANES; m++) begin
        if (GROUP_COUNT_W'(m) < push_count[b]) mem_q[wr_ptr_q+PTR_W'(m)] <= incoming[m];
      end
    end

    // Queue order after this cycle's push and before its pop. Positions held
    // before the push come from the head registers or the storage, later ones
    // from the incoming group.
    always_comb begin
      for (int j = 0; j < WINDOW; j++) begin
        if (held_beyond_q[j]) begin
          window[j] = (j < HEAD_ENTRIES) ? head_q[b][j] : mem_q[rd_ptr_q+PTR_W'(j)];
        end else begin
          window[j] = incoming[RANK_W'(j)-RANK_W'(count_q[b])];
        end
      end
    end

    // Head registers
    always_comb begin
      for (int k = 0; k < HEAD_ENTRIES; k++) begin
        head_next[k] = window[k];
        for (int p = 1; p <= HEAD_ENTRIES; p++) begin
          if (bank_pop[b] == RETIRE_W'(p)) head_next[k] = window[k+p];
        end
      end
    end

    always_ff @(posedge clk) begin
      head_q[b] <= head_next;
    end

    // Pointers and occupancy
    assign count_next = count_q[b] + COUNT_W'(push_count[b]) - COUNT_W'(bank_pop[b]);

    always_comb begin
      for (int j = 0; j < WINDOW; j++) held_beyond_next[j] = count_next > COUNT_W'(j);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q      <= '0;
        wr_ptr_q      <= '0;
        count_q[b]    <= '0;
        free_q[b]     <= COUNT_W'(QUEUE_DEPTH);
        held_beyond_q <= '0;
      end else begin
        rd_ptr_q      <= rd_ptr_q + PTR_W'(bank_pop[b]);
        wr_ptr_q      <= wr_ptr_q + PTR_W'(push_count[b]);
        count_q[b]    <= count_next;
        free_q[b]     <= COUNT_W'(QUEUE_DEPTH) - count_next;
        held_beyond_q <= held_beyond_next;
      end
    end

    assign head_valid[b] = held_beyond_q[HEAD_ENTRIES-1:0];
    assign router_bank_valid[b] = head_valid[b];
    assign router_bank_head[b] = head_q[b];
  end

endmodule
