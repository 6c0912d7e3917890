// ============================================================================
// pb_mesh_input.sv : mesh input register, split and flit buffer
// ============================================================================

module pb_mesh_input
  import pb_mesh_pkg::*;
#(
    // The region masks already carry the mesh size
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned   MESH_X = 8,
    parameter int unsigned   MESH_Y = 8,
    /* verilator lint_on UNUSEDPARAM */
    parameter pb_mesh_port_e PORT   = PORT_LOCAL
) (
    input logic clk,
    input logic rst_n,

    // Link side
    input  logic          switch_input_edge,
    input  logic          link_rx_valid,
    input  pb_mesh_flit_t link_rx_flit,
    output logic          link_rx_credit,
    input  logic          link_live_in,

    // Local side
    input  logic          inject_input_valid,
    input  pb_mesh_flit_t inject_input_flit,
    output logic          input_inject_ready,

    // Switch
    input  logic          [NUM_PORTS-1:0][MESH_TILES-1:0] switch_region,
    output logic                                          input_switch_valid,
    output logic          [NUM_PORTS-1:0]                 input_switch_req,
    output pb_mesh_flit_t                                 input_switch_flit,
    input  logic          [NUM_PORTS-1:0]                 switch_input_gnt,

    // Barrier
    input  logic [STEP_W-1:0] barrier_step,
    input  logic              barrier_input_release,
    output logic              input_barrier_seen,

    // Registers
    input  logic regs_ctrl_flush,
    output logic input_regs_err_route,
    output logic input_regs_err_barrier_step,
    output logic input_regs_drop,
    output logic input_idle
);

  localparam bit IsLocal = PORT == PORT_LOCAL;
  localparam int unsigned Depth = IsLocal ? LOCAL_DEPTH : LINK_DEPTH;

  // Outputs a flit arriving on a port may still take under X-first routing
  function automatic logic [NUM_PORTS-1:0] port_subtree(pb_mesh_port_e port);
    logic [NUM_PORTS-1:0] subtree;
    subtree = '0;
    subtree[PORT_LOCAL] = 1'b1;
    case (port)
      PORT_WEST: begin
        subtree[PORT_EAST]  = 1'b1;
        subtree[PORT_NORTH] = 1'b1;
        subtree[PORT_SOUTH] = 1'b1;
      end
      PORT_EAST: begin
        subtree[PORT_WEST]  = 1'b1;
        subtree[PORT_NORTH] = 1'b1;
        subtree[PORT_SOUTH] = 1'b1;
      end
      PORT_SOUTH: subtree[PORT_NORTH] = 1'b1;
      PORT_NORTH: subtree[PORT_SOUTH] = 1'b1;
      default: subtree = '1;
    endcase
    return subtree;
  endfunction

  localparam logic [NUM_PORTS-1:0] Subtree = port_subtree(PORT);

  typedef struct packed {
    logic [NUM_PORTS-1:0] req;
    pb_mesh_flit_t        flit;
  } input_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                           side_active;
  logic                           write_valid;
  pb_mesh_flit_t                  write_flit;
  logic                           write_event;
  logic                           rx_valid_q;

  logic          [MESH_TILES-1:0] subtree_mask;
  logic          [MESH_TILES-1:0] write_mask;
  input_entry_t                   write_entry;
  logic                           route_error;

  input_entry_t                   entry_q         [Depth];
  logic          [     Depth-1:0] filled_q;
  logic          [     Depth-1:0] filled_shift;
  logic          [     Depth-1:0] filled_next;
  logic          [     Depth-1:0] write_slot;
  logic                           filled_en;

  input_entry_t                   head;
  logic                           head_valid;
  logic                           head_event;
  logic          [ NUM_PORTS-1:0] head_rest;
  logic                           head_update;
  logic                           event_last;
  logic                           event_empty;
  logic                           marker_take;
  logic                           head_step_match;
  logic                           flush_pop;
  logic                           pop;
  logic                           step_error;
  logic                           drop;

  logic                           hold_q;
  logic                           hold_set;
  logic                           hold_clear;

  logic                           route_error_q;
  logic                           step_error_q;
  logic                           drop_q;

  // ==========================================================================
  // Link and local sides
  // ==========================================================================
  if (IsLocal) begin : g_local_side
    logic inject_ready_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) inject_ready_q <= 1'b0;
      else inject_ready_q <= !filled_next[Depth-1];
    end

    assign side_active        = 1'b1;
    assign write_valid        = inject_input_valid && inject_ready_q;
    assign write_flit         = inject_input_flit;
    assign rx_valid_q         = 1'b0;
    assign input_inject_ready = inject_ready_q;
    assign link_rx_credit     = 1'b0;

    // The top ties the link side of the local input to zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic link_unused;
    assign link_unused = ^{switch_input_edge, link_rx_valid, link_rx_flit, link_live_in};
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_link_side
    logic          live_q;
    logic          valid_q;
    pb_mesh_flit_t flit_q;
    logic          credit_q;

    // An edge port ignores its link, and a sender that is not live loses
    // its buffer, its input register and its credits at once.
    assign side_active = live_q && !switch_input_edge;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q   <= 1'b0;
        valid_q  <= 1'b0;
        credit_q <= 1'b0;
      end else begin
        live_q   <= link_live_in;
        valid_q  <= link_rx_valid && side_active;
        credit_q <= pop;
      end
    end

    always_ff @(posedge clk) begin
      if (link_rx_valid) flit_q <= link_rx_flit;
    end

    assign write_valid        = valid_q && side_active;
    assign write_flit         = flit_q;
    assign rx_valid_q         = valid_q;
    assign link_rx_credit     = credit_q;
    assign input_inject_ready = 1'b0;

    // The top ties the local side of a link input to zero
    /* verilator lint_off UNUSEDSIGNAL */
    logic inject_unused;
    assign inject_unused = ^{inject_input_valid, inject_input_flit};
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // ==========================================================================
  // Split
  // ==========================================================================
  always_comb begin
    subtree_mask = '0;
    for (int o = 0; o < NUM_PORTS; o++) begin
      if (Subtree[o]) subtree_mask = subtree_mask | switch_region[o];
    end
  end

  // A marker keeps only its kind and step
  assign write_event = write_flit.kind == FLIT_EVENT;
  assign write_mask  = write_event ? write_flit.mask & subtree_mask : '0;

  always_comb begin
    write_entry           = '0;
    write_entry.flit.kind = write_flit.kind;
    write_entry.flit.step = write_flit.step;
    write_entry.flit.axon = write_event ? write_flit.axon : '0;
    write_entry.flit.mask = write_mask;
    for (int o = 0; o < NUM_PORTS; o++) begin
      write_entry.req[o] = Subtree[o] && (write_mask & switch_region[o]) != '0;
    end
  end

  // Event bits outside the subtree are flagged once per flit. The subtree of
  // the local input is every region, so only the links check.
  if (IsLocal) begin : g_local_route
    assign route_error = 1'b0;
  end else begin : g_link_route
    assign route_error = write_valid && write_event && (write_flit.mask & ~subtree_mask) != '0;
  end

  // ==========================================================================
  // Head
  // ==========================================================================
  assign head = entry_q[0];
  assign head_valid = filled_q[0] && side_active;
  assign head_event = head.flit.kind == FLIT_EVENT;
  assign head_step_match = head.flit.step == barrier_step;

  assign input_switch_valid = head_valid && head_event && head.req != '0 && !hold_q
                            && !regs_ctrl_flush;
  assign input_switch_req = head.req;
  assign input_switch_flit = head.flit;

  // A head leaves on the grant of its last pending copy
  assign head_rest = head.req & ~switch_input_gnt;
  assign event_last = input_switch_valid && head_rest == '0;
  assign head_update = input_switch_valid && switch_input_gnt != '0 && !event_last;

  assign event_empty = head_valid && head_event && head.req == '0 && !hold_q && !regs_ctrl_flush;
  assign marker_take = head_valid && !head_event && !hold_q && !regs_ctrl_flush;
  assign flush_pop = head_valid && regs_ctrl_flush;
  assign pop = event_last || event_empty || marker_take || flush_pop;

  assign step_error = marker_take && !head_step_match;
  assign drop = flush_pop || event_empty || step_error;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // Entry 0 is the head. A pop shifts every entry down by one, and a write
  // lands in the first free entry after the shift.
  assign filled_shift = pop ? filled_q >> 1 : filled_q;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      write_slot[i] = write_valid && !filled_shift[i] && (i == 0 || filled_shift[i-1]);
    end
  end

  assign filled_next = side_active ? filled_shift | write_slot : '0;
  assign filled_en   = pop || write_valid || !side_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) filled_q <= '0;
    else if (filled_en) filled_q <= filled_next;
  end

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    input_entry_t entry_next;
    logic entry_en;

    if (i + 1 < Depth) begin : g_shift
      always_comb begin
        entry_next = head;
        entry_en   = 1'b0;
        if (write_slot[i]) begin
          entry_next = write_entry;
          entry_en   = 1'b1;
        end else if (pop) begin
          entry_next = entry_q[i+1];
          entry_en   = filled_q[i+1];
        end else if (i == 0 && head_update) begin
          entry_next.req = head_rest;
          entry_en       = 1'b1;
        end
      end
    end else begin : g_tail
      always_comb begin
        entry_next = head;
        entry_en   = 1'b0;
        if (write_slot[i]) begin
          entry_next = write_entry;
          entry_en   = 1'b1;
        end else if (i == 0 && head_update) begin
          entry_next.req = head_rest;
          entry_en       = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (entry_en) entry_q[i] <= entry_next;
    end
  end

  assign input_idle = !filled_q[0] && !rx_valid_q;

  // ==========================================================================
  // Barrier hold
  // ==========================================================================
  assign hold_set   = marker_take && head_step_match;
  assign hold_clear = barrier_input_release || regs_ctrl_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_q <= 1'b0;
    else if (hold_set || hold_clear) hold_q <= !hold_clear;
  end

  assign input_barrier_seen = hold_q;

  // ==========================================================================
  // Counter pulses
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_error_q <= 1'b0;
      step_error_q  <= 1'b0;
      drop_q        <= 1'b0;
    end else begin
      route_error_q <= route_error;
      step_error_q  <= step_error;
      drop_q        <= drop;
    end
  end

  assign input_regs_err_route        = route_error_q;
  assign input_regs_err_barrier_step = step_error_q;
  assign input_regs_drop             = drop_q;

endmodule
