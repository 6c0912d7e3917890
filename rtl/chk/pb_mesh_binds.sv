// ============================================================================
// pb_mesh_binds.sv : binds the mesh router checkers into the design
// ============================================================================

bind pb_mesh_eject pb_mesh_eject_chk u_pb_mesh_eject_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .switch_eject_valid  (switch_eject_valid),
    .switch_eject_flit   (switch_eject_flit),
    .eject_switch_ready  (eject_switch_ready),
    .m_axis_evt_tvalid   (m_axis_evt_tvalid),
    .m_axis_evt_tready   (m_axis_evt_tready),
    .m_axis_evt_tdata    (m_axis_evt_tdata),
    .regs_ctrl_tile_en   (regs_ctrl_tile_en),
    .regs_ctrl_flush     (regs_ctrl_flush),
    .eject_barrier_marker(eject_barrier_marker),
    .eject_regs_event    (eject_regs_event),
    .eject_regs_sink     (eject_regs_sink),
    .eject_idle          (eject_idle),
    .queue_count_q       (queue_count_q)
);

bind pb_mesh_barrier pb_mesh_barrier_chk u_pb_mesh_barrier_chk (
    .clk                           (clk),
    .rst_n                         (rst_n),
    .step_req                      (step_req),
    .step_done                     (step_done),
    .regs_ctrl_run                 (regs_ctrl_run),
    .regs_ctrl_tile_en             (regs_ctrl_tile_en),
    .regs_ctrl_flush               (regs_ctrl_flush),
    .regs_barrier_stop_en          (regs_barrier_stop_en),
    .regs_barrier_stop_step        (regs_barrier_stop_step),
    .regs_barrier_step_write       (regs_barrier_step_write),
    .regs_barrier_step_wdata       (regs_barrier_step_wdata),
    .barrier_regs_busy             (barrier_regs_busy),
    .barrier_step                  (barrier_step),
    .barrier_regs_armed            (barrier_regs_armed),
    .barrier_regs_step_req         (barrier_regs_step_req),
    .barrier_regs_step_done        (barrier_regs_step_done),
    .barrier_regs_step_tile_en     (barrier_regs_step_tile_en),
    .barrier_regs_sent             (barrier_regs_sent),
    .barrier_regs_err_step_protocol(barrier_regs_err_step_protocol),
    .barrier_regs_complete         (barrier_regs_complete),
    .barrier_regs_cycles           (barrier_regs_cycles),
    .barrier_inject_open           (barrier_inject_open),
    .barrier_inject_marker_req     (barrier_inject_marker_req),
    .inject_barrier_marker_pending (inject_barrier_marker_pending),
    .input_barrier_seen            (input_barrier_seen),
    .switch_edge                   (switch_edge),
    .barrier_switch_marker_req     (barrier_switch_marker_req),
    .switch_barrier_marker_sent    (switch_barrier_marker_sent),
    .eject_barrier_marker          (eject_barrier_marker),
    .barrier_input_release         (barrier_input_release),
    .step_start                    (step_start)
);

bind pb_mesh_router pb_mesh_router_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_pb_mesh_router_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .tile_x                 (tile_x),
    .tile_y                 (tile_y),
    .s_axis_spk_tready      (s_axis_spk_tready),
    .m_axis_evt_tvalid      (m_axis_evt_tvalid),
    .m_axis_evt_tready      (m_axis_evt_tready),
    .m_axis_evt_tdata       (m_axis_evt_tdata),
    .link_tx_valid          (link_tx_valid),
    .link_tx_flit           (link_tx_flit),
    .link_tx_credit         (link_tx_credit),
    .link_rx_credit         (link_rx_credit),
    .link_live_out          (link_live_out),
    .link_live_in           (link_live_in),
    .step_req               (step_req),
    .regs_ctrl_tile_en      (regs_ctrl_tile_en),
    .regs_ctrl_flush        (regs_ctrl_flush),
    .regs_barrier_step_write(regs_barrier_step_write),
    .regs_barrier_step_wdata(regs_barrier_step_wdata),
    .router_regs_empty      (router_regs_empty),
    .eject_barrier_marker   (eject_barrier_marker)
);
