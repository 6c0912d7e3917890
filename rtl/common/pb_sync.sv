// ============================================================================
// pb_sync.sv : two-flop synchronizer
// ============================================================================

module pb_sync #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [WIDTH-1:0] in_async,
    output logic [WIDTH-1:0] out_sync
);

  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // ==========================================================================
  // Synchronizer flops
  // ==========================================================================
  // Bits are synchronized one by one, so a wider input must be a set of
  // independent flags. Synthesis and layout must keep logic out from between
  // the two flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
      sync_q <= '0;
    end else begin
      meta_q <= in_async;
      sync_q <= meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
