// ============================================================================
// ring_bank_binds.sv : checker bind for the ring bank unit test
// ============================================================================

bind pb_ring_bank pb_ring_bank_chk #(
    .RAM_ADDR_W(RamAddrW)
) u_pb_ring_bank_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .router_bank_valid     (router_bank_valid),
    .router_bank_head      (router_bank_head),
    .bank_router_pop       (bank_router_pop),
    .seq_bank_step         (seq_bank_step),
    .seq_bank_phase_start  (seq_bank_phase_start),
    .seq_bank_step_inc     (seq_bank_step_inc),
    .seq_bank_sweep_start  (seq_bank_sweep_start),
    .bank_seq_sweep_busy   (bank_seq_sweep_busy),
    .bank_seq_retire       (bank_seq_retire),
    .bank_lane_charge_valid(bank_lane_charge_valid),
    .bank_lane_charge      (bank_lane_charge),
    .tport_ring_req        (tport_ring_req),
    .tport_ring_addr       (tport_ring_addr),
    .ring_tport_gnt        (ring_tport_gnt),
    .ring_tport_rvalid     (ring_tport_rvalid),
    .ring_tport_rdata      (ring_tport_rdata),
    .sweep_block           (sweep_block),
    .issue_valid_s0        (issue_rmw_valid_s0),
    .issue_macro_s0        (issue_rmw_macro_s0),
    .issue_clear_s0        (issue_rmw_clear_s0),
    .ram_re                (ram_re),
    .ram_raddr             (ram_raddr),
    .ram_we                (ram_we),
    .ram_waddr             (ram_waddr),
    .ram_wdata             (ram_wdata)
);
