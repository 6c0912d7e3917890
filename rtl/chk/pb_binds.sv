// ============================================================================
// pb_binds.sv : binds the checker modules into the design
// ============================================================================

bind pb_fifo pb_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_pb_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .count    (count)
);

bind pb_skid pb_skid_chk #(
    .WIDTH(WIDTH)
) u_pb_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind pb_neuron_lane pb_neuron_lane_chk u_pb_neuron_lane_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .bank_lane_charge_valid(bank_lane_charge_valid),
    .lane_egress_valid     (lane_egress_valid),
    .lane_egress_index     (lane_egress_index),
    .lane_seq_done         (lane_seq_done),
    .tport_nstate_req      (tport_nstate_req),
    .tport_nstate_we       (tport_nstate_we),
    .tport_nstate_addr     (tport_nstate_addr),
    .tport_nstate_wdata    (tport_nstate_wdata),
    .nstate_tport_gnt      (nstate_tport_gnt),
    .nstate_tport_rvalid   (nstate_tport_rvalid),
    .lane_busy_q           (lane_busy_q),
    .lane_start            (lane_start),
    .lane_read             (lane_read),
    .lane_write            (lane_write),
    .valid_s0              (valid_s0),
    .charge_pop            (charge_pop)
);

bind pb_spike_egress pb_spike_egress_chk #(
    .MapCountW(MapCountW)
) u_pb_spike_egress_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_egress_valid(lane_egress_valid),
    .lane_egress_spike(lane_egress_spike),
    .lane_egress_index(lane_egress_index),
    .seq_egress_start (seq_egress_start),
    .seq_egress_step  (seq_egress_step),
    .egress_seq_done  (egress_seq_done),
    .egress_regs_spike(egress_regs_spike),
    .m_axis_spk_tvalid(m_axis_spk_tvalid),
    .m_axis_spk_tready(m_axis_spk_tready),
    .m_axis_spk_tdata (m_axis_spk_tdata),
    .armed_q          (armed_q),
    .fill_q           (fill_q),
    .scan_word_q      (scan_word_q)
);

bind pb_ingress pb_ingress_chk u_pb_ingress_chk (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .s_axis_evt_tvalid         (s_axis_evt_tvalid),
    .s_axis_evt_tready         (s_axis_evt_tready),
    .s_axis_evt_tdata          (s_axis_evt_tdata),
    .seq_ingress_step          (seq_ingress_step),
    .seq_ingress_drain_done    (seq_ingress_drain_done),
    .seq_ingress_step_change   (seq_ingress_step_change),
    .seq_ingress_dispatch_en   (seq_ingress_dispatch_en),
    .ingress_seq_accept        (ingress_seq_accept),
    .ingress_seq_accept_epoch  (ingress_seq_accept_epoch),
    .ingress_seq_lookup        (ingress_seq_lookup),
    .ingress_seq_lookup_epoch  (ingress_seq_lookup_epoch),
    .ingress_seq_lookup_length (ingress_seq_lookup_length),
    .ingress_regs_accepted     (ingress_regs_accepted),
    .ingress_regs_late         (ingress_regs_late),
    .ingress_regs_out_of_window(ingress_regs_out_of_window),
    .ingress_fetch_desc_valid  (ingress_fetch_desc_valid),
    .fetch_ingress_desc_ready  (fetch_ingress_desc_ready),
    .ingress_fetch_desc        (ingress_fetch_desc),
    .tport_axon_req            (tport_axon_req),
    .tport_axon_we             (tport_axon_we),
    .tport_axon_addr           (tport_axon_addr),
    .tport_axon_wdata          (tport_axon_wdata),
    .axon_tport_gnt            (axon_tport_gnt),
    .axon_tport_rvalid         (axon_tport_rvalid),
    .queue_full                (queue_full),
    .dispatch_s0               (dispatch_s0),
    .lookup_valid_s1           (lookup_valid_s1),
    .lookup_epoch_s1           (lookup_tag_s1[0]),
    .desc_push_s1              (desc_push_s1)
);

bind pb_core pb_core_chk u_pb_core_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_axis_evt_tready        (s_axis_evt_tready),
    .m_axis_spk_tvalid        (m_axis_spk_tvalid),
    .m_axis_spk_tready        (m_axis_spk_tready),
    .m_axis_spk_tdata         (m_axis_spk_tdata),
    .s_axi_awready            (s_axi_awready),
    .s_axi_wready             (s_axi_wready),
    .s_axi_bvalid             (s_axi_bvalid),
    .s_axi_arready            (s_axi_arready),
    .s_axi_rvalid             (s_axi_rvalid),
    .s_apb_pready             (s_apb_pready),
    .step_done                (step_done),
    .ingress_seq_accept       (ingress_seq_accept),
    .ingress_seq_accept_epoch (ingress_seq_accept_epoch),
    .ingress_seq_lookup       (ingress_seq_lookup),
    .ingress_seq_lookup_epoch (ingress_seq_lookup_epoch),
    .ingress_seq_lookup_length(ingress_seq_lookup_length),
    .bank_seq_retire          (bank_seq_retire),
    .seq_step_epoch           (seq_step[0]),
    .seq_phase_start          (seq_phase_start),
    .seq_regs_phase_busy      (seq_regs_phase_busy),
    .bank_lane_charge_valid   (bank_lane_charge_valid),
    .lane_egress_valid        (lane_egress_valid),
    .lane_egress_index        (lane_egress_index),
    .lane_seq_done            (lane_seq_done),
    .tport_nstate_req         (tport_nstate_req)
);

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

bind pb_table_port pb_table_port_chk #(
    .AXI_ID_W (AXI_ID_W),
    .ROB_DEPTH(RobDepth)
) u_pb_table_port_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_axi_awid          (s_axi_awid),
    .s_axi_awlen         (s_axi_awlen),
    .s_axi_awvalid       (s_axi_awvalid),
    .s_axi_awready       (s_axi_awready),
    .s_axi_wlast         (s_axi_wlast),
    .s_axi_wvalid        (s_axi_wvalid),
    .s_axi_wready        (s_axi_wready),
    .s_axi_bid           (s_axi_bid),
    .s_axi_bresp         (s_axi_bresp),
    .s_axi_bvalid        (s_axi_bvalid),
    .s_axi_bready        (s_axi_bready),
    .s_axi_arid          (s_axi_arid),
    .s_axi_arlen         (s_axi_arlen),
    .s_axi_arvalid       (s_axi_arvalid),
    .s_axi_arready       (s_axi_arready),
    .s_axi_rid           (s_axi_rid),
    .s_axi_rdata         (s_axi_rdata),
    .s_axi_rresp         (s_axi_rresp),
    .s_axi_rlast         (s_axi_rlast),
    .s_axi_rvalid        (s_axi_rvalid),
    .s_axi_rready        (s_axi_rready),
    .seq_tport_phase_busy(seq_tport_phase_busy),
    .tport_axon_req      (tport_axon_req),
    .tport_axon_we       (tport_axon_we),
    .tport_axon_addr     (tport_axon_addr),
    .tport_axon_wdata    (tport_axon_wdata),
    .axon_tport_gnt      (axon_tport_gnt),
    .tport_syn_req       (tport_syn_req),
    .tport_syn_we        (tport_syn_we),
    .tport_syn_addr      (tport_syn_addr),
    .tport_syn_wdata     (tport_syn_wdata),
    .syn_tport_gnt       (syn_tport_gnt),
    .tport_nstate_req    (tport_nstate_req),
    .tport_nstate_we     (tport_nstate_we),
    .tport_nstate_addr   (tport_nstate_addr),
    .tport_nstate_wdata  (tport_nstate_wdata),
    .nstate_tport_gnt    (nstate_tport_gnt),
    .tport_ring_req      (tport_ring_req),
    .tport_ring_addr     (tport_ring_addr),
    .ring_tport_gnt      (ring_tport_gnt),
    .rob_count           (u_rd.rob_count_q),
    .rob_pop             (u_rd.rob_pop),
    .rob_alloc           (u_rd.beat_fire),
    .wr_req              (wr_req),
    .wr_table            (wr_table),
    .wr_rvalid           (wr_rvalid),
    .wr_read_wait        (u_wr.rmw_wait)
);

bind pb_regs pb_regs_chk #(
    .APB_ADDR_W  (APB_ADDR_W),
    .NUM_COUNTERS(NumCounters),
    .INC_W       (RETIRED_W),
    .ERROR_W     (ErrorW)
) u_pb_regs_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_apb_psel              (s_apb_psel),
    .s_apb_penable           (s_apb_penable),
    .s_apb_pwrite            (s_apb_pwrite),
    .s_apb_paddr             (s_apb_paddr),
    .s_apb_pwdata            (s_apb_pwdata),
    .s_apb_pready            (s_apb_pready),
    .regs_seq_ring_clear     (regs_seq_ring_clear),
    .regs_seq_step_wr        (regs_seq_step_wr),
    .regs_seq_profile_pending(regs_seq_profile_pending),
    .regs_lane_profiles      (regs_lane_profiles),
    .seq_regs_phase_busy     (seq_regs_phase_busy),
    .hi_write_q              (hi_write_q),
    .counter_clear           (counter_clear),
    .counter_q               (counter_q),
    .counter_inc             (counter_inc),
    .error_q                 (error_q),
    .error_set               (error_set),
    .error_clear             (error_clear)
);

bind pb_bank_router pb_bank_router_chk u_pb_bank_router_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .fetch_router_valid(fetch_router_valid),
    .router_fetch_ready(router_fetch_ready),
    .count_q           (count_q),
    .free_q            (free_q),
    .group_count       (group_count),
    .push_count        (push_count),
    .bank_pop          (bank_pop),
    .head_valid        (head_valid),
    .head_q            (head_q)
);

bind pb_step_seq pb_step_seq_chk u_pb_step_seq_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .step_req                (step_req),
    .step_done               (step_done),
    .seq_step                (seq_step),
    .seq_step_change         (seq_step_change),
    .seq_step_inc            (seq_step_inc),
    .seq_ingress_drain_done  (seq_ingress_drain_done),
    .seq_ingress_dispatch_en (seq_ingress_dispatch_en),
    .seq_phase_start         (seq_phase_start),
    .seq_sweep_start         (seq_sweep_start),
    .lane_seq_done           (lane_seq_done),
    .regs_seq_enable         (regs_seq_enable),
    .regs_seq_ring_clear     (regs_seq_ring_clear),
    .regs_seq_step_wr        (regs_seq_step_wr),
    .regs_seq_profile_pending(regs_seq_profile_pending),
    .seq_regs_phase_busy     (seq_regs_phase_busy),
    .seq_regs_stepping       (seq_regs_stepping),
    .seq_regs_sweep_busy     (seq_regs_sweep_busy),
    .seq_regs_ring_clear_err (seq_regs_ring_clear_err),
    .seq_regs_step_wr_err    (seq_regs_step_wr_err),
    .seq_regs_step_req_err   (seq_regs_step_req_err),
    .inflight_q              (inflight_q),
    .inflight_add            (inflight_add),
    .inflight_sub            (inflight_sub),
    .early_drop_q            (early_drop_q)
);
