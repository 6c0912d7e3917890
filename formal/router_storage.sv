// ============================================================================
// router_storage.sv : tracked entry in the router queue storage
// ============================================================================

module router_storage
  import pb_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned PTR_W       = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input pb_contrib_t                              storage [NUM_BANKS][QUEUE_DEPTH],
    input logic        [NUM_BANKS-1:0][  PTR_W-1:0] read_ptr,
    input logic        [NUM_BANKS-1:0][COUNT_W-1:0] count,

    input logic                     tracking,
    input logic                     tracked_in_head,
    input logic        [BANK_W-1:0] tracked_bank,
    input logic        [ PTR_W-1:0] tracked_ahead,
    input pb_contrib_t              tracked
);

  logic [PTR_W-1:0] tracked_ptr;

  assign tracked_ptr = read_ptr[tracked_bank] + tracked_ahead;

  // Beyond the head window the tracked entry waits in the storage
  a_tracked_stored :
  assert property (@(posedge clk) !rst_n || !tracking || tracked_in_head
      || storage[tracked_bank][tracked_ptr] == tracked);

  // Every held entry belongs to its bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar i = 0; i < QUEUE_DEPTH; i++) begin : g_entry
      logic [PTR_W-1:0] position;

      assign position = PTR_W'(i) - read_ptr[b];

      a_entry_bank :
      assert property (@(posedge clk) !rst_n || COUNT_W'(position) >= count[b]
          || storage[b][i].neuron[BANK_W-1:0] == BANK_W'(b));
    end
  end

endmodule
