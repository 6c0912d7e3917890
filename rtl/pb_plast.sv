// ============================================================================
// pb_plast.sv : synaptic plasticity engine of one tile
// ============================================================================

module pb_plast
  import pb_plast_pkg::*;
#(
    parameter  int unsigned AXI_ID_W   = 4,
    parameter  int unsigned AXI_ADDR_W = 32,
    parameter  int unsigned APB_ADDR_W = 20,
    localparam int unsigned AXI_DATA_W = 64,
    localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic clk,
    input logic rst_n,
    input logic axi_rst_n,

    input  logic                s_axis_pre_tvalid,
    output logic                s_axis_pre_tready,
    input  logic [STREAM_W-1:0] s_axis_pre_tdata,

    input  logic                s_axis_post_tvalid,
    output logic                s_axis_post_tready,
    input  logic [STREAM_W-1:0] s_axis_post_tdata,

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,

    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,

    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [          31:0] s_apb_pwdata,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    input  logic step_req,
    output logic step_done
);

  // ==========================================================================
  // Control and status
  // ==========================================================================
  logic                                regs_seq_enable;
  logic                                regs_seq_learn;
  logic             [       MOD_W-1:0] regs_seq_modulator;
  logic                                regs_seq_clear;
  logic                                regs_seq_step_wr;
  logic             [      STEP_W-1:0] regs_seq_step_wdata;
  logic                                regs_seq_hold;
  pb_plast_rule_t                      regs_rule;
  pb_plast_window_t                    regs_window;

  logic             [      STEP_W-1:0] seq_regs_step;
  logic                                seq_regs_stepping;
  logic                                seq_regs_clearing;
  pb_plast_phase_e                     seq_regs_phase;
  logic                                seq_regs_step_cycles_valid;
  logic             [            31:0] seq_regs_step_cycles;
  logic                                seq_regs_step_protocol_err;
  logic                                seq_regs_step_done;

  // ==========================================================================
  // Step phases
  // ==========================================================================
  logic             [      STEP_W-1:0] seq_tap_step;
  logic                                seq_tap_closed;
  logic                                seq_tap_read_bank;
  logic             [             1:0] seq_tap_clear;
  logic                                tap_seq_drained;

  logic                                seq_sweep_start;
  logic                                seq_sweep_learn;
  logic             [       MOD_W-1:0] seq_sweep_modulator;
  logic                                sweep_seq_done;
  logic                                seq_sweep_clear_start;
  logic                                sweep_seq_clear_done;

  logic                                seq_trace_pass_start;
  logic                                trace_seq_pass_done;
  logic                                seq_trace_clear_start;
  logic                                trace_seq_clear_done;

  // ==========================================================================
  // Flags, traces and lookups
  // ==========================================================================
  logic                                sweep_lookup_valid;
  logic             [      AXON_W-1:0] sweep_lookup_axon;
  logic             [    NEURON_W-1:0] sweep_lookup_neuron;
  logic                                tap_sweep_pre;
  logic                                tap_sweep_post;
  logic             [     TRACE_W-1:0] trace_sweep_x;
  logic             [     TRACE_W-1:0] trace_sweep_y;

  logic                                trace_tap_pre_rd;
  logic             [TRACE_WORD_W-1:0] trace_tap_pre_group;
  logic             [     X_GROUP-1:0] tap_trace_pre_flags;
  logic                                trace_tap_post_rd;
  logic             [TRACE_WORD_W-1:0] trace_tap_post_group;
  logic             [     Y_GROUP-1:0] tap_trace_post_flags;

  // ==========================================================================
  // Updates
  // ==========================================================================
  logic                                sweep_wb_push;
  pb_plast_update_t                    sweep_wb_update;
  logic                                wb_sweep_pop;

  // ==========================================================================
  // Event pulses
  // ==========================================================================
  logic                                tap_regs_pre_recorded;
  logic                                tap_regs_post_recorded;
  logic             [             1:0] tap_regs_late;
  logic             [             1:0] tap_regs_out_of_window;
  logic                                wb_regs_busy;
  logic                                wb_regs_write_ok;
  logic                                wb_regs_read_err;
  logic                                wb_regs_write_err;
  logic             [             1:0] wb_regs_stray;
  logic             [             6:0] wb_regs_dropped;

  // ==========================================================================
  // Table windows
  // ==========================================================================
  logic                                regs_sweep_win_req;
  logic                                regs_sweep_win_we;
  logic             [   PLASTIC_W-1:0] regs_sweep_win_index;
  pb_plast_row_t                       regs_sweep_win_wdata;
  logic                                sweep_regs_win_ack;
  pb_plast_row_t                       sweep_regs_win_rdata;

  logic                                regs_trace_win_req;
  logic                                regs_trace_win_we;
  logic                                regs_trace_win_sel;
  logic             [      AXON_W-1:0] regs_trace_win_index;
  logic             [     TRACE_W-1:0] regs_trace_win_wdata;
  logic                                trace_regs_win_ack;
  logic             [     TRACE_W-1:0] trace_regs_win_rdata;

  // ==========================================================================
  // Taps
  // ==========================================================================
  pb_plast_tap u_tap (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axis_pre_tvalid     (s_axis_pre_tvalid),
      .s_axis_pre_tready     (s_axis_pre_tready),
      .s_axis_pre_tdata      (s_axis_pre_tdata),
      .s_axis_post_tvalid    (s_axis_post_tvalid),
      .s_axis_post_tready    (s_axis_post_tready),
      .s_axis_post_tdata     (s_axis_post_tdata),
      .seq_tap_step          (seq_tap_step),
      .seq_tap_closed        (seq_tap_closed),
      .seq_tap_read_bank     (seq_tap_read_bank),
      .seq_tap_clear         (seq_tap_clear),
      .tap_seq_drained       (tap_seq_drained),
      .regs_tap_enable       (regs_seq_enable),
      .tap_regs_pre_recorded (tap_regs_pre_recorded),
      .tap_regs_post_recorded(tap_regs_post_recorded),
      .tap_regs_late         (tap_regs_late),
      .tap_regs_out_of_window(tap_regs_out_of_window),
      .sweep_lookup_valid    (sweep_lookup_valid),
      .sweep_lookup_axon     (sweep_lookup_axon),
      .sweep_lookup_neuron   (sweep_lookup_neuron),
      .tap_sweep_pre         (tap_sweep_pre),
      .tap_sweep_post        (tap_sweep_post),
      .trace_tap_pre_rd      (trace_tap_pre_rd),
      .trace_tap_pre_group   (trace_tap_pre_group),
      .tap_trace_pre_flags   (tap_trace_pre_flags),
      .trace_tap_post_rd     (trace_tap_post_rd),
      .trace_tap_post_group  (trace_tap_post_group),
      .tap_trace_post_flags  (tap_trace_post_flags)
  );

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  pb_plast_seq u_seq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .step_req                  (step_req),
      .step_done                 (step_done),
      .regs_seq_enable           (regs_seq_enable),
      .regs_seq_learn            (regs_seq_learn),
      .regs_seq_modulator        (regs_seq_modulator),
      .regs_seq_clear            (regs_seq_clear),
      .regs_seq_step_wr          (regs_seq_step_wr),
      .regs_seq_step_wdata       (regs_seq_step_wdata),
      .regs_seq_hold             (regs_seq_hold),
      .seq_regs_step             (seq_regs_step),
      .seq_regs_stepping         (seq_regs_stepping),
      .seq_regs_clearing         (seq_regs_clearing),
      .seq_regs_phase            (seq_regs_phase),
      .seq_regs_step_cycles_valid(seq_regs_step_cycles_valid),
      .seq_regs_step_cycles      (seq_regs_step_cycles),
      .seq_regs_step_protocol_err(seq_regs_step_protocol_err),
      .seq_regs_step_done        (seq_regs_step_done),
      .seq_tap_step              (seq_tap_step),
      .seq_tap_closed            (seq_tap_closed),
      .seq_tap_read_bank         (seq_tap_read_bank),
      .seq_tap_clear             (seq_tap_clear),
      .tap_seq_drained           (tap_seq_drained),
      .seq_sweep_start           (seq_sweep_start),
      .seq_sweep_learn           (seq_sweep_learn),
      .seq_sweep_modulator       (seq_sweep_modulator),
      .sweep_seq_done            (sweep_seq_done),
      .seq_sweep_clear_start     (seq_sweep_clear_start),
      .sweep_seq_clear_done      (sweep_seq_clear_done),
      .seq_trace_pass_start      (seq_trace_pass_start),
      .trace_seq_pass_done       (trace_seq_pass_done),
      .seq_trace_clear_start     (seq_trace_clear_start),
      .trace_seq_clear_done      (trace_seq_clear_done)
  );

  // ==========================================================================
  // Traces
  // ==========================================================================
  pb_plast_trace u_trace (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_trace_pass_start (seq_trace_pass_start),
      .trace_seq_pass_done  (trace_seq_pass_done),
      .seq_trace_clear_start(seq_trace_clear_start),
      .trace_seq_clear_done (trace_seq_clear_done),
      .regs_trace_rule      (regs_rule),
      .sweep_lookup_valid   (sweep_lookup_valid),
      .sweep_lookup_axon    (sweep_lookup_axon),
      .sweep_lookup_neuron  (sweep_lookup_neuron),
      .trace_sweep_x        (trace_sweep_x),
      .trace_sweep_y        (trace_sweep_y),
      .trace_tap_pre_rd     (trace_tap_pre_rd),
      .trace_tap_pre_group  (trace_tap_pre_group),
      .tap_trace_pre_flags  (tap_trace_pre_flags),
      .trace_tap_post_rd    (trace_tap_post_rd),
      .trace_tap_post_group (trace_tap_post_group),
      .tap_trace_post_flags (tap_trace_post_flags),
      .regs_trace_win_req   (regs_trace_win_req),
      .regs_trace_win_we    (regs_trace_win_we),
      .regs_trace_win_sel   (regs_trace_win_sel),
      .regs_trace_win_index (regs_trace_win_index),
      .regs_trace_win_wdata (regs_trace_win_wdata),
      .trace_regs_win_ack   (trace_regs_win_ack),
      .trace_regs_win_rdata (trace_regs_win_rdata)
  );

  // ==========================================================================
  // Sweep
  // ==========================================================================
  pb_plast_sweep u_sweep (
      .clk                  (clk),
      .rst_n                (rst_n),
      .seq_sweep_start      (seq_sweep_start),
      .seq_sweep_learn      (seq_sweep_learn),
      .seq_sweep_modulator  (seq_sweep_modulator),
      .sweep_seq_done       (sweep_seq_done),
      .seq_sweep_clear_start(seq_sweep_clear_start),
      .sweep_seq_clear_done (sweep_seq_clear_done),
      .regs_sweep_rule      (regs_rule),
      .regs_sweep_window    (regs_window),
      .sweep_lookup_valid   (sweep_lookup_valid),
      .sweep_lookup_axon    (sweep_lookup_axon),
      .sweep_lookup_neuron  (sweep_lookup_neuron),
      .tap_sweep_pre        (tap_sweep_pre),
      .tap_sweep_post       (tap_sweep_post),
      .trace_sweep_x        (trace_sweep_x),
      .trace_sweep_y        (trace_sweep_y),
      .sweep_wb_push        (sweep_wb_push),
      .sweep_wb_update      (sweep_wb_update),
      .wb_sweep_pop         (wb_sweep_pop),
      .regs_sweep_win_req   (regs_sweep_win_req),
      .regs_sweep_win_we    (regs_sweep_win_we),
      .regs_sweep_win_index (regs_sweep_win_index),
      .regs_sweep_win_wdata (regs_sweep_win_wdata),
      .sweep_regs_win_ack   (sweep_regs_win_ack),
      .sweep_regs_win_rdata (sweep_regs_win_rdata)
  );

  // ==========================================================================
  // Writer and AXI4 master
  // ==========================================================================
  pb_plast_wb #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_wb (
      .clk              (clk),
      .rst_n            (rst_n),
      .axi_rst_n        (axi_rst_n),
      .sweep_wb_push    (sweep_wb_push),
      .sweep_wb_update  (sweep_wb_update),
      .wb_sweep_pop     (wb_sweep_pop),
      .regs_wb_rule     (regs_rule),
      .regs_wb_window   (regs_window),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .wb_regs_busy     (wb_regs_busy),
      .wb_regs_write_ok (wb_regs_write_ok),
      .wb_regs_read_err (wb_regs_read_err),
      .wb_regs_write_err(wb_regs_write_err),
      .wb_regs_stray    (wb_regs_stray),
      .wb_regs_dropped  (wb_regs_dropped)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  pb_plast_regs #(
      .APB_ADDR_W(APB_ADDR_W)
  ) u_regs (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_apb_psel                (s_apb_psel),
      .s_apb_penable             (s_apb_penable),
      .s_apb_pwrite              (s_apb_pwrite),
      .s_apb_paddr               (s_apb_paddr),
      .s_apb_pwdata              (s_apb_pwdata),
      .s_apb_prdata              (s_apb_prdata),
      .s_apb_pready              (s_apb_pready),
      .s_apb_pslverr             (s_apb_pslverr),
      .regs_seq_enable           (regs_seq_enable),
      .regs_seq_learn            (regs_seq_learn),
      .regs_seq_modulator        (regs_seq_modulator),
      .regs_seq_clear            (regs_seq_clear),
      .regs_seq_step_wr          (regs_seq_step_wr),
      .regs_seq_step_wdata       (regs_seq_step_wdata),
      .regs_seq_hold             (regs_seq_hold),
      .regs_rule                 (regs_rule),
      .regs_window               (regs_window),
      .seq_regs_step             (seq_regs_step),
      .seq_regs_stepping         (seq_regs_stepping),
      .seq_regs_clearing         (seq_regs_clearing),
      .seq_regs_phase            (seq_regs_phase),
      .seq_regs_step_cycles_valid(seq_regs_step_cycles_valid),
      .seq_regs_step_cycles      (seq_regs_step_cycles),
      .seq_regs_step_protocol_err(seq_regs_step_protocol_err),
      .seq_regs_step_done        (seq_regs_step_done),
      .tap_regs_pre_recorded     (tap_regs_pre_recorded),
      .tap_regs_post_recorded    (tap_regs_post_recorded),
      .tap_regs_late             (tap_regs_late),
      .tap_regs_out_of_window    (tap_regs_out_of_window),
      .sweep_regs_update         (sweep_wb_push),
      .wb_regs_busy              (wb_regs_busy),
      .wb_regs_write_ok          (wb_regs_write_ok),
      .wb_regs_read_err          (wb_regs_read_err),
      .wb_regs_write_err         (wb_regs_write_err),
      .wb_regs_stray             (wb_regs_stray),
      .wb_regs_dropped           (wb_regs_dropped),
      .regs_sweep_win_req        (regs_sweep_win_req),
      .regs_sweep_win_we         (regs_sweep_win_we),
      .regs_sweep_win_index      (regs_sweep_win_index),
      .regs_sweep_win_wdata      (regs_sweep_win_wdata),
      .sweep_regs_win_ack        (sweep_regs_win_ack),
      .sweep_regs_win_rdata      (sweep_regs_win_rdata),
      .regs_trace_win_req        (regs_trace_win_req),
      .regs_trace_win_we         (regs_trace_win_we),
      .regs_trace_win_sel        (regs_trace_win_sel),
      .regs_trace_win_index      (regs_trace_win_index),
      .regs_trace_win_wdata      (regs_trace_win_wdata),
      .trace_regs_win_ack        (trace_regs_win_ack),
      .trace_regs_win_rdata      (trace_regs_win_rdata)
  );

endmodule
