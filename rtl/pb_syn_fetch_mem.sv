// ============================================================================
// pb_syn_fetch_mem.sv : synapse row banks and table-port access
// ============================================================================

module pb_syn_fetch_mem
  import pb_pkg::*;
#(
    localparam int unsigned ROW_BANKS  = 2,
    localparam int unsigned BANK_ROW_W = SYN_ROW_W - 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [ ROW_BANKS-1:0] req_mem_read_s0,
    input  logic [BANK_ROW_W-1:0] req_mem_addr_s0 [ROW_BANKS],
    output logic [ ROW_BANKS-1:0] mem_req_block_s0,

    output logic [SYN_ROW_BITS-1:0] mem_pack_rdata_s1[ROW_BANKS],

    input  logic                    tport_syn_req,
    input  logic                    tport_syn_we,
    input  logic [   SYN_ROW_W-1:0] tport_syn_addr,
    input  logic [SYN_ROW_BITS-1:0] tport_syn_wdata,
    output logic                    syn_tport_gnt,
    output logic                    syn_tport_rvalid,
    output logic [SYN_ROW_BITS-1:0] syn_tport_rdata
);

  // ==========================================================================
  // Macro geometry
  // ==========================================================================
  // A row bank is DEPTHS macros deep and SLICES macros wide. Each macro holds
  // 32 bits of the row, and its top seven bits are written as zero.
  localparam int unsigned MACRO_WORDS = 2048;
  localparam int unsigned MACRO_AW = $clog2(MACRO_WORDS);
  localparam int unsigned MACRO_W = 39;
  localparam int unsigned SLICES = 3;
  localparam int unsigned SLICE_W = SYN_ROW_BITS / SLICES;
  localparam int unsigned BANK_ROWS = 2 ** BANK_ROW_W;
  localparam int unsigned DEPTHS = (BANK_ROWS + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned DEPTH_W = (DEPTHS > 1) ? $clog2(DEPTHS) : 1;

  // Cycles a held table-port request can be refused in a row
  localparam int unsigned TPORT_REFUSALS = 7;
  localparam int unsigned REFUSAL_W = $clog2(TPORT_REFUSALS + 1);

  // ==========================================================================
  // Bank arbitration
  // ==========================================================================
  // Row reads of the datapath win. A table-port request refused seven times
  // blocks the datapath from its bank in the next cycle, which is then
  // granted.
  logic [ ROW_BANKS-1:0] tport_hit_s0;
  logic [ ROW_BANKS-1:0] tport_gnt_s0;
  logic [ ROW_BANKS-1:0] bank_access_s0;
  logic [ ROW_BANKS-1:0] bank_write_s0;
  logic [BANK_ROW_W-1:0] bank_addr_s0   [ROW_BANKS];
  logic [   DEPTH_W-1:0] bank_depth_s0  [ROW_BANKS];
  logic [ REFUSAL_W-1:0] tport_refusals [ROW_BANKS];

  for (genvar bank = 0; bank < ROW_BANKS; bank++) begin : g_arb
    assign tport_hit_s0[bank] = tport_syn_req && (tport_syn_addr[0] == bank[0]);
    assign tport_gnt_s0[bank] = tport_hit_s0[bank] && !req_mem_read_s0[bank];
    assign bank_access_s0[bank] = req_mem_read_s0[bank] || tport_gnt_s0[bank];
    assign bank_write_s0[bank] = tport_gnt_s0[bank] && tport_syn_we;
    assign bank_addr_s0[bank]   = req_mem_read_s0[bank] ? req_mem_addr_s0[bank]
                                                        : tport_syn_addr[SYN_ROW_W-1:1];

    if (DEPTHS > 1) begin : g_deep
      assign bank_depth_s0[bank] = bank_addr_s0[bank][BANK_ROW_W-1:MACRO_AW];
    end else begin : g_shallow
      assign bank_depth_s0[bank] = '0;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tport_refusals[bank]   <= '0;
        mem_req_block_s0[bank] <= 1'b0;
      end else begin
        if (tport_hit_s0[bank] && !tport_gnt_s0[bank]) begin
          tport_refusals[bank] <= tport_refusals[bank] + 1'b1;
        end else begin
          tport_refusals[bank] <= '0;
        end
        mem_req_block_s0[bank] <= tport_hit_s0[bank] && !tport_gnt_s0[bank]
            && (tport_refusals[bank] == REFUSAL_W'(TPORT_REFUSALS - 1));
      end
    end
  end

  assign syn_tport_gnt = |tport_gnt_s0;

  // ==========================================================================
  // Macros
  // ==========================================================================
  logic [DEPTH_W-1:0] bank_depth_s1 [ROW_BANKS];
  logic [MACRO_W-1:0] macro_rdata_s1[ROW_BANKS] [DEPTHS][SLICES];

  for (genvar bank = 0; bank < ROW_BANKS; bank++) begin : g_bank
    always_ff @(posedge clk) begin
      if (bank_access_s0[bank]) begin
        bank_depth_s1[bank] <= bank_depth_s0[bank];
      end
    end

    for (genvar depth = 0; depth < DEPTHS; depth++) begin : g_depth
      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        pb_ram_sp_2048x39 u_ram (
            .clk  (clk),
            .ce   (bank_access_s0[bank] && (bank_depth_s0[bank] == DEPTH_W'(depth))),
            .we   (bank_write_s0[bank]),
            .addr (MACRO_AW'(bank_addr_s0[bank])),
            .wdata(MACRO_W'(tport_syn_wdata[slice*SLICE_W+:SLICE_W])),
            .rdata(macro_rdata_s1[bank][depth][slice])
        );
      end
    end

    // The top seven bits of every macro word carry nothing
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MACRO_W-1:0] depth_rdata_s1[SLICES];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_read
      assign depth_rdata_s1[slice] = macro_rdata_s1[bank][bank_depth_s1[bank]][slice];
      assign mem_pack_rdata_s1[bank][slice*SLICE_W+:SLICE_W] = depth_rdata_s1[slice][SLICE_W-1:0];
    end
  end

  // ==========================================================================
  // Table-port read data
  // ==========================================================================
  logic tport_read_s1;
  logic tport_bank_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tport_read_s1    <= 1'b0;
      syn_tport_rvalid <= 1'b0;
    end else begin
      tport_read_s1    <= syn_tport_gnt && !tport_syn_we;
      syn_tport_rvalid <= tport_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_tport_gnt) begin
      tport_bank_s1 <= tport_syn_addr[0];
    end
    if (tport_read_s1) begin
      syn_tport_rdata <= mem_pack_rdata_s1[tport_bank_s1];
    end
  end

endmodule
