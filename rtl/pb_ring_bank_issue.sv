// ============================================================================
// pb_ring_bank_issue.sv : ring bank combiner, Clear walk and read arbiter
// ============================================================================

module pb_ring_bank_issue
  import pb_pkg::*;
#(
    localparam int unsigned LANE_W = $clog2(RING_LANES),
    localparam int unsigned ADDR_W = SLOT_W + RING_WORD_W
) (
    input logic clk,
    input logic rst_n,

    // Router head
    input  logic        [RING_LANES-1:0] router_bank_valid,
    input  pb_contrib_t [RING_LANES-1:0] router_bank_head,
    output logic        [  RETIRE_W-1:0] bank_router_pop,

    // Sequencer
    input logic [SLOT_W-1:0] seq_bank_step,
    input logic              seq_bank_phase_start,
    input logic              seq_bank_step_inc,

    // Sweep running, armed or starting
    input logic sweep_block,

    // Registered ring read
    input  logic              read_valid,
    input  logic [ADDR_W-1:0] read_addr,
    output logic              read_issue,

    // Accumulate lane issue
    output logic                           issue_rmw_valid_s0,
    output logic                           issue_rmw_write_s0,
    output logic        [RING_MACRO_W-1:0] issue_rmw_macro_s0,
    output logic        [ RING_WORD_W-1:0] issue_rmw_word_s0,
    output logic        [      LANE_W-1:0] issue_rmw_lane_s0,
    output logic                           issue_rmw_epoch_s0,
    output logic        [    RETIRE_W-1:0] issue_rmw_count_s0,
    output logic signed [    WEIGHT_W-1:0] issue_rmw_weight_s0[RING_LANES],

    // Clear issue
    output logic                   issue_rmw_clear_s0,
    output logic [     SLOT_W-1:0] issue_rmw_clear_slot_s0,
    output logic [RING_WORD_W-1:0] issue_rmw_clear_word_s0
);

  // ==========================================================================
  // Constants
  // ==========================================================================
  // The lane consumes one neuron a cycle, so one word lasts RING_LANES cycles
  localparam int unsigned ClearSpacing = RING_LANES;
  localparam int unsigned CadenceW = $clog2(ClearSpacing);
  localparam int unsigned PointerW = RING_WORD_W + 1;
  localparam int unsigned ReadLimit = 8;
  localparam int unsigned ReadWaitW = $clog2(ReadLimit);
  localparam logic [ReadWaitW-1:0] ReadWaitLast = '1;

  // ==========================================================================
  // Clear walk
  // ==========================================================================
  logic                walk_active_q;
  logic [CadenceW-1:0] walk_cadence_q;
  logic [PointerW-1:0] clear_pointer_q;
  logic                clear_issue;
  logic                clear_last;
  logic                clear_next;

  assign clear_issue = walk_active_q && (walk_cadence_q == '0);
  assign clear_last  = clear_pointer_q == PointerW'(RING_WORDS - 1);
  assign clear_next  = seq_bank_phase_start || (walk_active_q && (walk_cadence_q == '1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q   <= 1'b0;
      walk_cadence_q  <= '0;
      clear_pointer_q <= '0;
    end else begin
      if (seq_bank_phase_start) walk_active_q <= 1'b1;
      else if (clear_issue && clear_last) walk_active_q <= 1'b0;

      if (seq_bank_phase_start) walk_cadence_q <= '0;
      else if (walk_active_q) walk_cadence_q <= walk_cadence_q + 1'b1;

      if (seq_bank_phase_start || seq_bank_step_inc) clear_pointer_q <= '0;
      else if (clear_issue) clear_pointer_q <= clear_pointer_q + 1'b1;
    end
  end

  assign issue_rmw_clear_s0      = clear_issue;
  assign issue_rmw_clear_slot_s0 = seq_bank_step;
  assign issue_rmw_clear_word_s0 = clear_pointer_q[RING_WORD_W-1:0];

  // ==========================================================================
  // Combining
  // ==========================================================================
  logic [LOCAL_W-1:0] head_local[RING_LANES];
  logic [RING_LANES-1:0] head_member;

  for (genvar j = 0; j < RING_LANES; j++) begin : g_local
    assign head_local[j] = router_bank_head[j].neuron[NEURON_W-1:BANK_W];
  end

  logic [RING_LANES-1:0] head_same;

  assign head_same[0] = 1'b1;
  for (genvar j = 1; j < RING_LANES; j++) begin : g_same
    assign head_same[j] = (head_local[j] == head_local[0])
        && (router_bank_head[j].slot == router_bank_head[0].slot)
        && (router_bank_head[j].epoch == router_bank_head[0].epoch)
        && (router_bank_head[j].delay16 == router_bank_head[0].delay16);
  end

  // Entry j joins only behind entries 1 to j-1
  always_comb begin
    logic joined;
    joined = 1'b1;
    for (int j = 0; j < RING_LANES; j++) begin
      joined = joined && router_bank_valid[j] && head_same[j];
      head_member[j] = joined;
    end
  end

  logic [RETIRE_W-1:0] head_count;

  always_comb begin
    head_count = '0;
    for (int j = 0; j < RING_LANES; j++) head_count = head_count + RETIRE_W'(head_member[j]);
  end

  // ==========================================================================
  // Target and Clear conflict
  // ==========================================================================
  logic [ RING_WORD_W-1:0] head_word;
  logic [      LANE_W-1:0] head_lane;
  logic [    PointerW-1:0] head_pointer;
  logic                    head_to_stage;
  logic [RING_MACRO_W-1:0] head_macro;
  logic                    head_ready;

  assign head_word = head_local[0][LOCAL_W-1:LANE_W];
  assign head_lane = head_local[0][LANE_W-1:0];

  // The increment cycle already decides with the pointer at zero
  assign head_pointer = seq_bank_step_inc ? '0 : clear_pointer_q;
  assign head_to_stage = router_bank_head[0].delay16
      && (router_bank_head[0].epoch == seq_bank_step[0])
      && ({1'b0, head_word} >= head_pointer);
  assign head_macro = head_to_stage ? RING_STAGE_MACRO : RING_MACRO_W'(router_bank_head[0].slot);

  assign head_ready = router_bank_valid[0]
      && !(clear_issue && (head_to_stage || (router_bank_head[0].slot == seq_bank_step)));

  // ==========================================================================
  // Read arbiter
  // ==========================================================================
  logic [     SLOT_W-1:0] read_slot;
  logic [RING_WORD_W-1:0] read_word;
  logic                   read_clear_now;
  logic                   read_clear_next;
  logic [  ReadWaitW-1:0] read_wait_q;
  logic                   read_urgent;
  logic                   read_grant;
  logic                   acc_issue;

  assign read_slot = read_addr[ADDR_W-1:RING_WORD_W];
  assign read_word = read_addr[RING_WORD_W-1:0];
  assign read_clear_now = clear_issue && (read_slot == seq_bank_step);
  assign read_clear_next = clear_next && (read_slot == seq_bank_step);

  // A held read takes the issue slot in its eighth cycle, or in its seventh
  // when a Clear of its slot would take the eighth. The read is a bank
  // register, so the decision has no input from the table port.
  assign read_urgent = (read_wait_q == ReadWaitLast)
      || ((read_wait_q == ReadWaitLast - 1'b1) && read_clear_next);

  assign read_grant = read_valid && !sweep_block && !read_clear_now && (read_urgent || !head_ready);
  assign acc_issue = head_ready && !sweep_block && !read_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= '0;
    end else begin
      if (!read_valid || read_grant) read_wait_q <= '0;
      else if (read_wait_q != ReadWaitLast) read_wait_q <= read_wait_q + 1'b1;
    end
  end

  assign read_issue = read_grant;

  // ==========================================================================
  // Issue
  // ==========================================================================
  assign bank_router_pop    = acc_issue ? head_count : '0;

  assign issue_rmw_valid_s0 = acc_issue || read_grant;
  assign issue_rmw_write_s0 = acc_issue;
  assign issue_rmw_macro_s0 = read_grant ? RING_MACRO_W'(read_slot) : head_macro;
  assign issue_rmw_word_s0  = read_grant ? read_word : head_word;
  assign issue_rmw_lane_s0  = head_lane;
  assign issue_rmw_epoch_s0 = router_bank_head[0].epoch;
  assign issue_rmw_count_s0 = head_count;

  // A ring read carries zero weights, so its modify leaves the word unchanged
  for (genvar j = 0; j < RING_LANES; j++) begin : g_weight
    assign issue_rmw_weight_s0[j] = (acc_issue && head_member[j]) ? router_bank_head[j].weight : '0;
  end

endmodule
