// ============================================================================
// pb_fifo.sv : flop FIFO with registered occupancy
// ============================================================================

module pb_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,

    input  logic             pop,
    output logic [WIDTH-1:0] pop_data,
    output logic             empty,

    output logic [COUNT_W-1:0] count
);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("pb_fifo: DEPTH must be a power of two of at least 2");
  end

  logic [  WIDTH-1:0] mem_q      [DEPTH];
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               full_q;
  logic               empty_q;
  logic [COUNT_W-1:0] count_next;

  // ==========================================================================
  // Storage
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= push_data;
  end

  assign pop_data = mem_q[rd_ptr_q];

  // ==========================================================================
  // Pointers and occupancy
  // ==========================================================================
  always_comb begin
    count_next = count_q;
    if (push && !pop) count_next = count_q + COUNT_W'(1);
    if (pop && !push) count_next = count_q - COUNT_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + PTR_W'(1);
      if (pop) rd_ptr_q <= rd_ptr_q + PTR_W'(1);
      if (push != pop) begin
        count_q <= count_next;
        full_q  <= count_next == COUNT_W'(DEPTH);
        empty_q <= count_next == '0;
      end
    end
  end

  assign full  = full_q;
  assign empty = empty_q;
  assign count = count_q;

endmodule
