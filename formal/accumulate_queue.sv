// ============================================================================
// accumulate_queue.sv : epochs and tags held in the router queues
// ============================================================================

module accumulate_queue
  import pb_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned PTR_W       = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input pb_contrib_t                                 storage [NUM_BANKS][QUEUE_DEPTH],
    input pb_contrib_t [NUM_BANKS-1:0][RING_LANES-1:0] head,
    input logic        [NUM_BANKS-1:0][     PTR_W-1:0] read_ptr,
    input logic        [NUM_BANKS-1:0][   COUNT_W-1:0] count,

    input logic [SLOT_W-1:0] step,

    // Held slots and their epochs as the harness wrote them
    input logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] held,
    input logic [NUM_BANKS-1:0][QUEUE_DEPTH-1:0] epoch
);

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      logic [SLOT_W-1:0] tag;

      assign tag = storage[b][i].epoch == step[0] ? step : step - 1'b1;

      // Every held entry has the epoch the harness wrote for it, tag N or
      // N-1 by that epoch, and a delay of 16 exactly when its slot equals
      // the tag
      a_entry_epoch :
      assert property (@(posedge clk) !rst_n || !held[b][i] || storage[b][i].epoch == epoch[b][i]);

      a_entry_tag :
      assert property (@(posedge clk) !rst_n || !held[b][i]
          || storage[b][i].delay16 == (storage[b][i].slot == tag));
    end

    // The storage also holds a copy of every head entry
    for (genvar j = 0; j < RING_LANES; j++) begin : g_head
      a_head_stored :
      assert property (@(posedge clk) !rst_n || COUNT_W'(j) >= count[b]
          || storage[b][read_ptr[b]+PTR_W'(j)] == head[b][j]);
    end
  end

endmodule
