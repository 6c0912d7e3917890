// ============================================================================
// mesh_credit_harness.sv : mesh link credit loop proof
// ============================================================================

module mesh_credit_harness
  import pb_mesh_pkg::*;
(
    input logic clk,

    // Resets of the sending and the receiving router
    input logic sender_reset,
    input logic receiver_reset,

    // Sender's switch and registers
    input logic          switch_output_valid,
    input pb_mesh_flit_t switch_output_flit,
    input logic          sender_flush,

    // Receiver's switch, barrier and registers
    input logic [NUM_PORTS-1:0] switch_input_gnt,
    input logic [   STEP_W-1:0] barrier_step,
    input logic                 barrier_input_release,
    input logic                 receiver_flush,
    input logic                 receiver_row
);

  localparam int unsigned MeshX = 2;
  localparam int unsigned MeshY = 2;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned CountW = $clog2(LINK_DEPTH + 1) + 2;

  // ==========================================================================
  // Resets
  // ==========================================================================
  // Reset rule: both routers start in reset, and every pulse lasts at least
  // 4 cycles
  logic       started_q = 1'b0;
  logic [2:0] sender_low_q = '0;
  logic [2:0] receiver_low_q = '0;
  logic       sender_rst_n;
  logic       receiver_rst_n;

  assign sender_rst_n   = started_q && !sender_reset;
  assign receiver_rst_n = started_q && !receiver_reset;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    if (sender_rst_n) sender_low_q <= '0;
    else if (sender_low_q != 3'(ResetCycles)) sender_low_q <= sender_low_q + 1'b1;
    if (receiver_rst_n) receiver_low_q <= '0;
    else if (receiver_low_q != 3'(ResetCycles)) receiver_low_q <= receiver_low_q + 1'b1;
  end

  always_comb begin
    if (!started_q) assume (sender_reset && receiver_reset);
    if (sender_low_q != '0 && sender_low_q < 3'(ResetCycles)) assume (sender_reset);
    if (receiver_low_q != '0 && receiver_low_q < 3'(ResetCycles)) assume (receiver_reset);
  end

  // ==========================================================================
  // Sender
  // ==========================================================================
  logic          output_switch_ready;
  logic          link_valid;
  pb_mesh_flit_t link_flit;
  logic          link_credit;
  logic          sender_live;
  logic          receiver_live_q;
  logic          output_regs_flit;
  logic          output_regs_marker;
  logic          output_regs_live;
  logic          output_idle;

  // Switch rule: an output is granted only while it is ready
  always_comb begin
    if (!output_switch_ready) assume (!switch_output_valid);
  end

  pb_mesh_output u_output (
      .clk                (clk),
      .rst_n              (sender_rst_n),
      .switch_output_edge (1'b0),
      .switch_output_valid(switch_output_valid),
      .switch_output_flit (switch_output_flit),
      .output_switch_ready(output_switch_ready),
      .link_tx_valid      (link_valid),
      .link_tx_flit       (link_flit),
      .link_tx_credit     (link_credit),
      .link_live_in       (receiver_live_q),
      .link_live_out      (sender_live),
      .regs_ctrl_flush    (sender_flush),
      .output_regs_flit   (output_regs_flit),
      .output_regs_marker (output_regs_marker),
      .output_regs_live   (output_regs_live),
      .output_idle        (output_idle)
  );

  // ==========================================================================
  // Receiver
  // ==========================================================================
  // The receiver sits at (1, y) of a 2 by 2 mesh and takes the link on its
  // west port.
  logic          [NUM_PORTS-1:0][MESH_TILES-1:0] region;
  logic                                          input_inject_ready;
  logic                                          input_switch_valid;
  logic          [NUM_PORTS-1:0]                 input_switch_req;
  pb_mesh_flit_t                                 input_switch_flit;
  logic                                          input_barrier_seen;
  logic                                          input_barrier_take;
  logic                                          input_regs_err_route;
  logic                                          input_regs_err_barrier_step;
  logic                                          input_regs_drop;
  logic                                          input_idle;

  always_comb begin
    region = '0;
    for (int t = 0; t < MeshX * MeshY; t++) begin
      if (t % MeshX == 0) region[PORT_WEST][t] = 1'b1;
      else if (t / MeshX > int'(receiver_row)) region[PORT_NORTH][t] = 1'b1;
      else if (t / MeshX < int'(receiver_row)) region[PORT_SOUTH][t] = 1'b1;
      else region[PORT_LOCAL][t] = 1'b1;
    end
  end

  // Edges rule: the position is a strap
  always_ff @(posedge clk) begin
    if (started_q) assume (receiver_row == $past(receiver_row));
  end

  // Switch rule: only a valid head is granted, for outputs it still requests
  always_comb begin
    assume ((switch_input_gnt & ~input_switch_req) == '0);
    if (!input_switch_valid) assume (switch_input_gnt == '0);
  end

  // The receiving router's own live level, towards the sender
  always_ff @(posedge clk or negedge receiver_rst_n) begin
    if (!receiver_rst_n) receiver_live_q <= 1'b0;
    else receiver_live_q <= 1'b1;
  end

  pb_mesh_input #(
      .MESH_X(MeshX),
      .MESH_Y(MeshY),
      .PORT  (PORT_WEST)
  ) u_input (
      .clk                        (clk),
      .rst_n                      (receiver_rst_n),
      .switch_input_edge          (1'b0),
      .link_rx_valid              (link_valid),
      .link_rx_flit               (link_flit),
      .link_rx_credit             (link_credit),
      .link_live_in               (sender_live),
      .inject_input_valid         (1'b0),
      .inject_input_flit          ('0),
      .input_inject_ready         (input_inject_ready),
      .switch_region              (region),
      .input_switch_valid         (input_switch_valid),
      .input_switch_req           (input_switch_req),
      .input_switch_flit          (input_switch_flit),
      .switch_input_gnt           (switch_input_gnt),
      .barrier_step               (barrier_step),
      .barrier_input_release      (barrier_input_release),
      .input_barrier_seen         (input_barrier_seen),
      .input_barrier_take         (input_barrier_take),
      .regs_ctrl_flush            (receiver_flush),
      .input_regs_err_route       (input_regs_err_route),
      .input_regs_err_barrier_step(input_regs_err_barrier_step),
      .input_regs_drop            (input_regs_drop),
      .input_idle                 (input_idle)
  );

  // ==========================================================================
  // Credit properties
  // ==========================================================================
  logic [CREDIT_W-1:0] credit_count;
  logic                send;
  logic [  CountW-1:0] occupancy;
  logic [  CountW-1:0] held;
  logic                link_up;

  assign credit_count = u_output.credit_count_q;
  assign send = u_output.send;
  assign occupancy = CountW'(u_input.head_filled_q) + CountW'(u_input.store_count_q);

  // Every credit of the link is in the counter, on the wire, in the receiver
  // or on its way back
  assign held = CountW'(credit_count) + CountW'(link_valid) + CountW'(u_input.rx_valid_q)
              + occupancy + CountW'(link_credit) + CountW'(u_output.credit_q);

  assign link_up = sender_rst_n && receiver_rst_n && u_output.live_q && u_input.g_link_side.live_q;

  a_counter_range :
  assert property (@(posedge clk) !sender_rst_n || credit_count <= CREDIT_W'(LINK_DEPTH));

  a_send_has_credit :
  assert property (@(posedge clk) !sender_rst_n || !send || credit_count != '0);

  a_no_write_when_full :
  assert property (@(posedge clk) !receiver_rst_n || !u_input.write_valid
      || occupancy < CountW'(LINK_DEPTH));

  a_occupancy_range :
  assert property (@(posedge clk) !receiver_rst_n || occupancy <= CountW'(LINK_DEPTH));

  a_credits_kept :
  assert property (@(posedge clk) !link_up || held == CountW'(LINK_DEPTH));

  // ==========================================================================
  // Covers
  // ==========================================================================
  c_last_credit :
  cover property (@(posedge clk) sender_rst_n && send && credit_count == CREDIT_W'(1));

  c_counter_empty :
  cover property (@(posedge clk) sender_rst_n && credit_count == '0 && u_output.credit_q);

  c_buffer_full :
  cover property (@(posedge clk) receiver_rst_n && occupancy == CountW'(LINK_DEPTH));

  // A send after a later reset of the receiver
  logic receiver_up_q = 1'b0;
  logic receiver_was_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    if (receiver_rst_n) receiver_up_q <= 1'b1;
    if (receiver_up_q && receiver_reset) receiver_was_reset_q <= 1'b1;
  end

  c_send_after_reset :
  cover property (@(posedge clk) sender_rst_n && send && receiver_was_reset_q);

endmodule
