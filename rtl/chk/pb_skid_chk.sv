// ============================================================================
// pb_skid_chk.sv : assertions for pb_skid
// ============================================================================

// disable iff reads rst_n on the clock, which Verilator takes for a
// synchronous use of an asynchronous reset
// verilator lint_off SYNCASYNCNET
module pb_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic       in_fire;
  logic       out_fire;
  logic [1:0] held_q;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;

  // Beats held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else if (in_fire != out_fire) held_q <= in_fire ? held_q + 2'd1 : held_q - 2'd1;
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  a_held_range :
  assert property (held_q <= 2'd2);

  a_out_valid_when_held :
  assert property (out_valid == (held_q != 2'd0));

  a_in_ready_when_room :
  assert property (in_ready == (held_q != 2'd2));

  // ==========================================================================
  // Output stability
  // ==========================================================================
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

  // Sampled rst_n, for a reset released on a clock edge, and case equality,
  // because a user may pass fields it leaves undefined
  a_pass_through :
  assert property (rst_n && in_fire && held_q == 2'd0 |=> out_data === $past(in_data));

endmodule
