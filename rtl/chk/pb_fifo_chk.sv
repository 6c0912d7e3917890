// ============================================================================
// pb_fifo_chk.sv : assertions for pb_fifo
// ============================================================================

module pb_fifo_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] push_data,
    input logic               full,
    input logic               pop,
    input logic [  WIDTH-1:0] pop_data,
    input logic               empty,
    input logic [COUNT_W-1:0] count
);

  // ==========================================================================
  // Handshake
  // ==========================================================================
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push);

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop);

  a_push_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(push_data));

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0));

  a_count_up :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + COUNT_W'(1));

  a_count_down :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - COUNT_W'(1));

  a_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> $stable(count));

  // ==========================================================================
  // Data
  // ==========================================================================
  a_head_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !empty && !pop |=> $stable(pop_data));

  a_push_to_empty :
  assert property (@(posedge clk) disable iff (!rst_n) push && empty |=> pop_data == $past(
      push_data
  ));

endmodule
