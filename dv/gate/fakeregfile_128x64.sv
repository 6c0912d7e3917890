// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 register file
// ============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[128];

  // Write port
  always_ff @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= wdata_in & wmask_in | mem[waddr_in] & ~wmask_in;
    end
  end

  // Read port. A read of the word written at the same edge returns X, as in
  // the RTL model, because the macro leaves it undefined.
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in === 1'b1 && raddr_in === waddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  // Control checks. The clock rises from X at time zero, before the reset
  // has reached the macro controls, so checks start at the first falling edge.
  logic checking = 1'b0;

  always @(negedge rclk) checking <= 1'b1;

  always_ff @(posedge rclk) begin
    if (checking) begin
      assert (!$isunknown({ren_in, wen_in}))
      else $error("%m: X on ren_in or wen_in");
      if (ren_in === 1'b1) begin
        assert (!$isunknown(raddr_in))
        else $error("%m: X on raddr_in while ren_in is high");
      end
      if (wen_in === 1'b1) begin
        assert (!$isunknown(waddr_in))
        else $error("%m: X on waddr_in while wen_in is high");
      end
      if (ren_in === 1'b1 && wen_in === 1'b1) begin
        assert (raddr_in !== waddr_in)
        else $error("%m: read and write of word %0d at the same edge", raddr_in);
      end
    end
  end

endmodule
