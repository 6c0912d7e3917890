// ============================================================================
// pb_fifo_chk.sv : assertions for pb_fifo
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Rules that expect the FIFO to act on a push or pop also take the sampled
  // rst_n. Where the system releases reset on a clock edge, disable iff sees
  // rst_n high at that edge while the FIFO still holds in reset.

  // ==========================================================================
  // Handshake
  // ==========================================================================
  a_no_push_when_full :
  assert property (full |-> !push);

  a_no_pop_when_empty :
  assert property (empty |-> !pop);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_count_range :
  assert property (count <= COUNT_W'(DEPTH));

  a_full_flag :
  assert property (full == (count == COUNT_W'(DEPTH)));

  a_empty_flag :
  assert property (empty == (count == '0));

  a_count_up :
  assert property (rst_n && push && !pop |=> count == $past(count) + COUNT_W'(1));

  a_count_down :
  assert property (rst_n && pop && !push |=> count == $past(count) - COUNT_W'(1));

  a_count_hold :
  assert property (push == pop |=> $stable(count));

  // ==========================================================================
  // Data
  // ==========================================================================
  a_head_stable :
  assert property (!empty && !pop |=> $stable(pop_data));

  // Case equality, because a user may push fields it leaves undefined
  a_push_to_empty :
  assert property (rst_n && push && empty |=> pop_data === $past(push_data));

endmodule
