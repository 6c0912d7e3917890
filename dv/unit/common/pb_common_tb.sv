// ============================================================================
// pb_common_tb.sv : unit test wrapper for pb_fifo and pb_skid
// ============================================================================

module pb_common_tb #(
    parameter int unsigned WIDTH       = 16,
    parameter int unsigned SMALL_DEPTH = 4,
    parameter int unsigned LARGE_DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input  logic                             small_push,
    input  logic [                WIDTH-1:0] small_push_data,
    output logic                             small_full,
    input  logic                             small_pop,
    output logic [                WIDTH-1:0] small_pop_data,
    output logic                             small_empty,
    output logic [$clog2(SMALL_DEPTH+1)-1:0] small_count,

    input  logic                             large_push,
    input  logic [                WIDTH-1:0] large_push_data,
    output logic                             large_full,
    input  logic                             large_pop,
    output logic [                WIDTH-1:0] large_pop_data,
    output logic                             large_empty,
    output logic [$clog2(LARGE_DEPTH+1)-1:0] large_count,

    input  logic             skid_in_valid,
    output logic             skid_in_ready,
    input  logic [WIDTH-1:0] skid_in_data,
    output logic             skid_out_valid,
    input  logic             skid_out_ready,
    output logic [WIDTH-1:0] skid_out_data
);

  pb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(SMALL_DEPTH)
  ) u_small_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (small_push),
      .push_data(small_push_data),
      .full     (small_full),
      .pop      (small_pop),
      .pop_data (small_pop_data),
      .empty    (small_empty),
      .count    (small_count)
  );

  pb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(LARGE_DEPTH)
  ) u_large_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (large_push),
      .push_data(large_push_data),
      .full     (large_full),
      .pop      (large_pop),
      .pop_data (large_pop_data),
      .empty    (large_empty),
      .count    (large_count)
  );

  pb_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

endmodule
