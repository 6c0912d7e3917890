// ============================================================================
// tb_mesh_tile.sv : neuron engine stand-in at one router
// ============================================================================

module tb_mesh_tile
  import pb_mesh_pkg::*;
#(
    parameter  int unsigned TILE            = 0,
    parameter  int unsigned SPIKE_DEPTH     = 8192,
    parameter  int unsigned EVENT_LOG_DEPTH = 32768,
    parameter  int unsigned STEP_LOG_DEPTH  = 2048,
    parameter  int unsigned SPIKE_LOG_DEPTH = 8192,
    localparam int unsigned SPIKE_INDEX_W   = $clog2(SPIKE_DEPTH),
    localparam int unsigned SPIKE_LOG_W     = $clog2(SPIKE_LOG_DEPTH),
    localparam int unsigned EVENT_INDEX_W   = $clog2(EVENT_LOG_DEPTH),
    localparam int unsigned STEP_INDEX_W    = $clog2(STEP_LOG_DEPTH)
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] cycle,

    input logic [       7:0] spike_stall,
    input logic [       7:0] event_stall,
    input logic              event_block,
    input logic [       7:0] phase_cycles,
    input logic              contract_check,
    input logic              step_load,
    input logic [STEP_W-1:0] step_load_value,
    input logic [      15:0] spike_tail,

    input  logic step_req,
    output logic step_done,

    output logic                m_axis_spk_tvalid,
    input  logic                m_axis_spk_tready,
    output logic [STREAM_W-1:0] m_axis_spk_tdata,

    input  logic                s_axis_evt_tvalid,
    output logic                s_axis_evt_tready,
    input  logic [STREAM_W-1:0] s_axis_evt_tdata
);

  typedef enum logic [1:0] {
    TILE_IDLE,
    TILE_PHASE,
    TILE_SEND,
    TILE_DONE
  } tile_state_e;

  typedef struct packed {
    logic [31:0]       request_cycle;
    logic [31:0]       done_cycle;
    logic [STEP_W-1:0] step;
    logic [15:0]       spikes;
    logic [31:0]       early_drop;
  } step_entry_t;

  typedef struct packed {
    logic [31:0]         cycle;
    logic [STREAM_W-1:0] beat;
  } event_entry_t;

  // ==========================================================================
  // Logs and spike queue
  // ==========================================================================
  // The test writes spike_beat through the hierarchy and moves spike_tail
  // after it, and reads the logs up to their counts.
  logic         [STREAM_W-1:0] spike_beat       [    SPIKE_DEPTH];
  event_entry_t                event_log        [EVENT_LOG_DEPTH];
  event_entry_t                spike_log        [SPIKE_LOG_DEPTH];
  step_entry_t                 step_log         [ STEP_LOG_DEPTH];

  logic         [        31:0] event_count;
  logic         [        31:0] step_count;
  logic         [        31:0] spike_count;
  logic         [        31:0] contract_errors;
  logic         [        31:0] early_drops;

  tile_state_e                 state;
  logic         [  STEP_W-1:0] tile_step;
  logic                        step_started;
  logic                        tag_current_seen;
  logic         [         7:0] phase_left;
  logic         [        15:0] spike_head;
  logic         [        31:0] request_cycle;
  logic         [        15:0] step_spikes;
  logic                        early_drop;

  // ==========================================================================
  // Spike offer
  // ==========================================================================
  // The queue is read in the clocked blocks, because the test writes it
  // through the hierarchy and a continuous read might not see that write.
  function automatic logic spike_waiting(logic [15:0] head);
    logic [STREAM_W-1:0] beat = spike_beat[head[SPIKE_INDEX_W-1:0]];
    return head != spike_tail && beat[31:16] == tile_step;
  endfunction

  logic spike_taken;

  assign spike_taken = m_axis_spk_tvalid && m_axis_spk_tready;

  always_ff @(posedge clk or negedge rst_n) begin : spike_offer
    logic [15:0] spike_head_next;
    logic        spike_offer_next;
    if (!rst_n) begin
      m_axis_spk_tvalid <= 1'b0;
      m_axis_spk_tdata  <= '0;
      spike_head        <= '0;
      spike_count       <= '0;
    end else begin
      spike_head_next  = spike_head + 16'(spike_taken);
      spike_offer_next = state == TILE_SEND && spike_waiting(spike_head_next);
      spike_offer_next = spike_offer_next && $urandom_range(255) >= spike_stall;
      if (spike_taken) begin
        spike_head                              <= spike_head_next;
        spike_count                             <= spike_count + 1;
        spike_log[spike_count[SPIKE_LOG_W-1:0]] <= '{cycle: cycle, beat: m_axis_spk_tdata};
      end
      if (step_load) begin
        spike_head <= spike_tail;
      end
      if (!m_axis_spk_tvalid || m_axis_spk_tready) begin
        if (spike_offer_next) begin
          m_axis_spk_tvalid <= 1'b1;
          m_axis_spk_tdata  <= spike_beat[spike_head_next[SPIKE_INDEX_W-1:0]];
        end else begin
          m_axis_spk_tvalid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Step handshake
  // ==========================================================================
  // The tile follows the neuron engine: a step_req that falls before
  // step_done still lets the step finish, and step_done then stays high for
  // one cycle.
  step_entry_t step_entry;

  always_comb begin
    step_entry.request_cycle = request_cycle;
    step_entry.done_cycle    = cycle + 1;
    step_entry.step          = tile_step;
    step_entry.spikes        = step_spikes;
    step_entry.early_drop    = 32'(early_drop || !step_req);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= TILE_IDLE;
      step_done     <= 1'b0;
      tile_step     <= '0;
      step_started  <= 1'b0;
      phase_left    <= '0;
      request_cycle <= '0;
      step_spikes   <= '0;
      early_drop    <= 1'b0;
      step_count    <= '0;
      early_drops   <= '0;
    end else begin
      if (spike_taken) begin
        step_spikes <= step_spikes + 1;
      end

      case (state)
        TILE_IDLE: begin
          if (step_req) begin
            state         <= TILE_PHASE;
            phase_left    <= 8'($urandom_range(32'(phase_cycles)));
            request_cycle <= cycle;
            step_started  <= 1'b1;
            step_spikes   <= '0;
            early_drop    <= 1'b0;
          end
        end
        TILE_PHASE: begin
          if (phase_left == 0) begin
            state <= TILE_SEND;
          end else begin
            phase_left <= phase_left - 1;
          end
        end
        TILE_SEND: begin
          if (!m_axis_spk_tvalid && !spike_waiting(spike_head)) begin
            state                                  <= TILE_DONE;
            step_done                              <= 1'b1;
            tile_step                              <= tile_step + 1;
            step_started                           <= 1'b0;
            step_count                             <= step_count + 1;
            step_log[step_count[STEP_INDEX_W-1:0]] <= step_entry;
          end
        end
        TILE_DONE: begin
          if (!step_req) begin
            state     <= TILE_IDLE;
            step_done <= 1'b0;
          end
        end
        default: state <= TILE_IDLE;
      endcase

      if ((state == TILE_PHASE || state == TILE_SEND) && !step_req) begin
        early_drop <= 1'b1;
        if (!early_drop) begin
          early_drops <= early_drops + 1;
        end
        if (contract_check) begin
          assert (early_drop)
          else $error("tile %0d: step_req fell before step_done of step %0d", TILE, tile_step);
        end
      end

      if (step_load) begin
        tile_step    <= step_load_value;
        step_started <= 1'b0;
        if (contract_check) begin
          assert (state == TILE_IDLE)
          else $error("tile %0d: step written while a step runs", TILE);
        end
      end
    end
  end

  // ==========================================================================
  // Event sink and barrier contract
  // ==========================================================================
  // An event tagged N-1 must arrive before step_req for N rises and before
  // any event tagged N. A request seen in TILE_IDLE has risen in the cycle
  // before, so an event taken at that edge is already late.
  logic                      event_taken;
  logic         [STEP_W-1:0] event_tag;
  logic                      request_risen;
  logic                      tag_previous;
  logic                      tag_current;
  logic                      event_late;
  logic                      event_outside;
  logic                      event_reserved;
  event_entry_t              event_entry;

  assign event_taken = s_axis_evt_tvalid && s_axis_evt_tready;
  assign event_tag = s_axis_evt_tdata[31:16];
  assign request_risen = step_started || (state == TILE_IDLE && step_req);
  assign tag_current = event_tag == tile_step;
  assign tag_previous = event_tag == STEP_W'(tile_step - 1);
  assign event_late = tag_previous && (request_risen || tag_current_seen);
  assign event_outside = !tag_current && !tag_previous;
  assign event_reserved = s_axis_evt_tdata[15:12] != 0;
  assign event_entry.cycle = cycle;
  assign event_entry.beat = s_axis_evt_tdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_axis_evt_tready <= 1'b0;
      event_count       <= '0;
      contract_errors   <= '0;
      tag_current_seen  <= 1'b0;
    end else begin
      s_axis_evt_tready <= !event_block && $urandom_range(255) >= event_stall;

      if (event_taken) begin
        event_log[event_count[EVENT_INDEX_W-1:0]] <= event_entry;
        event_count <= event_count + 1;
        if (tag_current) begin
          tag_current_seen <= 1'b1;
        end
        if (event_late || event_outside || event_reserved) begin
          contract_errors <= contract_errors + 1;
        end
        if (contract_check) begin
          assert (!event_late)
          else
            $error(
                "tile %0d: event axon %0d tagged %0d arrived late, tile step %0d, request %0d, tag %0d seen %0d",
                TILE,
                s_axis_evt_tdata[11:0],
                event_tag,
                tile_step,
                request_risen,
                tile_step,
                tag_current_seen
            );
          assert (!event_outside)
          else
            $error(
                "tile %0d: event axon %0d tagged %0d outside the window of tile step %0d",
                TILE,
                s_axis_evt_tdata[11:0],
                event_tag,
                tile_step
            );
          assert (!event_reserved)
          else $error("tile %0d: event beat %08h has reserved bits set", TILE, s_axis_evt_tdata);
          assert (event_count < EVENT_LOG_DEPTH)
          else $error("tile %0d: event log full", TILE);
        end
      end

      // A finished step or a written step starts a new window
      if ((state == TILE_SEND && !m_axis_spk_tvalid && !spike_waiting(
              spike_head
          )) || step_load) begin
        tag_current_seen <= 1'b0;
      end
    end
  end

endmodule
