// ============================================================================
// pb_ring_bank.sv : delay-ring accumulator bank
// ============================================================================

module pb_ring_bank
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Router head
    input  logic        [RING_LANES-1:0] router_bank_valid,
    input  pb_contrib_t [RING_LANES-1:0] router_bank_head,
    output logic        [  RETIRE_W-1:0] bank_router_pop,

    // Sequencer
    input  logic [  SLOT_W-1:0] seq_bank_step,
    input  logic                seq_bank_phase_start,
    input  logic                seq_bank_step_inc,
    input  logic                seq_bank_sweep_start,
    output logic                bank_seq_sweep_busy,
    output logic [RETIRE_W-1:0] bank_seq_retire     [2],

    // Neuron lane
    output logic                   bank_lane_charge_valid,
    output logic [RING_DATA_W-1:0] bank_lane_charge,

    // Table port
    input  logic                          tport_ring_req,
    input  logic [SLOT_W+RING_WORD_W-1:0] tport_ring_addr,
    output logic                          ring_tport_gnt,
    output logic                          ring_tport_rvalid,
    output logic [       RING_DATA_W-1:0] ring_tport_rdata
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  localparam int unsigned LaneW = $clog2(RING_LANES);
  localparam int unsigned RamWords = 128;
  localparam int unsigned RamAddrW = $clog2(RamWords);

  if (RING_WORDS > RamWords) begin : g_size_check
    $error("a bank needs more words than one macro holds");
  end

  // ==========================================================================
  // Sweep
  // ==========================================================================
  typedef enum logic [1:0] {
    SWEEP_IDLE,
    SWEEP_ARMED,
    SWEEP_RUN
  } sweep_state_e;

  sweep_state_e                   sweep_state_q;
  logic         [RING_WORD_W-1:0] sweep_word_q;
  logic                           sweep_run;
  logic                           sweep_block;

  assign sweep_run = sweep_state_q == SWEEP_RUN;

  // Reset arms a sweep, which starts in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_state_q <= SWEEP_ARMED;
      sweep_word_q  <= '0;
    end else begin
      if (seq_bank_sweep_start || (sweep_state_q == SWEEP_ARMED)) begin
        sweep_state_q <= SWEEP_RUN;
        sweep_word_q  <= '0;
      end else if (sweep_run) begin
        if (sweep_word_q == RING_WORD_W'(RING_WORDS - 1)) sweep_state_q <= SWEEP_IDLE;
        sweep_word_q <= sweep_word_q + 1'b1;
      end
    end
  end

  assign sweep_block         = (sweep_state_q != SWEEP_IDLE) || seq_bank_sweep_start;
  assign bank_seq_sweep_busy = sweep_run;

  // ==========================================================================
  // Ring read request
  // ==========================================================================
  // The table port's request is taken into a skid buffer at the boundary, so
  // its grant comes from a flop and the issue decision sees only bank flops.
  logic                          read_ready;
  logic                          read_valid;
  logic                          read_issue;
  logic [SLOT_W+RING_WORD_W-1:0] read_addr;

  pb_skid #(
      .WIDTH(SLOT_W + RING_WORD_W)
  ) u_read_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tport_ring_req),
      .in_ready (read_ready),
      .in_data  (tport_ring_addr),
      .out_valid(read_valid),
      .out_ready(read_issue),
      .out_data (read_addr)
  );

  assign ring_tport_gnt = tport_ring_req && read_ready;

  // ==========================================================================
  // Issue
  // ==========================================================================
  logic                           issue_rmw_valid_s0;
  logic                           issue_rmw_write_s0;
  logic        [RING_MACRO_W-1:0] issue_rmw_macro_s0;
  logic        [ RING_WORD_W-1:0] issue_rmw_word_s0;
  logic        [       LaneW-1:0] issue_rmw_lane_s0;
  logic                           issue_rmw_epoch_s0;
  logic        [    RETIRE_W-1:0] issue_rmw_count_s0;
  logic signed [    WEIGHT_W-1:0] issue_rmw_weight_s0     [RING_LANES];
  logic                           issue_rmw_clear_s0;
  logic        [      SLOT_W-1:0] issue_rmw_clear_slot_s0;
  logic        [ RING_WORD_W-1:0] issue_rmw_clear_word_s0;

  pb_ring_bank_issue u_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .router_bank_valid      (router_bank_valid),
      .router_bank_head       (router_bank_head),
      .bank_router_pop        (bank_router_pop),
      .seq_bank_step          (seq_bank_step),
      .seq_bank_phase_start   (seq_bank_phase_start),
      .seq_bank_step_inc      (seq_bank_step_inc),
      .sweep_block            (sweep_block),
      .read_valid             (read_valid),
      .read_addr              (read_addr),
      .read_issue             (read_issue),
      .issue_rmw_valid_s0     (issue_rmw_valid_s0),
      .issue_rmw_write_s0     (issue_rmw_write_s0),
      .issue_rmw_macro_s0     (issue_rmw_macro_s0),
      .issue_rmw_word_s0      (issue_rmw_word_s0),
      .issue_rmw_lane_s0      (issue_rmw_lane_s0),
      .issue_rmw_epoch_s0     (issue_rmw_epoch_s0),
      .issue_rmw_count_s0     (issue_rmw_count_s0),
      .issue_rmw_weight_s0    (issue_rmw_weight_s0),
      .issue_rmw_clear_s0     (issue_rmw_clear_s0),
      .issue_rmw_clear_slot_s0(issue_rmw_clear_slot_s0),
      .issue_rmw_clear_word_s0(issue_rmw_clear_word_s0)
  );

  // ==========================================================================
  // Read-modify-write pipeline
  // ==========================================================================
  logic                    rmw_ram_acc_re_s1;
  logic [RING_MACRO_W-1:0] rmw_ram_acc_macro_s1;
  logic [ RING_WORD_W-1:0] rmw_ram_acc_raddr_s1;
  logic                    rmw_ram_slot_re_s1;
  logic                    rmw_ram_stage_re_s1;
  logic [      SLOT_W-1:0] rmw_ram_clear_slot_s1;
  logic [ RING_WORD_W-1:0] rmw_ram_clear_raddr_s1;
  logic                    rmw_ram_acc_we_s4;
  logic [RING_MACRO_W-1:0] rmw_ram_acc_macro_s4;
  logic [ RING_WORD_W-1:0] rmw_ram_acc_waddr_s4;
  logic [ RING_DATA_W-1:0] rmw_ram_acc_wdata_s4;
  logic                    rmw_ram_clear_we_s4;
  logic [      SLOT_W-1:0] rmw_ram_clear_slot_s4;
  logic [ RING_WORD_W-1:0] rmw_ram_clear_waddr_s4;
  logic [ RING_DATA_W-1:0] rmw_ram_clear_wdata_s4;
  logic [ RING_DATA_W-1:0] ram_rmw_rdata          [RING_MACROS];

  pb_ring_bank_rmw u_rmw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .issue_rmw_valid_s0     (issue_rmw_valid_s0),
      .issue_rmw_write_s0     (issue_rmw_write_s0),
      .issue_rmw_macro_s0     (issue_rmw_macro_s0),
      .issue_rmw_word_s0      (issue_rmw_word_s0),
      .issue_rmw_lane_s0      (issue_rmw_lane_s0),
      .issue_rmw_epoch_s0     (issue_rmw_epoch_s0),
      .issue_rmw_count_s0     (issue_rmw_count_s0),
      .issue_rmw_weight_s0    (issue_rmw_weight_s0),
      .issue_rmw_clear_s0     (issue_rmw_clear_s0),
      .issue_rmw_clear_slot_s0(issue_rmw_clear_slot_s0),
      .issue_rmw_clear_word_s0(issue_rmw_clear_word_s0),
      .rmw_ram_acc_re_s1      (rmw_ram_acc_re_s1),
      .rmw_ram_acc_macro_s1   (rmw_ram_acc_macro_s1),
      .rmw_ram_acc_raddr_s1   (rmw_ram_acc_raddr_s1),
      .rmw_ram_slot_re_s1     (rmw_ram_slot_re_s1),
      .rmw_ram_stage_re_s1    (rmw_ram_stage_re_s1),
      .rmw_ram_clear_slot_s1  (rmw_ram_clear_slot_s1),
      .rmw_ram_clear_raddr_s1 (rmw_ram_clear_raddr_s1),
      .ram_rmw_rdata          (ram_rmw_rdata),
      .rmw_ram_acc_we_s4      (rmw_ram_acc_we_s4),
      .rmw_ram_acc_macro_s4   (rmw_ram_acc_macro_s4),
      .rmw_ram_acc_waddr_s4   (rmw_ram_acc_waddr_s4),
      .rmw_ram_acc_wdata_s4   (rmw_ram_acc_wdata_s4),
      .rmw_ram_clear_we_s4    (rmw_ram_clear_we_s4),
      .rmw_ram_clear_slot_s4  (rmw_ram_clear_slot_s4),
      .rmw_ram_clear_waddr_s4 (rmw_ram_clear_waddr_s4),
      .rmw_ram_clear_wdata_s4 (rmw_ram_clear_wdata_s4),
      .bank_seq_retire        (bank_seq_retire),
      .bank_lane_charge_valid (bank_lane_charge_valid),
      .bank_lane_charge       (bank_lane_charge),
      .ring_tport_rvalid      (ring_tport_rvalid),
      .ring_tport_rdata       (ring_tport_rdata)
  );

  // ==========================================================================
  // Macros
  // ==========================================================================
  // The accumulate lane and the Clear never use one macro in the same cycle,
  // so each port has at most one user besides the sweep.
  logic                   ram_re   [RING_MACROS];
  logic [   RamAddrW-1:0] ram_raddr[RING_MACROS];
  logic                   ram_we   [RING_MACROS];
  logic [   RamAddrW-1:0] ram_waddr[RING_MACROS];
  logic [RING_DATA_W-1:0] ram_wdata[RING_MACROS];

  for (genvar m = 0; m < RING_MACROS; m++) begin : g_ram
    localparam logic [RING_MACRO_W-1:0] Macro = RING_MACRO_W'(m);
    localparam bit IsStage = Macro == RING_STAGE_MACRO;

    logic acc_read;
    logic clear_read;
    logic acc_write;
    logic clear_write;

    assign acc_read  = rmw_ram_acc_re_s1 && (rmw_ram_acc_macro_s1 == Macro);
    assign acc_write = rmw_ram_acc_we_s4 && (rmw_ram_acc_macro_s4 == Macro);

    if (IsStage) begin : g_stage
      assign clear_read  = rmw_ram_stage_re_s1;
      assign clear_write = rmw_ram_clear_we_s4;
    end else begin : g_slot
      assign clear_read  = rmw_ram_slot_re_s1 && (RING_MACRO_W'(rmw_ram_clear_slot_s1) == Macro);
      assign clear_write = rmw_ram_clear_we_s4 && (RING_MACRO_W'(rmw_ram_clear_slot_s4) == Macro);
    end

    // Read port
    assign ram_re[m] = acc_read || clear_read;
    assign ram_raddr[m] = RamAddrW'(acc_read ? rmw_ram_acc_raddr_s1 : rmw_ram_clear_raddr_s1);

    // Write port
    always_comb begin
      if (sweep_run) begin
        ram_we[m]    = 1'b1;
        ram_waddr[m] = RamAddrW'(sweep_word_q);
        ram_wdata[m] = '0;
      end else if (acc_write) begin
        ram_we[m]    = 1'b1;
        ram_waddr[m] = RamAddrW'(rmw_ram_acc_waddr_s4);
        ram_wdata[m] = rmw_ram_acc_wdata_s4;
      end else begin
        ram_we[m]    = clear_write;
        ram_waddr[m] = RamAddrW'(rmw_ram_clear_waddr_s4);
        ram_wdata[m] = IsStage ? '0 : rmw_ram_clear_wdata_s4;
      end
    end

    pb_ram_1r1w_128x64 u_ram (
        .clk  (clk),
        .re   (ram_re[m]),
        .raddr(ram_raddr[m]),
        .rdata(ram_rmw_rdata[m]),
        .we   (ram_we[m]),
        .waddr(ram_waddr[m]),
        .wdata(ram_wdata[m])
    );
  end

endmodule
