// ============================================================================
// pb_ram_1r1w_128x64.sv : one-read one-write RAM, 128 x 64
// ============================================================================

module pb_ram_1r1w_128x64 #(
    localparam int unsigned WORDS  = 128,
    localparam int unsigned DATA_W = 64,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [DATA_W-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [DATA_W-1:0] wdata
);

`ifdef PB_MACROS

  fakeregfile_128x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (re),
      .raddr_in (raddr),
      .rdata_out(rdata),
      .wen_in   (we),
      .waddr_in (waddr),
      .wdata_in (wdata),
      .wmask_in ({DATA_W{1'b1}})
  );

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================
  logic [DATA_W-1:0] mem[WORDS];

  // Write port
  always_ff @(posedge clk) begin
    if (we) mem[waddr] <= wdata;
  end

  // Read port. A read of the word being written in the same cycle returns X,
  // because the macro leaves that case undefined. An idle read port also
  // leaves X on rdata.
  always_ff @(posedge clk) begin
    if (re && !(we && raddr == waddr)) rdata <= mem[raddr];
    else rdata <= 'x;
  end

  // Control checks
  always_ff @(posedge clk) begin
    if (re === 1'b1) begin
      assert (!$isunknown(raddr))
      else $error("%m: X on raddr while re is high");
    end
    if (we === 1'b1) begin
      assert (!$isunknown(waddr))
      else $error("%m: X on waddr while we is high");
    end
    if (re === 1'b1 && we === 1'b1) begin
      assert (raddr !== waddr)
      else $error("%m: read and write of word %0d in the same cycle", raddr);
    end
  end

`endif

endmodule
