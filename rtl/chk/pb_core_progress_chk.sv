// ============================================================================
// pb_core_progress_chk.sv : bounded progress at the table and register ports
// ============================================================================

module pb_core_progress_chk #(
    parameter int unsigned MAX_WAIT = 4096
) (
    input logic clk,
    input logic rst_n,

    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input logic s_axi_wlast,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,
    input logic s_axi_rready,
    input logic s_axi_rlast,

    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pready
);

  localparam int unsigned WaitW = $clog2(MAX_WAIT + 1);
  localparam int unsigned OutstandingW = 16;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Outstanding responses
  // ==========================================================================
  logic [OutstandingW-1:0] write_open_q;
  logic [OutstandingW-1:0] read_open_q;
  logic                    write_closed;
  logic                    write_answered;
  logic                    read_opened;
  logic                    read_answered;

  assign write_closed   = s_axi_wvalid && s_axi_wready && s_axi_wlast;
  assign write_answered = s_axi_bvalid && s_axi_bready;
  assign read_opened    = s_axi_arvalid && s_axi_arready;
  assign read_answered  = s_axi_rvalid && s_axi_rready && s_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q <= '0;
      read_open_q  <= '0;
    end else begin
      write_open_q <= write_open_q + OutstandingW'(write_closed) - OutstandingW'(write_answered);
      read_open_q  <= read_open_q + OutstandingW'(read_opened) - OutstandingW'(read_answered);
    end
  end

  // ==========================================================================
  // Wait counters
  // ==========================================================================
  // Each counter runs while the block holds a transfer or a response back.
  // The longest legal wait is a neuron state access across a whole phase.
  localparam int unsigned NumWaits = 6;

  logic [NumWaits-1:0] waiting;
  logic [   WaitW-1:0] wait_q  [NumWaits];

  assign waiting[0] = s_axi_awvalid && !s_axi_awready;
  assign waiting[1] = s_axi_wvalid && !s_axi_wready;
  assign waiting[2] = s_axi_arvalid && !s_axi_arready;
  assign waiting[3] = (write_open_q != '0) && !s_axi_bvalid;
  assign waiting[4] = (read_open_q != '0) && !s_axi_rvalid;
  assign waiting[5] = s_apb_psel && s_apb_penable && !s_apb_pready;

  for (genvar i = 0; i < NumWaits; i++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) wait_q[i] <= '0;
      else if (!waiting[i]) wait_q[i] <= '0;
      else if (wait_q[i] != WaitW'(MAX_WAIT)) wait_q[i] <= wait_q[i] + 1'b1;
    end

    a_bounded_wait :
    assert property (wait_q[i] != WaitW'(MAX_WAIT))
    else $error("port %0d held for %0d cycles", i, MAX_WAIT);
  end

endmodule
