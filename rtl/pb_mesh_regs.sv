// ============================================================================
// pb_mesh_regs.sv : router APB registers, counters and table windows
// ============================================================================

module pb_mesh_regs
  import pb_mesh_pkg::*;
#(
    parameter int unsigned MESH_X     = 8,
    parameter int unsigned MESH_Y     = 8,
    parameter int unsigned APB_ADDR_W = 17
) (
    input logic clk,
    input logic rst_n,

    // APB3 slave
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    // Byte address bits [1:0] are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] s_apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [          31:0] s_apb_pwdata,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    // Straps
    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Control
    output logic              regs_ctrl_run,
    output logic              regs_ctrl_tile_en,
    output logic              regs_ctrl_flush,
    output logic              regs_barrier_stop_en,
    output logic [STEP_W-1:0] regs_barrier_stop_step,
    output logic              regs_barrier_step_write,
    output logic [STEP_W-1:0] regs_barrier_step_wdata,

    // Barrier status
    input logic                 barrier_regs_busy,
    input logic [   STEP_W-1:0] barrier_step,
    input logic                 barrier_regs_armed,
    input logic                 barrier_regs_step_req,
    input logic                 barrier_regs_step_done,
    input logic                 barrier_regs_step_tile_en,
    input logic [NUM_PORTS-1:0] barrier_regs_sent,
    input logic [NUM_PORTS-1:0] input_barrier_seen,
    input logic                 inject_barrier_marker_pending,
    input logic                 barrier_regs_err_step_protocol,
    input logic                 barrier_regs_complete,
    input logic [COUNTER_W-1:0] barrier_regs_cycles,
    input logic                 router_regs_empty,
    input logic [NUM_LINKS-1:0] router_regs_live,

    // Table access
    output logic                    regs_inject_req,
    output logic                    regs_inject_we,
    output logic                    regs_inject_record,
    output logic [RECORD_IDX_W-1:0] regs_inject_addr,
    output logic [    RECORD_W-1:0] regs_inject_wdata,
    input  logic                    inject_regs_gnt,
    input  logic                    inject_regs_rvalid,
    input  logic [    RECORD_W-1:0] inject_regs_rdata,

    // Event pulses
    input logic                 inject_regs_spike,
    input logic                 inject_regs_flit,
    input logic                 inject_regs_err_mask_range,
    input logic                 inject_regs_err_empty_mask,
    input logic                 inject_regs_err_zero_count,
    input logic                 inject_regs_err_spike_step,
    input logic [NUM_PORTS-1:0] input_regs_err_route,
    input logic [NUM_PORTS-1:0] input_regs_err_barrier_step,
    input logic [NUM_PORTS-1:0] input_regs_drop,
    input logic [NUM_LINKS-1:0] output_regs_flit,
    input logic [NUM_LINKS-1:0] output_regs_marker,
    input logic                 eject_regs_event,
    input logic                 eject_regs_sink,
    input logic                 eject_regs_evt_waiting
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam int unsigned WordW = APB_ADDR_W - 2;

  if (APB_ADDR_W != 17) begin : g_addr_check
    $error("pb_mesh_regs: the map needs APB_ADDR_W of 17");
  end

  localparam logic [WordW-1:0] RegCtrl = WordW'('h0000 >> 2);
  localparam logic [WordW-1:0] RegStep = WordW'('h0004 >> 2);
  localparam logic [WordW-1:0] RegStop = WordW'('h0008 >> 2);
  localparam logic [WordW-1:0] RegStatus = WordW'('h000C >> 2);
  localparam logic [WordW-1:0] RegError = WordW'('h0010 >> 2);
  localparam logic [WordW-1:0] RegConfig = WordW'('h0014 >> 2);
  localparam logic [WordW-1:0] RegCntBase = WordW'('h0020 >> 2);
  localparam logic [WordW-1:0] RegBarrierCycles = WordW'('h004C >> 2);
  localparam logic [WordW-1:0] RegCntErrBase = WordW'('h0060 >> 2);

  // NEURON[n] at word 0x2000 + n, RECORD[r] part k at word 0x4000 + 4r + k
  localparam int unsigned NeuronTagW = WordW - NEURON_W;
  localparam logic [NeuronTagW-1:0] NeuronTag = NeuronTagW'('h08000 >> (NEURON_W + 2));
  localparam int unsigned RecordPartW = 2;

  typedef enum logic [RecordPartW-1:0] {
    PART_MASK_LO = 2'd0,
    PART_MASK_HI = 2'd1,
    PART_AXON    = 2'd2
  } record_part_e;

  // Counter order follows the map, the error counters after CNT_BARRIERS
  localparam int unsigned NumEventCounters = 11;
  localparam int unsigned NumCounters = NumEventCounters + NUM_ERRORS;
  localparam int unsigned IncrementW = $clog2(NUM_PORTS + 1);

  localparam int unsigned CntSpikes = 0;
  localparam int unsigned CntFlitsInjected = 1;
  localparam int unsigned CntEventsEjected = 2;
  localparam int unsigned CntEventsSunk = 3;
  localparam int unsigned CntFlitsLink = 4;
  localparam int unsigned CntMarkers = 8;
  localparam int unsigned CntDropped = 9;
  localparam int unsigned CntBarriers = 10;

  typedef struct packed {
    logic flush;
    logic tile_en;
    logic run;
  } ctrl_t;

  typedef struct packed {
    logic              enable;
    logic [14:0]       reserved;
    logic [STEP_W-1:0] step;
  } stop_t;

  typedef struct packed {
    logic                 evt_waiting;
    logic [NUM_LINKS-1:0] live;
    logic [NUM_PORTS-1:0] sent;
    logic [NUM_PORTS-1:0] seen;
    logic                 empty;
    logic                 marker_pending;
    logic                 step_tile_en;
    logic                 busy;
    logic                 step_done;
    logic                 step_req;
    logic                 armed;
  } status_t;

  typedef struct packed {
    logic [3:0]         mesh_y;
    logic [3:0]         mesh_x;
    logic               reserved_y;
    logic [COORD_W-1:0] tile_y;
    logic               reserved_x;
    logic [COORD_W-1:0] tile_x;
  } config_t;

  // ==========================================================================
  // Address decode
  // ==========================================================================
  logic                     live_q;
  logic                     apb_setup;
  logic                     apb_access;
  logic                     apb_unseen;
  logic                     apb_decode;
  logic                     apb_write;
  logic                     setup_write;
  logic                     setup_read;
  logic         [WordW-1:0] setup_word;
  logic                     setup_register;
  logic                     setup_counter;
  logic                     setup_neuron;
  logic                     setup_record;
  record_part_e             setup_part;
  logic                     setup_table;
  logic                     setup_mapped;
  logic                     setup_refused;
  // Only TILE_EN of the written value is checked in the setup phase
  /* verilator lint_off UNUSEDSIGNAL */
  ctrl_t                    setup_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [     31:0] setup_rdata;

  assign apb_setup = s_apb_psel && !s_apb_penable;
  assign apb_access = s_apb_psel && s_apb_penable;

  // An access phase in the first cycle after reset has its setup phase in
  // reset. It is decoded like a setup of its own that answers PSLVERR and
  // zero, so it completes one cycle later with no effect.
  assign apb_unseen = apb_access && !live_q;
  assign apb_decode = apb_setup || apb_unseen;

  assign setup_write = apb_setup && s_apb_pwrite;
  assign setup_read = apb_setup && !s_apb_pwrite;
  assign setup_word = s_apb_paddr[APB_ADDR_W-1:2];
  assign setup_part = record_part_e'(setup_word[RecordPartW-1:0]);
  assign setup_ctrl = ctrl_t'(s_apb_pwdata[$bits(ctrl_t)-1:0]);

  assign setup_counter = (setup_word >= RegCntBase && setup_word <= RegBarrierCycles)
      || (setup_word >= RegCntErrBase && setup_word < RegCntErrBase + WordW'(NUM_ERRORS));
  assign setup_register = setup_word <= RegConfig || setup_counter;
  assign setup_neuron = setup_word[WordW-1:NEURON_W] == NeuronTag;
  assign setup_record = setup_word[WordW-1] && setup_word[RecordPartW-1:0] != 2'd3;
  assign setup_mapped = setup_register || setup_neuron || setup_record;

  // Mask writes only fill the staging register
  assign setup_table = setup_neuron || (setup_record && (!s_apb_pwrite || setup_part == PART_AXON));

  // A TILE_EN change is refused while RUN or BUSY is set, and a STEP write
  // also while EMPTY is clear. BUSY cannot rise while RUN is clear, so the
  // setup-phase decision holds.
  //
  // EMPTY is used live, as a STATUS read with the same setup phase returns it.
  // A copy registered one cycle earlier would miss a marker requested by a
  // step that starts in the cycle before a write that clears RUN.
  always_comb begin
    setup_refused = 1'b0;
    if (setup_write && setup_word == RegCtrl) begin
      setup_refused = setup_ctrl.tile_en != regs_ctrl_tile_en && (regs_ctrl_run || barrier_regs_busy);
    end
    if (setup_write && setup_word == RegStep) begin
      setup_refused = regs_ctrl_run || barrier_regs_busy || !router_regs_empty;
    end
  end

  // ==========================================================================
  // APB handshake
  // ==========================================================================
  logic                               pready_q;
  logic                               pslverr_q;
  logic            [            31:0] prdata_q;
  logic                               ctrl_write_q;
  logic                               step_write_q;
  logic                               stop_write_q;
  logic                               error_write_q;
  logic                               mask_lo_write_q;
  logic                               mask_hi_write_q;
  logic                               cycles_write_q;
  logic            [ NumCounters-1:0] counter_write_q;
  logic            [ NumCounters-1:0] setup_counter_hit;

  logic                               table_wait_q;
  logic                               table_req_q;
  logic                               table_we_q;
  logic                               table_record_q;
  logic            [RECORD_IDX_W-1:0] table_addr_q;
  logic            [    RECORD_W-1:0] table_wdata_q;
  record_part_e                       table_part_q;
  logic            [  MESH_TILES-1:0] staging_q;
  logic                               table_start;
  logic                               table_done;
  logic            [    RECORD_W-1:0] setup_table_wdata;
  logic            [            31:0] table_rdata;
  pb_mesh_record_t                    table_record;

  // One-hot counter decode, also the select of the read mux
  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      if (c < NumEventCounters) begin
        setup_counter_hit[c] = setup_word == RegCntBase + WordW'(c);
      end else begin
        setup_counter_hit[c] = setup_word == RegCntErrBase + WordW'(c - NumEventCounters);
      end
    end
  end

  // Only a clean setup phase reaches a register or a table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q          <= 1'b0;
      pslverr_q       <= 1'b0;
      ctrl_write_q    <= 1'b0;
      step_write_q    <= 1'b0;
      stop_write_q    <= 1'b0;
      error_write_q   <= 1'b0;
      mask_lo_write_q <= 1'b0;
      mask_hi_write_q <= 1'b0;
      cycles_write_q  <= 1'b0;
      counter_write_q <= '0;
    end else begin
      live_q <= 1'b1;
      if (apb_decode) begin
        ctrl_write_q    <= setup_write && setup_word == RegCtrl;
        step_write_q    <= setup_write && setup_word == RegStep;
        stop_write_q    <= setup_write && setup_word == RegStop;
        error_write_q   <= setup_write && setup_word == RegError;
        mask_lo_write_q <= setup_write && setup_record && setup_part == PART_MASK_LO;
        mask_hi_write_q <= setup_write && setup_record && setup_part == PART_MASK_HI;
        cycles_write_q  <= setup_write && setup_word == RegBarrierCycles;
        counter_write_q <= setup_write ? setup_counter_hit : '0;
        pslverr_q       <= apb_unseen || !setup_mapped || setup_refused;
      end
    end
  end

  // A table access holds PREADY low until the write is granted or the read
  // data is back (one wait state for a write, two for a read).
  assign table_start = apb_setup && setup_table;
  assign table_done  = table_we_q ? table_req_q && inject_regs_gnt : inject_regs_rvalid;

  // PREADY is a flop, set for the access phase that follows a register setup
  // phase, an unseen access phase or a table completion. It is high only in
  // an access phase because the master holds PSEL and PENABLE from every
  // setup phase until PREADY.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pready_q <= 1'b0;
    else pready_q <= (apb_decode && !table_start) || (table_wait_q && table_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait_q <= 1'b0;
      table_req_q  <= 1'b0;
    end else begin
      if (table_start || table_done) table_wait_q <= table_start;
      if (table_start || inject_regs_gnt) table_req_q <= table_start;
    end
  end

  always_comb begin
    setup_table_wdata = RECORD_W'(s_apb_pwdata[NEURON_ENTRY_W-1:0]);
    if (setup_record) setup_table_wdata = {s_apb_pwdata[AXON_W-1:0], staging_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_we_q     <= 1'b0;
      table_record_q <= 1'b0;
      table_part_q   <= PART_MASK_LO;
      table_addr_q   <= '0;
    end else if (table_start) begin
      table_we_q <= s_apb_pwrite;
      table_record_q <= setup_record;
      table_part_q <= setup_part;
      table_addr_q   <= setup_record ? setup_word[RecordPartW+:RECORD_IDX_W]
                                     : RECORD_IDX_W'(setup_word[NEURON_W-1:0]);
    end
  end

  // Write data is read only under a grant, so it needs no reset
  always_ff @(posedge clk) begin
    if (table_start) table_wdata_q <= setup_table_wdata;
  end

  assign regs_inject_req    = table_req_q;
  assign regs_inject_we     = table_we_q;
  assign regs_inject_record = table_record_q;
  assign regs_inject_addr   = table_addr_q;
  assign regs_inject_wdata  = table_wdata_q;

  assign table_record       = pb_mesh_record_t'(inject_regs_rdata);

  always_comb begin
    table_rdata = 32'(inject_regs_rdata[NEURON_ENTRY_W-1:0]);
    if (table_record_q) begin
      case (table_part_q)
        PART_MASK_LO: table_rdata = table_record.mask[31:0];
        PART_MASK_HI: table_rdata = table_record.mask[63:32];
        default:      table_rdata = 32'(table_record.axon);
      endcase
    end
  end

  // Register reads are decoded in the setup phase and table reads land when
  // the data returns, so PRDATA is always a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prdata_q <= '0;
    else if (apb_decode) prdata_q <= (setup_read && !setup_table) ? setup_rdata : '0;
    else if (table_wait_q && inject_regs_rvalid) prdata_q <= table_rdata;
  end

  assign s_apb_pready  = pready_q;
  assign s_apb_prdata  = prdata_q;
  assign s_apb_pslverr = pslverr_q;
  assign apb_write     = apb_access && pready_q && !pslverr_q;

  // ==========================================================================
  // Control
  // ==========================================================================
  ctrl_t              ctrl_q;
  stop_t              stop_q;
  logic               step_pulse_q;
  logic  [STEP_W-1:0] step_wdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q       <= '0;
      stop_q       <= '0;
      step_pulse_q <= 1'b0;
      step_wdata_q <= '0;
    end else begin
      step_pulse_q <= apb_write && step_write_q;
      if (apb_write && ctrl_write_q) ctrl_q <= ctrl_t'(s_apb_pwdata[$bits(ctrl_t)-1:0]);
      if (apb_write && stop_write_q) begin
        stop_q.enable <= s_apb_pwdata[31];
        stop_q.step   <= s_apb_pwdata[STEP_W-1:0];
      end
      if (apb_write && step_write_q) step_wdata_q <= s_apb_pwdata[STEP_W-1:0];
    end
  end

  assign regs_ctrl_run           = ctrl_q.run;
  assign regs_ctrl_tile_en       = ctrl_q.tile_en;
  assign regs_ctrl_flush         = ctrl_q.flush;
  assign regs_barrier_stop_en    = stop_q.enable;
  assign regs_barrier_stop_step  = stop_q.step;
  assign regs_barrier_step_write = step_pulse_q;
  assign regs_barrier_step_wdata = step_wdata_q;

  // ==========================================================================
  // Record staging
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staging_q <= '0;
    end else begin
      if (apb_write && mask_lo_write_q) staging_q[31:0] <= s_apb_pwdata;
      if (apb_write && mask_hi_write_q) staging_q[63:32] <= s_apb_pwdata;
    end
  end

  // ==========================================================================
  // Error flags
  // ==========================================================================
  logic [NUM_ERRORS-1:0] error_q;
  logic [NUM_ERRORS-1:0] error_set;
  logic [NUM_ERRORS-1:0] error_clear;
  logic [IncrementW-1:0] error_inc   [NUM_ERRORS];

  always_comb begin
    error_inc[ERR_ROUTE]         = IncrementW'($countones(input_regs_err_route));
    error_inc[ERR_MASK_RANGE]    = IncrementW'(inject_regs_err_mask_range);
    error_inc[ERR_BARRIER_STEP]  = IncrementW'($countones(input_regs_err_barrier_step));
    error_inc[ERR_STEP_PROTOCOL] = IncrementW'(barrier_regs_err_step_protocol);
    error_inc[ERR_SPIKE_STEP]    = IncrementW'(inject_regs_err_spike_step);
    error_inc[ERR_EMPTY_MASK]    = IncrementW'(inject_regs_err_empty_mask);
    error_inc[ERR_ZERO_COUNT]    = IncrementW'(inject_regs_err_zero_count);
    for (int e = 0; e < NUM_ERRORS; e++) begin
      error_set[e] = error_inc[e] != '0;
    end
  end

  assign error_clear = (apb_write && error_write_q) ? s_apb_pwdata[NUM_ERRORS-1:0] : '0;

  // A flag raised in the cycle of its clearing write stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_q <= '0;
    end else begin
      for (int e = 0; e < NUM_ERRORS; e++) begin
        if (error_set[e] || error_clear[e]) error_q[e] <= error_set[e];
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic [  COUNTER_W-1:0] counter_q     [NumCounters];
  logic [ IncrementW-1:0] counter_inc   [NumCounters];
  logic [NumCounters-1:0] counter_clear;
  logic [NumCounters-1:0] counter_load;

  always_comb begin
    counter_inc[CntSpikes]        = IncrementW'(inject_regs_spike);
    counter_inc[CntFlitsInjected] = IncrementW'(inject_regs_flit);
    counter_inc[CntEventsEjected] = IncrementW'(eject_regs_event);
    counter_inc[CntEventsSunk]    = IncrementW'(eject_regs_sink);
    for (int l = 0; l < NUM_LINKS; l++) begin
      counter_inc[CntFlitsLink+l] = IncrementW'(output_regs_flit[l]);
    end
    counter_inc[CntMarkers]  = IncrementW'($countones(output_regs_marker));
    counter_inc[CntDropped]  = IncrementW'($countones(input_regs_drop));
    counter_inc[CntBarriers] = IncrementW'(barrier_regs_complete);
    for (int e = 0; e < NUM_ERRORS; e++) begin
      counter_inc[NumEventCounters+e] = error_inc[e];
    end
  end

  assign counter_clear = apb_write ? counter_write_q : '0;

  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      counter_load[c] = counter_clear[c] || counter_inc[c] != '0;
    end
  end

  // Events in the cycle of a clearing write are counted from zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NumCounters; c++) begin
        counter_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumCounters; c++) begin
        if (counter_load[c]) begin
          counter_q[c] <= counter_clear[c] ? COUNTER_W'(counter_inc[c])
                                           : counter_q[c] + COUNTER_W'(counter_inc[c]);
        end
      end
    end
  end

  // ==========================================================================
  // Barrier length
  // ==========================================================================
  // The barrier keeps the length of the last barrier and changes it only at
  // a completion. A local copy, which a write can clear, reloads in the
  // cycle after each completion.
  logic [COUNTER_W-1:0] cycles_q;
  logic                 cycles_complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q          <= '0;
      cycles_complete_q <= 1'b0;
    end else begin
      cycles_complete_q <= barrier_regs_complete;
      if (cycles_complete_q) cycles_q <= barrier_regs_cycles;
      else if (apb_write && cycles_write_q) cycles_q <= '0;
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  status_t                 status;
  config_t                 config_value;
  logic    [COUNTER_W-1:0] counter_rdata;

  // S and ARMED are loaded one cycle after the pulse of a taken STEP write,
  // so a read set up in the pulse cycle takes the written values.
  always_comb begin
    status.evt_waiting    = eject_regs_evt_waiting;
    status.live           = router_regs_live;
    status.sent           = barrier_regs_sent;
    status.seen           = input_barrier_seen;
    status.empty          = router_regs_empty;
    status.marker_pending = inject_barrier_marker_pending;
    status.step_tile_en   = barrier_regs_step_tile_en;
    status.busy           = barrier_regs_busy;
    status.step_done      = barrier_regs_step_done;
    status.step_req       = barrier_regs_step_req;
    status.armed          = barrier_regs_armed || step_pulse_q;
  end

  always_comb begin
    config_value.mesh_y     = 4'(MESH_Y);
    config_value.mesh_x     = 4'(MESH_X);
    config_value.reserved_y = 1'b0;
    config_value.tile_y     = tile_y;
    config_value.reserved_x = 1'b0;
    config_value.tile_x     = tile_x;
  end

  // The counters meet in an AND-OR on the one-hot decode
  always_comb begin
    counter_rdata = '0;
    for (int c = 0; c < NumCounters; c++) begin
      counter_rdata = counter_rdata | (counter_q[c] & {COUNTER_W{setup_counter_hit[c]}});
    end
  end

  always_comb begin
    case (setup_word)
      RegCtrl:          setup_rdata = 32'(ctrl_q);
      RegStep:          setup_rdata = 32'(step_pulse_q ? step_wdata_q : barrier_step);
      RegStop:          setup_rdata = stop_q;
      RegStatus:        setup_rdata = 32'(status);
      RegError:         setup_rdata = 32'(error_q);
      RegConfig:        setup_rdata = 32'(config_value);
      RegBarrierCycles: setup_rdata = cycles_q;
      default:          setup_rdata = counter_rdata;
    endcase
  end

endmodule
