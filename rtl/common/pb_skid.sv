// ============================================================================
// pb_skid.sv : two-entry skid buffer, registered both ways
// ============================================================================

module pb_skid #(
    parameter int unsigned WIDTH = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             main_valid_q;
  logic [WIDTH-1:0] main_data_q;
  logic             spare_valid_q;
  logic [WIDTH-1:0] spare_data_q;

  logic             in_fire;
  logic             main_free;
  logic             main_load;
  logic             spare_load;

  // ==========================================================================
  // Control
  // ==========================================================================
  // The spare entry catches a beat taken while the output stalls, so in_ready
  // only has to look at the spare register.
  assign in_fire    = in_valid && in_ready;
  assign main_free  = !main_valid_q || out_ready;
  assign main_load  = main_free && (spare_valid_q || in_fire);
  assign spare_load = in_fire && !main_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (main_free) main_valid_q <= spare_valid_q || in_fire;
      if (spare_load) spare_valid_q <= 1'b1;
      else if (main_free) spare_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Data
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (main_load) main_data_q <= spare_valid_q ? spare_data_q : in_data;
    if (spare_load) spare_data_q <= in_data;
  end

  assign in_ready  = !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
