// ============================================================================
// accumulate_values.sv : ghost charge against the ring bank
// ============================================================================

module accumulate_values
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic signed [CHARGE_W-1:0] stored_slot,
    input logic signed [CHARGE_W-1:0] stored_stage,
    input logic signed [CHARGE_W-1:0] ghost_slot,
    input logic signed [CHARGE_W-1:0] ghost_stage,
    input logic signed [CHARGE_W-1:0] ghost_stage_next,

    input logic                       clear_hands,
    input logic signed [CHARGE_W-1:0] clear_charge,
    input logic                       read_returns,
    input logic signed [CHARGE_W-1:0] read_charge,

    // Ghost word in flight
    input logic                       base_held,
    input logic signed [CHARGE_W-1:0] base_charge,
    input logic signed [CHARGE_W-1:0] base_expect,
    input logic                       result_held,
    input logic signed [CHARGE_W-1:0] result_charge,
    input logic signed [CHARGE_W-1:0] result_expect,
    input logic                       moved_s3_held,
    input logic signed [CHARGE_W-1:0] moved_s3_charge,
    input logic                       moved_s4_held,
    input logic signed [CHARGE_W-1:0] moved_s4_charge
);

  // Sums
  a_ghost_slot :
  assert property (@(posedge clk) !rst_n || stored_slot == ghost_slot);

  a_ghost_stage :
  assert property (@(posedge clk) !rst_n || stored_stage == ghost_stage);

  a_clear_hands_ghost :
  assert property (@(posedge clk) !rst_n || !clear_hands || clear_charge == ghost_slot);

  a_read_returns_ghost :
  assert property (@(posedge clk) !rst_n || !read_returns || read_charge == ghost_slot);

  // Forwarded operands: the S3 base is the charge after every older write,
  // the S4 result adds the group, and a Clear carries the stage charge
  a_base_forwarded :
  assert property (@(posedge clk) !rst_n || !base_held || base_charge == base_expect);

  a_result_added :
  assert property (@(posedge clk) !rst_n || !result_held || result_charge == result_expect);

  a_moved_forwarded :
  assert property (@(posedge clk) !rst_n || !moved_s3_held || moved_s3_charge == ghost_stage_next);

  a_moved_written :
  assert property (@(posedge clk) !rst_n || !moved_s4_held || moved_s4_charge == ghost_stage);

endmodule
