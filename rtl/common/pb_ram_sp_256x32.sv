// ============================================================================
// pb_ram_sp_256x32.sv : single-port RAM, 256 x 32
// ============================================================================

module pb_ram_sp_256x32 #(
    localparam int unsigned WORDS  = 256,
    localparam int unsigned DATA_W = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [DATA_W-1:0] wdata,
    output logic [DATA_W-1:0] rdata
);

`ifdef PB_MACROS

  fakeram7_256x32 u_macro (
      .clk    (clk),
      .ce_in  (ce),
      .we_in  (we),
      .addr_in(addr),
      .wd_in  (wdata),
      .rd_out (rdata)
  );

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================
  logic [DATA_W-1:0] mem[WORDS];

  // Read data is defined only in the cycle after a read. A write cycle or an
  // idle cycle leaves X on rdata, because the macro does not define it.
  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
        rdata     <= 'x;
      end else begin
        rdata <= mem[addr];
      end
    end else begin
      rdata <= 'x;
    end
  end

  // Control checks
  always_ff @(posedge clk) begin
    if (ce === 1'b1) begin
      assert (!$isunknown({we, addr}))
      else $error("%m: X on we or addr while ce is high");
    end
  end

`endif

endmodule
