// ============================================================================
// tb_syn_fetch.sv : synapse fetch with flat testbench ports
// ============================================================================

module tb_syn_fetch
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  ingress_fetch_desc_valid,
    output logic                  fetch_ingress_desc_ready,
    input  logic [ SYN_IDX_W-1:0] desc_base,
    input  logic [LIST_LEN_W-1:0] desc_length,
    input  logic [    SLOT_W-1:0] desc_tag,
    input  logic                  desc_epoch,

    output logic [         SYN_PER_ROW-1:0] fetch_router_valid,
    output logic [SYN_PER_ROW*NEURON_W-1:0] contrib_neuron,
    output logic [SYN_PER_ROW*WEIGHT_W-1:0] contrib_weight,
    output logic [  SYN_PER_ROW*SLOT_W-1:0] contrib_slot,
    output logic [         SYN_PER_ROW-1:0] contrib_delay16,
    output logic [         SYN_PER_ROW-1:0] contrib_epoch,
    input  logic                            router_fetch_ready,

    output logic fetch_regs_list_error,

    input  logic                    tport_syn_req,
    input  logic                    tport_syn_we,
    input  logic [   SYN_ROW_W-1:0] tport_syn_addr,
    input  logic [SYN_ROW_BITS-1:0] tport_syn_wdata,
    output logic                    syn_tport_gnt,
    output logic                    syn_tport_rvalid,
    output logic [SYN_ROW_BITS-1:0] syn_tport_rdata
);

  pb_list_desc_t                   ingress_fetch_desc;
  pb_contrib_t   [SYN_PER_ROW-1:0] fetch_router_contrib;

  assign ingress_fetch_desc.base   = desc_base;
  assign ingress_fetch_desc.length = desc_length;
  assign ingress_fetch_desc.tag    = desc_tag;
  assign ingress_fetch_desc.epoch  = desc_epoch;

  for (genvar lane = 0; lane < SYN_PER_ROW; lane++) begin : g_lane
    assign contrib_neuron[lane*NEURON_W+:NEURON_W] = fetch_router_contrib[lane].neuron;
    assign contrib_weight[lane*WEIGHT_W+:WEIGHT_W] = fetch_router_contrib[lane].weight;
    assign contrib_slot[lane*SLOT_W+:SLOT_W]       = fetch_router_contrib[lane].slot;
    assign contrib_delay16[lane]                   = fetch_router_contrib[lane].delay16;
    assign contrib_epoch[lane]                     = fetch_router_contrib[lane].epoch;
  end

  pb_syn_fetch u_syn_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_fetch_desc_valid(ingress_fetch_desc_valid),
      .fetch_ingress_desc_ready(fetch_ingress_desc_ready),
      .ingress_fetch_desc      (ingress_fetch_desc),
      .fetch_router_valid      (fetch_router_valid),
      .fetch_router_contrib    (fetch_router_contrib),
      .router_fetch_ready      (router_fetch_ready),
      .fetch_regs_list_error   (fetch_regs_list_error),
      .tport_syn_req           (tport_syn_req),
      .tport_syn_we            (tport_syn_we),
      .tport_syn_addr          (tport_syn_addr),
      .tport_syn_wdata         (tport_syn_wdata),
      .syn_tport_gnt           (syn_tport_gnt),
      .syn_tport_rvalid        (syn_tport_rvalid),
      .syn_tport_rdata         (syn_tport_rdata)
  );

endmodule
