// ============================================================================
// pb_gate_sp_ram.sv : single-port macro model for netlist simulation
// ============================================================================

module pb_gate_sp_ram #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    output logic [ WIDTH-1:0] rd_out,
    input  logic              we_in,
    input  logic              ce_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in
);

  logic [WIDTH-1:0] mem[WORDS];

  // Read data is valid only in the cycle after a read, as in the RTL model
  always_ff @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  // Control checks. The clock rises from X at time zero, before the reset
  // has reached the macro controls, so checks start at the first falling edge.
  logic checking = 1'b0;

  always @(negedge clk) checking <= 1'b1;

  always_ff @(posedge clk) begin
    if (checking) begin
      assert (!$isunknown(ce_in))
      else $error("%m: X on ce_in");
      if (ce_in === 1'b1) begin
        assert (!$isunknown({we_in, addr_in}))
        else $error("%m: X on we_in or addr_in while ce_in is high");
      end
    end
  end

endmodule
