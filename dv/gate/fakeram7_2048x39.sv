// ============================================================================
// fakeram7_2048x39.sv : simulation model of the 2,048 x 39 macro
// ============================================================================

module fakeram7_2048x39 (
    input  logic        clk,
    output logic [38:0] rd_out,
    input  logic        we_in,
    input  logic        ce_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in
);

  logic [38:0] mem[2048];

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
