// ============================================================================
// tb_syn_fetch_binds.sv : fetch checker bind for the unit bench
// ============================================================================

bind pb_syn_fetch pb_syn_fetch_chk u_pb_syn_fetch_chk (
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
    .pack_req_credit_s0      (pack_req_credit_s0),
    .mem_req_block_s0        (mem_req_block_s0),
    .req_mem_read_s0         (req_mem_read_s0),
    .req_pack_valid_s0       (req_pack_valid_s0),
    .req_pack_bank_s0        (req_pack_bank_s0),
    .req_pack_offset_s0      (req_pack_offset_s0),
    .req_pack_count_s0       (req_pack_count_s0),
    .req_pack_last_s0        (req_pack_last_s0)
);
