// ============================================================================
// pb_mesh_router.sv : multicast spike router of one mesh tile
// ============================================================================

module pb_mesh_router
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X     = 8,
    parameter int unsigned MESH_Y     = 8,
    parameter int unsigned APB_ADDR_W = 17
) (
    input logic clk,
    input logic rst_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    input  logic                s_axis_spk_tvalid,
    output logic                s_axis_spk_tready,
    input  logic [STREAM_W-1:0] s_axis_spk_tdata,

    output logic                m_axis_evt_tvalid,
    input  logic                m_axis_evt_tready,
    output logic [STREAM_W-1:0] m_axis_evt_tdata,

    output logic          [NUM_LINKS-1:0] link_tx_valid,
    output pb_mesh_flit_t [NUM_LINKS-1:0] link_tx_flit,
    input  logic          [NUM_LINKS-1:0] link_tx_credit,
    input  logic          [NUM_LINKS-1:0] link_rx_valid,
    input  pb_mesh_flit_t [NUM_LINKS-1:0] link_rx_flit,
    output logic          [NUM_LINKS-1:0] link_rx_credit,
    output logic          [NUM_LINKS-1:0] link_live_out,
    input  logic          [NUM_LINKS-1:0] link_live_in,

    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [          31:0] s_apb_pwdata,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    output logic step_req,
    input  logic step_done
);

  // ==========================================================================
  // Control and status
  // ==========================================================================
  logic                                             regs_ctrl_run;
  logic                                             regs_ctrl_tile_en;
  logic                                             regs_ctrl_flush;
  logic                                             regs_barrier_stop_en;
  logic          [      STEP_W-1:0]                 regs_barrier_stop_step;
  logic                                             regs_barrier_step_write;
  logic          [      STEP_W-1:0]                 regs_barrier_step_wdata;

  logic          [      STEP_W-1:0]                 barrier_step;
  logic                                             barrier_regs_busy;
  logic                                             barrier_regs_armed;
  logic                                             barrier_regs_step_req;
  logic                                             barrier_regs_step_done;
  logic                                             barrier_regs_step_tile_en;
  logic          [   NUM_PORTS-1:0]                 barrier_regs_sent;
  logic                                             barrier_regs_err_step_protocol;
  logic                                             barrier_regs_complete;
  logic          [   COUNTER_W-1:0]                 barrier_regs_cycles;
  logic                                             router_regs_empty;

  // ==========================================================================
  // Injection and table access
  // ==========================================================================
  logic                                             barrier_inject_open;
  logic                                             barrier_inject_marker_req;
  logic                                             inject_barrier_marker_pending;
  logic                                             inject_input_valid;
  pb_mesh_flit_t                                    inject_input_flit;
  logic                                             input_inject_ready;

  logic                                             regs_inject_req;
  logic                                             regs_inject_we;
  logic                                             regs_inject_record;
  logic          [RECORD_IDX_W-1:0]                 regs_inject_addr;
  logic          [    RECORD_W-1:0]                 regs_inject_wdata;
  logic                                             inject_regs_gnt;
  logic                                             inject_regs_rvalid;
  logic          [    RECORD_W-1:0]                 inject_regs_rdata;

  logic                                             inject_regs_spike;
  logic                                             inject_regs_flit;
  logic                                             inject_regs_err_mask_range;
  logic                                             inject_regs_err_empty_mask;
  logic                                             inject_regs_err_zero_count;
  logic                                             inject_regs_err_spike_step;
  logic                                             inject_idle;

  // ==========================================================================
  // Inputs, switch and outputs
  // ==========================================================================
  logic          [   NUM_PORTS-1:0][MESH_TILES-1:0] switch_region;
  logic          [   NUM_LINKS-1:0]                 switch_edge;

  logic          [   NUM_PORTS-1:0]                 input_switch_valid;
  logic          [   NUM_PORTS-1:0][ NUM_PORTS-1:0] input_switch_req;
  pb_mesh_flit_t [   NUM_PORTS-1:0]                 input_switch_flit;
  logic          [   NUM_PORTS-1:0][ NUM_PORTS-1:0] switch_input_gnt;
  logic          [   NUM_PORTS-1:0]                 input_barrier_seen;
  logic          [   NUM_PORTS-1:0]                 input_barrier_take;
  logic          [   NUM_PORTS-1:0]                 input_regs_err_route;
  logic          [   NUM_PORTS-1:0]                 input_regs_err_barrier_step;
  logic          [   NUM_PORTS-1:0]                 input_regs_drop;
  logic          [   NUM_PORTS-1:0]                 input_idle;
  logic                                             barrier_input_release;

  logic          [   NUM_LINKS-1:0]                 output_switch_ready;
  logic          [   NUM_LINKS-1:0]                 switch_output_valid;
  pb_mesh_flit_t [   NUM_LINKS-1:0]                 switch_output_flit;
  logic          [   NUM_LINKS-1:0]                 output_regs_flit;
  logic          [   NUM_LINKS-1:0]                 output_regs_marker;
  logic          [   NUM_LINKS-1:0]                 output_regs_live;
  logic          [   NUM_LINKS-1:0]                 output_idle;

  logic          [   NUM_PORTS-1:0]                 barrier_switch_marker_req;
  logic          [   NUM_PORTS-1:0]                 switch_barrier_marker_sent;

  // ==========================================================================
  // Ejection
  // ==========================================================================
  logic                                             eject_switch_ready;
  logic                                             switch_eject_valid;
  pb_mesh_flit_t                                    switch_eject_flit;
  logic                                             eject_barrier_marker;
  logic          [      STEP_W-1:0]                 eject_barrier_marker_step;
  logic                                             eject_regs_event;
  logic                                             eject_regs_sink;
  logic                                             eject_regs_evt_waiting;
  logic                                             eject_idle;

  // ==========================================================================
  // Injection
  // ==========================================================================
  pb_mesh_inject #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_inject (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .s_axis_spk_tvalid            (s_axis_spk_tvalid),
      .s_axis_spk_tready            (s_axis_spk_tready),
      .s_axis_spk_tdata             (s_axis_spk_tdata),
      .barrier_step                 (barrier_step),
      .barrier_inject_open          (barrier_inject_open),
      .barrier_inject_marker_req    (barrier_inject_marker_req),
      .inject_barrier_marker_pending(inject_barrier_marker_pending),
      .regs_ctrl_flush              (regs_ctrl_flush),
      .inject_input_valid           (inject_input_valid),
      .inject_input_flit            (inject_input_flit),
      .input_inject_ready           (input_inject_ready),
      .regs_inject_req              (regs_inject_req),
      .regs_inject_we               (regs_inject_we),
      .regs_inject_record           (regs_inject_record),
      .regs_inject_addr             (regs_inject_addr),
      .regs_inject_wdata            (regs_inject_wdata),
      .inject_regs_gnt              (inject_regs_gnt),
      .inject_regs_rvalid           (inject_regs_rvalid),
      .inject_regs_rdata            (inject_regs_rdata),
      .inject_regs_spike            (inject_regs_spike),
      .inject_regs_flit             (inject_regs_flit),
      .inject_regs_err_mask_range   (inject_regs_err_mask_range),
      .inject_regs_err_empty_mask   (inject_regs_err_empty_mask),
      .inject_regs_err_zero_count   (inject_regs_err_zero_count),
      .inject_regs_err_spike_step   (inject_regs_err_spike_step),
      .inject_idle                  (inject_idle)
  );

  // ==========================================================================
  // Link inputs
  // ==========================================================================
  // One input module serves the links and the local port, so each instance
  // leaves the other side's outputs open.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_input
    pb_mesh_input #(
        .MESH_X(MESH_X),
        .MESH_Y(MESH_Y),
        .PORT  (pb_mesh_port_e'(link))
    ) u_input (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .switch_input_edge          (switch_edge[link]),
        .link_rx_valid              (link_rx_valid[link]),
        .link_rx_flit               (link_rx_flit[link]),
        .link_rx_credit             (link_rx_credit[link]),
        .link_live_in               (link_live_in[link]),
        .inject_input_valid         (1'b0),
        .inject_input_flit          ('0),
        .input_inject_ready         (),
        .switch_region              (switch_region),
        .input_switch_valid         (input_switch_valid[link]),
        .input_switch_req           (input_switch_req[link]),
        .input_switch_flit          (input_switch_flit[link]),
        .switch_input_gnt           (switch_input_gnt[link]),
        .barrier_step               (barrier_step),
        .barrier_input_release      (barrier_input_release),
        .input_barrier_seen         (input_barrier_seen[link]),
        .input_barrier_take         (input_barrier_take[link]),
        .regs_ctrl_flush            (regs_ctrl_flush),
        .input_regs_err_route       (input_regs_err_route[link]),
        .input_regs_err_barrier_step(input_regs_err_barrier_step[link]),
        .input_regs_drop            (input_regs_drop[link]),
        .input_idle                 (input_idle[link])
    );
  end

  // ==========================================================================
  // Local input
  // ==========================================================================
  pb_mesh_input #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .PORT  (PORT_LOCAL)
  ) u_local_input (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .switch_input_edge          (1'b0),
      .link_rx_valid              (1'b0),
      .link_rx_flit               ('0),
      .link_rx_credit             (),
      .link_live_in               (1'b0),
      .inject_input_valid         (inject_input_valid),
      .inject_input_flit          (inject_input_flit),
      .input_inject_ready         (input_inject_ready),
      .switch_region              (switch_region),
      .input_switch_valid         (input_switch_valid[PORT_LOCAL]),
      .input_switch_req           (input_switch_req[PORT_LOCAL]),
      .input_switch_flit          (input_switch_flit[PORT_LOCAL]),
      .switch_input_gnt           (switch_input_gnt[PORT_LOCAL]),
      .barrier_step               (barrier_step),
      .barrier_input_release      (barrier_input_release),
      .input_barrier_seen         (input_barrier_seen[PORT_LOCAL]),
      .input_barrier_take         (input_barrier_take[PORT_LOCAL]),
      .regs_ctrl_flush            (regs_ctrl_flush),
      .input_regs_err_route       (input_regs_err_route[PORT_LOCAL]),
      .input_regs_err_barrier_step(input_regs_err_barrier_step[PORT_LOCAL]),
      .input_regs_drop            (input_regs_drop[PORT_LOCAL]),
      .input_idle                 (input_idle[PORT_LOCAL])
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Switch
  // ==========================================================================
  pb_mesh_switch #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_switch (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tile_x                    (tile_x),
      .tile_y                    (tile_y),
      .switch_region             (switch_region),
      .switch_edge               (switch_edge),
      .input_switch_valid        (input_switch_valid),
      .input_switch_req          (input_switch_req),
      .input_switch_flit         (input_switch_flit),
      .switch_input_gnt          (switch_input_gnt),
      .output_switch_ready       (output_switch_ready),
      .switch_output_valid       (switch_output_valid),
      .switch_output_flit        (switch_output_flit),
      .eject_switch_ready        (eject_switch_ready),
      .switch_eject_valid        (switch_eject_valid),
      .switch_eject_flit         (switch_eject_flit),
      .barrier_step              (barrier_step),
      .barrier_switch_marker_req (barrier_switch_marker_req),
      .switch_barrier_marker_sent(switch_barrier_marker_sent)
  );

  // ==========================================================================
  // Link outputs
  // ==========================================================================
  for (genvar link = 0; link < NUM_LINKS; link++) begin : g_link_output
    pb_mesh_output u_output (
        .clk                (clk),
        .rst_n              (rst_n),
        .switch_output_edge (switch_edge[link]),
        .switch_output_valid(switch_output_valid[link]),
        .switch_output_flit (switch_output_flit[link]),
        .output_switch_ready(output_switch_ready[link]),
        .link_tx_valid      (link_tx_valid[link]),
        .link_tx_flit       (link_tx_flit[link]),
        .link_tx_credit     (link_tx_credit[link]),
        .link_live_in       (link_live_in[link]),
        .link_live_out      (link_live_out[link]),
        .regs_ctrl_flush    (regs_ctrl_flush),
        .output_regs_flit   (output_regs_flit[link]),
        .output_regs_marker (output_regs_marker[link]),
        .output_regs_live   (output_regs_live[link]),
        .output_idle        (output_idle[link])
    );
  end

  // ==========================================================================
  // Ejection
  // ==========================================================================
  pb_mesh_eject u_eject (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .switch_eject_valid       (switch_eject_valid),
      .switch_eject_flit        (switch_eject_flit),
      .eject_switch_ready       (eject_switch_ready),
      .m_axis_evt_tvalid        (m_axis_evt_tvalid),
      .m_axis_evt_tready        (m_axis_evt_tready),
      .m_axis_evt_tdata         (m_axis_evt_tdata),
      .regs_ctrl_tile_en        (regs_ctrl_tile_en),
      .regs_ctrl_flush          (regs_ctrl_flush),
      .eject_barrier_marker     (eject_barrier_marker),
      .eject_barrier_marker_step(eject_barrier_marker_step),
      .eject_regs_event         (eject_regs_event),
      .eject_regs_sink          (eject_regs_sink),
      .eject_regs_evt_waiting   (eject_regs_evt_waiting),
      .eject_idle               (eject_idle)
  );

  // ==========================================================================
  // Barrier
  // ==========================================================================
  pb_mesh_barrier u_barrier (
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
      .input_barrier_take            (input_barrier_take),
      .switch_edge                   (switch_edge),
      .barrier_switch_marker_req     (barrier_switch_marker_req),
      .switch_barrier_marker_sent    (switch_barrier_marker_sent),
      .eject_barrier_marker          (eject_barrier_marker),
      .eject_barrier_marker_step     (eject_barrier_marker_step),
      .barrier_input_release         (barrier_input_release)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  // Every idle flag comes from a unit's flops, and the register file samples
  // their conjunction into STATUS.EMPTY.
  assign router_regs_empty = inject_idle && (&input_idle) && (&output_idle) && eject_idle;

  pb_mesh_regs #(
      .MESH_X    (MESH_X),
      .MESH_Y    (MESH_Y),
      .APB_ADDR_W(APB_ADDR_W)
  ) u_regs (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .s_apb_psel                    (s_apb_psel),
      .s_apb_penable                 (s_apb_penable),
      .s_apb_pwrite                  (s_apb_pwrite),
      .s_apb_paddr                   (s_apb_paddr),
      .s_apb_pwdata                  (s_apb_pwdata),
      .s_apb_prdata                  (s_apb_prdata),
      .s_apb_pready                  (s_apb_pready),
      .s_apb_pslverr                 (s_apb_pslverr),
      .tile_x                        (tile_x),
      .tile_y                        (tile_y),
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
      .input_barrier_seen            (input_barrier_seen),
      .inject_barrier_marker_pending (inject_barrier_marker_pending),
      .barrier_regs_err_step_protocol(barrier_regs_err_step_protocol),
      .barrier_regs_complete         (barrier_regs_complete),
      .barrier_regs_cycles           (barrier_regs_cycles),
      .router_regs_empty             (router_regs_empty),
      .router_regs_live              (output_regs_live),
      .regs_inject_req               (regs_inject_req),
      .regs_inject_we                (regs_inject_we),
      .regs_inject_record            (regs_inject_record),
      .regs_inject_addr              (regs_inject_addr),
      .regs_inject_wdata             (regs_inject_wdata),
      .inject_regs_gnt               (inject_regs_gnt),
      .inject_regs_rvalid            (inject_regs_rvalid),
      .inject_regs_rdata             (inject_regs_rdata),
      .inject_regs_spike             (inject_regs_spike),
      .inject_regs_flit              (inject_regs_flit),
      .inject_regs_err_mask_range    (inject_regs_err_mask_range),
      .inject_regs_err_empty_mask    (inject_regs_err_empty_mask),
      .inject_regs_err_zero_count    (inject_regs_err_zero_count),
      .inject_regs_err_spike_step    (inject_regs_err_spike_step),
      .input_regs_err_route          (input_regs_err_route),
      .input_regs_err_barrier_step   (input_regs_err_barrier_step),
      .input_regs_drop               (input_regs_drop),
      .output_regs_flit              (output_regs_flit),
      .output_regs_marker            (output_regs_marker),
      .eject_regs_event              (eject_regs_event),
      .eject_regs_sink               (eject_regs_sink),
      .eject_regs_evt_waiting        (eject_regs_evt_waiting)
  );

endmodule
