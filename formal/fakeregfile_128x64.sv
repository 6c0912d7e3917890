// ============================================================================
// fakeregfile_128x64.sv : free-read model of the 1R1W macro
// ============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  // Only the words of a small bank are modelled, as flops, and the address
  // bits above them must stay zero
  localparam int unsigned ModelWords = 4;
  localparam int unsigned ModelAddrW = $clog2(ModelWords);

  logic [ModelWords-1:0][63:0] words_q;

  always_comb begin
    assert (!ren_in || raddr_in[6:ModelAddrW] == '0);
    assert (!wen_in || waddr_in[6:ModelAddrW] == '0);
  end

  // Left undriven, so the proof takes any value where the macro leaves the
  // read undefined
  logic [63:0] undefined;

  always_ff @(posedge wclk) begin
    for (int w = 0; w < ModelWords; w++) begin
      if (wen_in && waddr_in[ModelAddrW-1:0] == ModelAddrW'(w)) begin
        words_q[w] <= (wdata_in & wmask_in) | (words_q[w] & ~wmask_in);
      end
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && raddr_in == waddr_in)) rdata_out <= words_q[raddr_in[ModelAddrW-1:0]];
    else rdata_out <= undefined;
  end

endmodule
