// ============================================================================
// pb_core.sv : Phoebe-SNN neuron engine top level
// ============================================================================

module pb_core
  import pb_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_ADDR_W = 20,
    parameter int unsigned APB_ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Event ingress
    input  logic                s_axis_evt_tvalid,
    output logic                s_axis_evt_tready,
    input  logic [STREAM_W-1:0] s_axis_evt_tdata,

    // Spike egress
    output logic                m_axis_spk_tvalid,
    input  logic                m_axis_spk_tready,
    output logic [STREAM_W-1:0] m_axis_spk_tdata,

    // Table load port
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [          63:0] s_axi_wdata,
    input  logic [           7:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [  AXI_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [          63:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Registers
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [          31:0] s_apb_pwdata,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    // Timestep barrier
    input  logic step_req,
    output logic step_done
);

  // ==========================================================================
  // Ingress and axon lookup
  // ==========================================================================
  logic                            ingress_fetch_desc_valid;
  logic                            fetch_ingress_desc_ready;
  pb_list_desc_t                   ingress_fetch_desc;

  logic                            ingress_seq_accept;
  logic                            ingress_seq_accept_epoch;
  logic                            ingress_seq_lookup;
  logic                            ingress_seq_lookup_epoch;
  logic           [LIST_LEN_W-1:0] ingress_seq_lookup_length;
  logic                            ingress_regs_accepted;
  logic                            ingress_regs_late;
  logic                            ingress_regs_out_of_window;

  logic           [    STEP_W-1:0] seq_step;
  logic                            seq_ingress_drain_done;
  logic                            seq_step_change;
  logic                            seq_ingress_dispatch_en;

  logic                            tport_axon_req;
  logic                            tport_axon_we;
  logic           [    AXON_W-2:0] tport_axon_addr;
  pb_axon_entry_t [           1:0] tport_axon_wdata;
  logic                            axon_tport_gnt;
  logic                            axon_tport_rvalid;
  pb_axon_entry_t [           1:0] axon_tport_rdata;

  pb_ingress u_ingress (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_axis_evt_tvalid         (s_axis_evt_tvalid),
      .s_axis_evt_tready         (s_axis_evt_tready),
      .s_axis_evt_tdata          (s_axis_evt_tdata),
      .seq_ingress_step          (seq_step),
      .seq_ingress_drain_done    (seq_ingress_drain_done),
      .seq_ingress_step_change   (seq_step_change),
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
      .axon_tport_rdata          (axon_tport_rdata)
  );

  // ==========================================================================
  // Synapse fetch
  // ==========================================================================
  logic        [ SYN_PER_ROW-1:0] fetch_router_valid;
  pb_contrib_t [ SYN_PER_ROW-1:0] fetch_router_contrib;
  logic                           router_fetch_ready;
  logic                           fetch_regs_list_error;

  logic                           tport_syn_req;
  logic                           tport_syn_we;
  logic        [   SYN_ROW_W-1:0] tport_syn_addr;
  logic        [SYN_ROW_BITS-1:0] tport_syn_wdata;
  logic                           syn_tport_gnt;
  logic                           syn_tport_rvalid;
  logic        [SYN_ROW_BITS-1:0] syn_tport_rdata;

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

  // ==========================================================================
  // Bank router
  // ==========================================================================
  logic        [RING_LANES-1:0] router_bank_valid[NUM_BANKS];
  pb_contrib_t [RING_LANES-1:0] router_bank_head [NUM_BANKS];
  logic        [  RETIRE_W-1:0] bank_router_pop  [NUM_BANKS];

  pb_bank_router u_bank_router (
      .clk                 (clk),
      .rst_n               (rst_n),
      .fetch_router_valid  (fetch_router_valid),
      .fetch_router_contrib(fetch_router_contrib),
      .router_fetch_ready  (router_fetch_ready),
      .router_bank_valid   (router_bank_valid),
      .router_bank_head    (router_bank_head),
      .bank_router_pop     (bank_router_pop)
  );

  // ==========================================================================
  // Ring banks and neuron lanes
  // ==========================================================================
  logic                                 seq_phase_start;
  logic                                 seq_step_inc;
  logic                                 seq_sweep_start;
  logic        [          RETIRE_W-1:0] bank_seq_retire        [NUM_BANKS] [2];
  logic        [         NUM_BANKS-1:0] bank_seq_sweep_busy;

  logic        [         NUM_BANKS-1:0] bank_lane_charge_valid;
  logic        [       RING_DATA_W-1:0] bank_lane_charge       [NUM_BANKS];

  logic        [         NUM_BANKS-1:0] tport_ring_req;
  logic        [SLOT_W+RING_WORD_W-1:0] tport_ring_addr;
  logic        [         NUM_BANKS-1:0] ring_tport_gnt;
  logic        [         NUM_BANKS-1:0] ring_tport_rvalid;
  logic        [       RING_DATA_W-1:0] ring_tport_rdata       [NUM_BANKS];

  pb_profile_t [      NUM_PROFILES-1:0] regs_lane_profiles;
  logic        [         NUM_BANKS-1:0] lane_egress_valid;
  logic        [         NUM_BANKS-1:0] lane_egress_spike;
  logic        [           LOCAL_W-1:0] lane_egress_index      [NUM_BANKS];
  logic        [         NUM_BANKS-1:0] lane_seq_done;

  logic        [         NUM_BANKS-1:0] tport_nstate_req;
  logic                                 tport_nstate_we;
  logic        [    NSTATE_WORD_AW-1:0] tport_nstate_addr;
  logic        [     NSTATE_DATA_W-1:0] tport_nstate_wdata;
  logic        [         NUM_BANKS-1:0] nstate_tport_gnt;
  logic        [         NUM_BANKS-1:0] nstate_tport_rvalid;
  logic        [     NSTATE_DATA_W-1:0] nstate_tport_rdata     [NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    pb_ring_bank u_ring_bank (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .router_bank_valid     (router_bank_valid[b]),
        .router_bank_head      (router_bank_head[b]),
        .bank_router_pop       (bank_router_pop[b]),
        .seq_bank_step         (seq_step[SLOT_W-1:0]),
        .seq_bank_phase_start  (seq_phase_start),
        .seq_bank_step_inc     (seq_step_inc),
        .seq_bank_sweep_start  (seq_sweep_start),
        .bank_seq_sweep_busy   (bank_seq_sweep_busy[b]),
        .bank_seq_retire       (bank_seq_retire[b]),
        .bank_lane_charge_valid(bank_lane_charge_valid[b]),
        .bank_lane_charge      (bank_lane_charge[b]),
        .tport_ring_req        (tport_ring_req[b]),
        .tport_ring_addr       (tport_ring_addr),
        .ring_tport_gnt        (ring_tport_gnt[b]),
        .ring_tport_rvalid     (ring_tport_rvalid[b]),
        .ring_tport_rdata      (ring_tport_rdata[b])
    );

    pb_neuron_lane u_neuron_lane (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .bank_lane_charge_valid(bank_lane_charge_valid[b]),
        .bank_lane_charge      (bank_lane_charge[b]),
        .regs_lane_profiles    (regs_lane_profiles),
        .lane_egress_valid     (lane_egress_valid[b]),
        .lane_egress_spike     (lane_egress_spike[b]),
        .lane_egress_index     (lane_egress_index[b]),
        .lane_seq_done         (lane_seq_done[b]),
        .tport_nstate_req      (tport_nstate_req[b]),
        .tport_nstate_we       (tport_nstate_we),
        .tport_nstate_addr     (tport_nstate_addr),
        .tport_nstate_wdata    (tport_nstate_wdata),
        .nstate_tport_gnt      (nstate_tport_gnt[b]),
        .nstate_tport_rvalid   (nstate_tport_rvalid[b]),
        .nstate_tport_rdata    (nstate_tport_rdata[b])
    );
  end

  // ==========================================================================
  // Spike egress
  // ==========================================================================
  logic egress_seq_done;
  logic egress_regs_spike;

  pb_spike_egress u_spike_egress (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_egress_valid(lane_egress_valid),
      .lane_egress_spike(lane_egress_spike),
      .lane_egress_index(lane_egress_index[0]),
      .seq_egress_start (seq_phase_start),
      .seq_egress_step  (seq_step),
      .egress_seq_done  (egress_seq_done),
      .egress_regs_spike(egress_regs_spike),
      .m_axis_spk_tvalid(m_axis_spk_tvalid),
      .m_axis_spk_tready(m_axis_spk_tready),
      .m_axis_spk_tdata (m_axis_spk_tdata)
  );

  // ==========================================================================
  // Step sequencer
  // ==========================================================================
  logic                                        regs_seq_enable;
  logic                                        regs_seq_ring_clear;
  logic                                        regs_seq_step_wr;
  logic [                          STEP_W-1:0] regs_seq_step_wdata;
  logic                                        regs_seq_profile_pending;
  logic                                        seq_regs_phase_busy;
  logic                                        seq_regs_stepping;
  logic                                        seq_regs_idle;
  logic                                        seq_regs_sweep_busy;
  logic                                        seq_regs_ring_clear_err;
  logic                                        seq_regs_step_wr_err;
  logic                                        seq_regs_step_wr_taken;
  logic                                        seq_regs_step_req_err;
  logic                                        seq_regs_step_done;
  logic                                        seq_regs_phase_cycles_valid;
  logic [                                15:0] seq_regs_phase_cycles;
  logic [$clog2(2*NUM_BANKS*RING_LANES+1)-1:0] seq_regs_retired;

  pb_step_seq u_step_seq (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .step_req                   (step_req),
      .step_done                  (step_done),
      .seq_step                   (seq_step),
      .seq_step_change            (seq_step_change),
      .seq_step_inc               (seq_step_inc),
      .seq_ingress_drain_done     (seq_ingress_drain_done),
      .seq_ingress_dispatch_en    (seq_ingress_dispatch_en),
      .ingress_seq_accept         (ingress_seq_accept),
      .ingress_seq_accept_epoch   (ingress_seq_accept_epoch),
      .ingress_seq_lookup         (ingress_seq_lookup),
      .ingress_seq_lookup_epoch   (ingress_seq_lookup_epoch),
      .ingress_seq_lookup_length  (ingress_seq_lookup_length),
      .bank_seq_retire            (bank_seq_retire),
      .bank_seq_sweep_busy        (bank_seq_sweep_busy),
      .seq_phase_start            (seq_phase_start),
      .seq_sweep_start            (seq_sweep_start),
      .lane_seq_done              (lane_seq_done),
      .egress_seq_done            (egress_seq_done),
      .regs_seq_enable            (regs_seq_enable),
      .regs_seq_ring_clear        (regs_seq_ring_clear),
      .regs_seq_step_wr           (regs_seq_step_wr),
      .regs_seq_step_wdata        (regs_seq_step_wdata),
      .regs_seq_profile_pending   (regs_seq_profile_pending),
      .seq_regs_phase_busy        (seq_regs_phase_busy),
      .seq_regs_stepping          (seq_regs_stepping),
      .seq_regs_idle              (seq_regs_idle),
      .seq_regs_sweep_busy        (seq_regs_sweep_busy),
      .seq_regs_ring_clear_err    (seq_regs_ring_clear_err),
      .seq_regs_step_wr_err       (seq_regs_step_wr_err),
      .seq_regs_step_wr_taken     (seq_regs_step_wr_taken),
      .seq_regs_step_req_err      (seq_regs_step_req_err),
      .seq_regs_step_done         (seq_regs_step_done),
      .seq_regs_phase_cycles_valid(seq_regs_phase_cycles_valid),
      .seq_regs_phase_cycles      (seq_regs_phase_cycles),
      .seq_regs_retired           (seq_regs_retired)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================
  pb_regs #(
      .APB_ADDR_W(APB_ADDR_W)
  ) u_regs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .s_apb_psel                 (s_apb_psel),
      .s_apb_penable              (s_apb_penable),
      .s_apb_pwrite               (s_apb_pwrite),
      .s_apb_paddr                (s_apb_paddr),
      .s_apb_pwdata               (s_apb_pwdata),
      .s_apb_prdata               (s_apb_prdata),
      .s_apb_pready               (s_apb_pready),
      .s_apb_pslverr              (s_apb_pslverr),
      .regs_seq_enable            (regs_seq_enable),
      .regs_seq_ring_clear        (regs_seq_ring_clear),
      .regs_seq_step_wr           (regs_seq_step_wr),
      .regs_seq_step_wdata        (regs_seq_step_wdata),
      .regs_seq_profile_pending   (regs_seq_profile_pending),
      .regs_lane_profiles         (regs_lane_profiles),
      .seq_regs_step              (seq_step),
      .seq_regs_phase_busy        (seq_regs_phase_busy),
      .seq_regs_stepping          (seq_regs_stepping),
      .seq_regs_idle              (seq_regs_idle),
      .seq_regs_sweep_busy        (seq_regs_sweep_busy),
      .seq_regs_ring_clear_err    (seq_regs_ring_clear_err),
      .seq_regs_step_wr_err       (seq_regs_step_wr_err),
      .seq_regs_step_wr_taken     (seq_regs_step_wr_taken),
      .seq_regs_step_req_err      (seq_regs_step_req_err),
      .seq_regs_step_done         (seq_regs_step_done),
      .seq_regs_phase_cycles_valid(seq_regs_phase_cycles_valid),
      .seq_regs_phase_cycles      (seq_regs_phase_cycles),
      .seq_regs_retired           (seq_regs_retired),
      .ingress_regs_accepted      (ingress_regs_accepted),
      .ingress_regs_late          (ingress_regs_late),
      .ingress_regs_out_of_window (ingress_regs_out_of_window),
      .fetch_regs_list_error      (fetch_regs_list_error),
      .egress_regs_spike          (egress_regs_spike)
  );

  // ==========================================================================
  // Table port
  // ==========================================================================
  pb_table_port #(
      .AXI_ID_W  (AXI_ID_W),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_table_port (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axi_awid          (s_axi_awid),
      .s_axi_awaddr        (s_axi_awaddr),
      .s_axi_awlen         (s_axi_awlen),
      .s_axi_awsize        (s_axi_awsize),
      .s_axi_awburst       (s_axi_awburst),
      .s_axi_awvalid       (s_axi_awvalid),
      .s_axi_awready       (s_axi_awready),
      .s_axi_wdata         (s_axi_wdata),
      .s_axi_wstrb         (s_axi_wstrb),
      .s_axi_wlast         (s_axi_wlast),
      .s_axi_wvalid        (s_axi_wvalid),
      .s_axi_wready        (s_axi_wready),
      .s_axi_bid           (s_axi_bid),
      .s_axi_bresp         (s_axi_bresp),
      .s_axi_bvalid        (s_axi_bvalid),
      .s_axi_bready        (s_axi_bready),
      .s_axi_arid          (s_axi_arid),
      .s_axi_araddr        (s_axi_araddr),
      .s_axi_arlen         (s_axi_arlen),
      .s_axi_arsize        (s_axi_arsize),
      .s_axi_arburst       (s_axi_arburst),
      .s_axi_arvalid       (s_axi_arvalid),
      .s_axi_arready       (s_axi_arready),
      .s_axi_rid           (s_axi_rid),
      .s_axi_rdata         (s_axi_rdata),
      .s_axi_rresp         (s_axi_rresp),
      .s_axi_rlast         (s_axi_rlast),
      .s_axi_rvalid        (s_axi_rvalid),
      .s_axi_rready        (s_axi_rready),
      .seq_tport_phase_busy(seq_regs_phase_busy),
      .tport_axon_req      (tport_axon_req),
      .tport_axon_we       (tport_axon_we),
      .tport_axon_addr     (tport_axon_addr),
      .tport_axon_wdata    (tport_axon_wdata),
      .axon_tport_gnt      (axon_tport_gnt),
      .axon_tport_rvalid   (axon_tport_rvalid),
      .axon_tport_rdata    (axon_tport_rdata),
      .tport_syn_req       (tport_syn_req),
      .tport_syn_we        (tport_syn_we),
      .tport_syn_addr      (tport_syn_addr),
      .tport_syn_wdata     (tport_syn_wdata),
      .syn_tport_gnt       (syn_tport_gnt),
      .syn_tport_rvalid    (syn_tport_rvalid),
      .syn_tport_rdata     (syn_tport_rdata),
      .tport_nstate_req    (tport_nstate_req),
      .tport_nstate_we     (tport_nstate_we),
      .tport_nstate_addr   (tport_nstate_addr),
      .tport_nstate_wdata  (tport_nstate_wdata),
      .nstate_tport_gnt    (nstate_tport_gnt),
      .nstate_tport_rvalid (nstate_tport_rvalid),
      .nstate_tport_rdata  (nstate_tport_rdata),
      .tport_ring_req      (tport_ring_req),
      .tport_ring_addr     (tport_ring_addr),
      .ring_tport_gnt      (ring_tport_gnt),
      .ring_tport_rvalid   (ring_tport_rvalid),
      .ring_tport_rdata    (ring_tport_rdata)
  );

endmodule
