// ============================================================================
// pb_mesh_barrier.sv : step handshake and marker barrier
// ============================================================================

module pb_mesh_barrier
  import pb_mesh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tile handshake
    output logic step_req,
    input  logic step_done,

    // Registers
    input  logic                 regs_ctrl_run,
    input  logic                 regs_ctrl_tile_en,
    input  logic                 regs_ctrl_flush,
    input  logic                 regs_barrier_stop_en,
    input  logic [   STEP_W-1:0] regs_barrier_stop_step,
    input  logic                 regs_barrier_step_write,
    input  logic [   STEP_W-1:0] regs_barrier_step_wdata,
    output logic                 barrier_regs_busy,
    output logic [   STEP_W-1:0] barrier_step,
    output logic                 barrier_regs_armed,
    output logic                 barrier_regs_step_req,
    output logic                 barrier_regs_step_done,
    output logic                 barrier_regs_step_tile_en,
    output logic [NUM_PORTS-1:0] barrier_regs_sent,
    output logic                 barrier_regs_err_step_protocol,
    output logic                 barrier_regs_complete,
    output logic [COUNTER_W-1:0] barrier_regs_cycles,

    // Injection
    output logic barrier_inject_open,
    output logic barrier_inject_marker_req,
    // The pending marker is reported by the register file and checked by the
    // bound checker, not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic inject_barrier_marker_pending,
    /* verilator lint_on UNUSEDSIGNAL */

    // Marker wave
    input  logic [NUM_PORTS-1:0] input_barrier_seen,
    input  logic [NUM_PORTS-1:0] input_barrier_take,
    input  logic [NUM_LINKS-1:0] switch_edge,
    output logic [NUM_PORTS-1:0] barrier_switch_marker_req,
    input  logic [NUM_PORTS-1:0] switch_barrier_marker_sent,
    input  logic                 eject_barrier_marker,
    input  logic [   STEP_W-1:0] eject_barrier_marker_step,
    output logic                 barrier_input_release
);

  typedef enum logic [1:0] {
    HS_IDLE,
    HS_REQ,
    HS_DONE
  } handshake_state_e;

  // Inputs that feed each output, one bit per input in port order
  localparam logic [NUM_PORTS-1:0] FeedNorth = 5'b11110;
  localparam logic [NUM_PORTS-1:0] FeedEast = 5'b11000;
  localparam logic [NUM_PORTS-1:0] FeedSouth = 5'b11011;
  localparam logic [NUM_PORTS-1:0] FeedWest = 5'b10010;
  localparam logic [NUM_PORTS-1:0] FeedLocal = 5'b11111;
  localparam logic [NUM_PORTS-1:0][NUM_PORTS-1:0] Feeders = {
    FeedLocal, FeedWest, FeedSouth, FeedEast, FeedNorth
  };

  // ==========================================================================
  // Declarations
  // ==========================================================================
  handshake_state_e                 state_q;
  handshake_state_e                 state_next;
  logic                             step_done_q;
  logic                             step_done_prev_q;
  logic                             step_req_q;
  logic                             step_tile_en_q;
  logic                             open_q;
  logic                             protocol_err_q;
  logic                             armed_q;
  logic             [   STEP_W-1:0] step_q;
  logic             [   STEP_W-1:0] step_next;
  logic                             step_load;
  logic                             armed_load;

  logic                             stop_hit;
  logic                             step_start;
  logic                             done_seen;
  logic                             marker_req;

  logic             [NUM_PORTS-1:0] seen;
  logic             [NUM_PORTS-1:0] feeders_seen;
  logic             [NUM_PORTS-1:0] issued_q;
  logic                             issued_load;
  logic                             local_marker;
  logic                             local_sent_load;
  logic                             local_sent_q;
  logic             [NUM_PORTS-1:0] sent;
  logic             [NUM_PORTS-1:0] marker_req_q;
  logic             [NUM_PORTS-1:0] marker_req_next;
  logic                             complete;
  logic                             flags_clear;

  logic                             count_stop;
  logic                             counting_load;
  logic                             count_load;
  logic                             cycles_load;
  logic                             counting_q;
  logic             [COUNTER_W-1:0] count_q;
  logic             [COUNTER_W-1:0] cycles_q;

  // ==========================================================================
  // Step start
  // ==========================================================================
  assign stop_hit = regs_barrier_stop_en && (step_q == regs_barrier_stop_step);
  assign step_start = armed_q && regs_ctrl_run && !stop_hit && !step_done_q && (state_q == HS_IDLE);

  // ==========================================================================
  // Tile handshake
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_done_q      <= 1'b0;
      step_done_prev_q <= 1'b0;
    end else begin
      step_done_q      <= step_done;
      step_done_prev_q <= step_done_q;
    end
  end

  assign done_seen = (state_q == HS_REQ) && step_done_q;

  always_comb begin
    state_next = state_q;
    unique case (state_q)
      HS_IDLE: begin
        if (step_start && regs_ctrl_tile_en) state_next = HS_REQ;
      end
      HS_REQ: begin
        if (step_done_q) state_next = HS_DONE;
      end
      HS_DONE: begin
        if (!step_done_q) state_next = HS_IDLE;
      end
      default: state_next = HS_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= HS_IDLE;
      step_req_q <= 1'b0;
      open_q     <= 1'b0;
    end else begin
      state_q    <= state_next;
      step_req_q <= state_next == HS_REQ;
      open_q     <= (state_next == HS_REQ) && !step_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_tile_en_q <= 1'b0;
    end else if (step_start) begin
      step_tile_en_q <= regs_ctrl_tile_en;
    end
  end

  // A rise of step_done with no request out is flagged and otherwise ignored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protocol_err_q <= 1'b0;
    end else begin
      protocol_err_q <= step_done_q && !step_done_prev_q && (state_q == HS_IDLE);
    end
  end

  // Without the tile the marker goes out as the step starts
  assign marker_req = done_seen || (step_start && !regs_ctrl_tile_en);

  // ==========================================================================
  // Step number and ARMED
  // ==========================================================================
  assign step_load  = regs_barrier_step_write || complete;
  assign step_next  = regs_barrier_step_write ? regs_barrier_step_wdata : step_q + STEP_W'(1);
  assign armed_load = step_load || step_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= '0;
    else if (step_load) step_q <= step_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_q <= 1'b1;
    else if (armed_load) armed_q <= step_load;
  end

  // ==========================================================================
  // Marker requests and sent flags
  // ==========================================================================
  // Edge inputs have seen every marker and edge outputs have sent it. A
  // marker counts as seen in the cycle its input takes it, so the request
  // flop rises together with the hold flag.
  assign seen = input_barrier_seen | input_barrier_take | {1'b0, switch_edge};
  assign sent = {local_sent_q, issued_q[NUM_LINKS-1:0] | switch_edge};

  // Only a marker that the local output sent in this barrier counts. One
  // sent before a STEP write or FLUSH can still be on its way through
  // ejection, even with the router empty, and must not stand in for the
  // marker of the new barrier, whatever its step.
  assign local_marker = eject_barrier_marker && (eject_barrier_marker_step == step_q)
                     && issued_q[PORT_LOCAL];

  assign complete = &sent;
  assign flags_clear = complete || regs_barrier_step_write || regs_ctrl_flush;

  // The request is cut in the cycle of the sent pulse, so the flop is low from
  // the next cycle and the switch never sends the marker twice
  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      feeders_seen[o] = &(seen | ~Feeders[o]);
      marker_req_next[o] = feeders_seen[o] && !sent[o] && !issued_q[o]
                        && !switch_barrier_marker_sent[o] && !flags_clear;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_req_q <= '0;
    else marker_req_q <= marker_req_next;
  end

  assign issued_load = flags_clear || (switch_barrier_marker_sent != '0);
  assign local_sent_load = flags_clear || local_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) issued_q <= '0;
    else if (issued_load) issued_q <= flags_clear ? '0 : (issued_q | switch_barrier_marker_sent);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) local_sent_q <= 1'b0;
    else if (local_sent_load) local_sent_q <= !flags_clear;
  end

  // ==========================================================================
  // Barrier length
  // ==========================================================================
  // Counts from the marker request, so the last barrier's length is
  // completion cycle minus request cycle
  assign count_stop = complete || regs_barrier_step_write;
  assign counting_load = marker_req || count_stop;
  assign count_load = marker_req || (counting_q && !count_stop && !(&count_q));
  assign cycles_load = complete && counting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) counting_q <= 1'b0;
    else if (counting_load) counting_q <= marker_req;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else if (count_load) count_q <= marker_req ? COUNTER_W'(1) : count_q + COUNTER_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_q <= '0;
    else if (cycles_load) cycles_q <= count_q;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign step_req                       = step_req_q;
  assign barrier_step                   = step_q;
  assign barrier_regs_busy              = state_q != HS_IDLE;
  assign barrier_regs_armed             = armed_q;
  assign barrier_regs_step_req          = step_req_q;
  assign barrier_regs_step_done         = step_done_q;
  assign barrier_regs_step_tile_en      = step_tile_en_q;
  assign barrier_regs_sent              = sent;
  assign barrier_regs_err_step_protocol = protocol_err_q;
  assign barrier_regs_complete          = complete;
  assign barrier_regs_cycles            = cycles_q;
  assign barrier_inject_open            = open_q;
  assign barrier_inject_marker_req      = marker_req;
  assign barrier_switch_marker_req      = marker_req_q;
  assign barrier_input_release          = complete || regs_barrier_step_write;

endmodule
