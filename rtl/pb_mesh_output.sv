// ============================================================================
// pb_mesh_output.sv : link output register and credit counter
// ============================================================================

module pb_mesh_output
  import pb_mesh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Switch
    input  logic          switch_output_edge,
    input  logic          switch_output_valid,
    input  pb_mesh_flit_t switch_output_flit,
    output logic          output_switch_ready,

    // Link
    output logic          link_tx_valid,
    output pb_mesh_flit_t link_tx_flit,
    input  logic          link_tx_credit,
    input  logic          link_live_in,
    output logic          link_live_out,

    // Registers
    input  logic regs_ctrl_flush,
    output logic output_regs_flit,
    output logic output_regs_marker,
    output logic output_regs_live,
    output logic output_idle
);

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                         live_out_q;
  logic                         live_q;
  logic                         credit_q;
  logic          [CREDIT_W-1:0] credit_count_q;
  logic          [CREDIT_W-1:0] credit_count_next;
  logic                         credit_count_en;
  logic                         ready_q;
  logic                         ready_next;
  logic                         send;
  logic                         tx_valid_q;
  logic                         tx_valid_next;
  pb_mesh_flit_t                tx_flit_q;

  // ==========================================================================
  // Live levels and credit input
  // ==========================================================================
  // A credit pulse is taken only while the receiver was already seen live,
  // so one that arrives in the first cycle after this router's reset is not
  // counted on top of the full counter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_out_q <= 1'b0;
    else if (!live_out_q) live_out_q <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= 1'b0;
      credit_q <= 1'b0;
    end else begin
      live_q   <= link_live_in;
      credit_q <= link_tx_credit && live_q;
    end
  end

  assign link_live_out    = live_out_q;
  assign output_regs_live = live_q;

  // ==========================================================================
  // Credit counter
  // ==========================================================================
  // Ready is set from the FLUSH flop, so it falls one cycle after FLUSH
  // rises. Only a marker can be granted in that cycle, because the inputs
  // offer nothing under FLUSH, and it is dropped here with its credit.
  assign send = switch_output_valid && !regs_ctrl_flush;

  // Held full while the receiver is not live, so credits in flight from
  // before its reset are ignored, and on an edge, which takes no credits
  always_comb begin
    credit_count_next = credit_count_q;
    if (!live_q || switch_output_edge) begin
      credit_count_next = CREDIT_W'(LINK_DEPTH);
    end else begin
      if (send && !credit_q) credit_count_next = credit_count_q - 1'b1;
      if (credit_q && !send) credit_count_next = credit_count_q + 1'b1;
    end
  end

  assign credit_count_en = !live_q || switch_output_edge || (send != credit_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) credit_count_q <= CREDIT_W'(LINK_DEPTH);
    else if (credit_count_en) credit_count_q <= credit_count_next;
  end

  // ==========================================================================
  // Ready
  // ==========================================================================
  // link_live_in is the next registered live level. The edge flags are loaded
  // in the first cycle after reset, so ready waits for live_out_q.
  assign ready_next = credit_count_next != '0 && link_live_in && live_out_q && !switch_output_edge
                    && !regs_ctrl_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= ready_next;
  end

  assign output_switch_ready = ready_q;

  // ==========================================================================
  // Output register
  // ==========================================================================
  // A flit granted in the last cycle before the registered live level falls
  // is dropped, so nothing goes out while that level is low.
  assign tx_valid_next = send && link_live_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tx_valid_q <= 1'b0;
    else tx_valid_q <= tx_valid_next;
  end

  always_ff @(posedge clk) begin
    if (send) tx_flit_q <= switch_output_flit;
  end

  assign link_tx_valid = tx_valid_q;
  assign link_tx_flit = tx_flit_q;

  // ==========================================================================
  // Status
  // ==========================================================================
  // The counter pulses are decoded from the output register itself
  assign output_regs_flit = tx_valid_q && tx_flit_q.kind == FLIT_EVENT;
  assign output_regs_marker = tx_valid_q && tx_flit_q.kind == FLIT_MARKER;
  assign output_idle = !tx_valid_q
                     && (credit_count_q == CREDIT_W'(LINK_DEPTH) || !live_q || switch_output_edge);

endmodule
