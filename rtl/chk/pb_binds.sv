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
