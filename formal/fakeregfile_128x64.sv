// ============================================================================
// fakeregfile_128x64.sv : one-word model of the 1R1W macro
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

  // Only the word of the proof's ghost location is kept. A read of any other
  // word, or of a word written in the same cycle, returns a free value.
  logic [ 6:0] kept_addr;
  logic [63:0] kept_q;
  logic [63:0] undefined;

  assign kept_addr = 7'(accumulate_harness.ghost_word);

  always_ff @(posedge wclk) begin
    if (wen_in && waddr_in == kept_addr) kept_q <= (wdata_in & wmask_in) | (kept_q & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in && raddr_in == kept_addr && !(wen_in && waddr_in == raddr_in)) rdata_out <= kept_q;
    else rdata_out <= undefined;
  end

endmodule
