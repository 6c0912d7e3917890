// ============================================================================
// pb_syn_fetch.sv : synapse fetch, four contributions a cycle
// ============================================================================

module pb_syn_fetch
  import pb_pkg::*;
#(
    localparam int unsigned NUM_WAYS   = 2,
    localparam int unsigned ROW_BANKS  = 2,
    localparam int unsigned BANK_ROW_W = SYN_ROW_W - 1,
    localparam int unsigned OFFSET_W   = $clog2(SYN_PER_ROW),
    localparam int unsigned COUNT_W    = $clog2(SYN_PER_ROW + 1),
    localparam int unsigned CREDIT_W   = 5
) (
    input logic clk,
    input logic rst_n,

    // List descriptors
    input  logic          ingress_fetch_desc_valid,
    output logic          fetch_ingress_desc_ready,
    input  pb_list_desc_t ingress_fetch_desc,

    // Contribution groups
    output logic        [SYN_PER_ROW-1:0] fetch_router_valid,
    output pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib,
    input  logic                          router_fetch_ready,

    output logic fetch_regs_list_error,

    // Table port
    input  logic                    tport_syn_req,
    input  logic                    tport_syn_we,
    input  logic [   SYN_ROW_W-1:0] tport_syn_addr,
    input  logic [SYN_ROW_BITS-1:0] tport_syn_wdata,
    output logic                    syn_tport_gnt,
    output logic                    syn_tport_rvalid,
    output logic [SYN_ROW_BITS-1:0] syn_tport_rdata
);

  // ==========================================================================
  // Row requester
  // ==========================================================================
  logic [  CREDIT_W-1:0] pack_req_credit_s0;
  logic [ ROW_BANKS-1:0] mem_req_block_s0;
  logic [ ROW_BANKS-1:0] req_mem_read_s0;
  logic [BANK_ROW_W-1:0] req_mem_addr_s0    [ROW_BANKS];
  logic [  NUM_WAYS-1:0] req_pack_valid_s0;
  logic [  NUM_WAYS-1:0] req_pack_bank_s0;
  logic [  OFFSET_W-1:0] req_pack_offset_s0 [ NUM_WAYS];
  logic [   COUNT_W-1:0] req_pack_count_s0  [ NUM_WAYS];
  logic [  NUM_WAYS-1:0] req_pack_last_s0;
  logic [    SLOT_W-1:0] req_pack_tag_s0    [ NUM_WAYS];
  logic [  NUM_WAYS-1:0] req_pack_epoch_s0;

  pb_syn_fetch_req u_req (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_fetch_desc_valid(ingress_fetch_desc_valid),
      .fetch_ingress_desc_ready(fetch_ingress_desc_ready),
      .ingress_fetch_desc      (ingress_fetch_desc),
      .pack_req_credit_s0      (pack_req_credit_s0),
      .mem_req_block_s0        (mem_req_block_s0),
      .req_mem_read_s0         (req_mem_read_s0),
      .req_mem_addr_s0         (req_mem_addr_s0),
      .req_pack_valid_s0       (req_pack_valid_s0),
      .req_pack_bank_s0        (req_pack_bank_s0),
      .req_pack_offset_s0      (req_pack_offset_s0),
      .req_pack_count_s0       (req_pack_count_s0),
      .req_pack_last_s0        (req_pack_last_s0),
      .req_pack_tag_s0         (req_pack_tag_s0),
      .req_pack_epoch_s0       (req_pack_epoch_s0)
  );

  // ==========================================================================
  // Row banks
  // ==========================================================================
  logic [SYN_ROW_BITS-1:0] mem_pack_rdata_s1[ROW_BANKS];

  pb_syn_fetch_mem u_mem (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_mem_read_s0  (req_mem_read_s0),
      .req_mem_addr_s0  (req_mem_addr_s0),
      .mem_req_block_s0 (mem_req_block_s0),
      .mem_pack_rdata_s1(mem_pack_rdata_s1),
      .tport_syn_req    (tport_syn_req),
      .tport_syn_we     (tport_syn_we),
      .tport_syn_addr   (tport_syn_addr),
      .tport_syn_wdata  (tport_syn_wdata),
      .syn_tport_gnt    (syn_tport_gnt),
      .syn_tport_rvalid (syn_tport_rvalid),
      .syn_tport_rdata  (syn_tport_rdata)
  );

  // ==========================================================================
  // Realignment and output
  // ==========================================================================
  pb_syn_fetch_pack u_pack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .req_pack_valid_s0    (req_pack_valid_s0),
      .req_pack_bank_s0     (req_pack_bank_s0),
      .req_pack_offset_s0   (req_pack_offset_s0),
      .req_pack_count_s0    (req_pack_count_s0),
      .req_pack_last_s0     (req_pack_last_s0),
      .req_pack_tag_s0      (req_pack_tag_s0),
      .req_pack_epoch_s0    (req_pack_epoch_s0),
      .pack_req_credit_s0   (pack_req_credit_s0),
      .mem_pack_rdata_s1    (mem_pack_rdata_s1),
      .fetch_router_valid   (fetch_router_valid),
      .fetch_router_contrib (fetch_router_contrib),
      .router_fetch_ready   (router_fetch_ready),
      .fetch_regs_list_error(fetch_regs_list_error)
  );

endmodule
