// ============================================================================
// pb_table_port_arb.sv : table owner arbiter and read return routing
// ============================================================================

module pb_table_port_arb #(
    parameter int unsigned PORTS        = 1,
    parameter int unsigned ADDR_W       = 8,
    parameter int unsigned DATA_W       = 8,
    parameter int unsigned TAG_W        = 3,
    parameter int unsigned RETURN_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic block,

    // Read engine
    input  logic              rd_req,
    input  logic [ADDR_W-1:0] rd_addr,
    input  logic [ PORTS-1:0] rd_lanes,
    input  logic [ TAG_W-1:0] rd_tag,
    output logic [ PORTS-1:0] rd_gnt,
    output logic [ PORTS-1:0] rd_rvalid,
    output logic [ TAG_W-1:0] rd_rtag  [PORTS],

    // Write engine
    input  logic              wr_req,
    input  logic              wr_we,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [DATA_W-1:0] wr_wdata,
    input  logic [ PORTS-1:0] wr_lanes,
    output logic [ PORTS-1:0] wr_gnt,
    output logic [ PORTS-1:0] wr_rvalid,

    // Table owner
    output logic [ PORTS-1:0] owner_req,
    output logic              owner_we,
    output logic [ADDR_W-1:0] owner_addr,
    output logic [DATA_W-1:0] owner_wdata,
    input  logic [ PORTS-1:0] owner_gnt,
    input  logic [ PORTS-1:0] owner_rvalid
);

  // ==========================================================================
  // Engine select
  // ==========================================================================
  // The choice is locked while a request waits, because the owner sees one
  // request held until its grant.
  logic             lock_q;
  logic             lock_wr_q;
  logic             prefer_wr_q;

  logic             sel_wr;
  logic             sel_req;
  logic [PORTS-1:0] sel_lanes;
  logic [PORTS-1:0] granted;
  logic             sel_done;

  always_comb begin
    if (lock_q) sel_wr = lock_wr_q;
    else sel_wr = wr_req && (!rd_req || prefer_wr_q);
  end

  assign sel_req   = sel_wr ? wr_req : rd_req;
  assign sel_lanes = sel_wr ? wr_lanes : rd_lanes;
  assign granted   = owner_gnt & owner_req;
  assign sel_done  = sel_req && !block && ((sel_lanes & ~granted) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q      <= 1'b0;
      lock_wr_q   <= 1'b0;
      prefer_wr_q <= 1'b0;
    end else begin
      lock_q    <= sel_req && !sel_done;
      lock_wr_q <= sel_wr;
      if (sel_done) prefer_wr_q <= !sel_wr;
    end
  end

  // Address and data are zero while nothing is asked, so the queue heads
  // behind them never show the owners unknown values after reset.
  assign owner_req   = sel_lanes & {PORTS{sel_req && !block}};
  assign owner_we    = sel_req && sel_wr && wr_we;
  assign owner_addr  = sel_req ? (sel_wr ? wr_addr : rd_addr) : '0;
  assign owner_wdata = (sel_req && sel_wr) ? wr_wdata : '0;

  assign rd_gnt = sel_wr ? '0 : granted;
  assign wr_gnt = sel_wr ? granted : '0;

  // ==========================================================================
  // Read return routing
  // ==========================================================================
  // Each owner port returns read data in grant order, so a FIFO of engine and
  // tag per port names the destination of every return.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic                              ret_push;
    logic [                   TAG_W:0] ret_head;

    // Occupancy is checked by the FIFO's own checker
    /* verilator lint_off UNUSEDSIGNAL */
    logic                              ret_full;
    logic                              ret_empty;
    logic [$clog2(RETURN_DEPTH+1)-1:0] ret_count;
    /* verilator lint_on UNUSEDSIGNAL */

    assign ret_push = granted[p] && !owner_we;

    pb_fifo #(
        .WIDTH(TAG_W + 1),
        .DEPTH(RETURN_DEPTH)
    ) u_return_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (ret_push),
        .push_data({sel_wr, sel_wr ? TAG_W'(0) : rd_tag}),
        .full     (ret_full),
        .pop      (owner_rvalid[p]),
        .pop_data (ret_head),
        .empty    (ret_empty),
        .count    (ret_count)
    );

    assign rd_rvalid[p] = owner_rvalid[p] && !ret_head[TAG_W];
    assign wr_rvalid[p] = owner_rvalid[p] && ret_head[TAG_W];
    assign rd_rtag[p]   = ret_head[TAG_W-1:0];
  end

endmodule
