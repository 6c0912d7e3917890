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
    output logic              input_barrier_take,

    // Registers
    input  logic regs_ctrl_flush,
    output logic input_regs_err_route,
    output logic input_regs_err_barrier_step,
    output logic input_regs_drop,
    output logic input_idle
);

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

  // The head register is one place of the buffer and the store holds the rest
  localparam bit IsLocal = PORT == PORT_LOCAL;
  localparam int unsigned Depth = IsLocal ? LOCAL_DEPTH : LINK_DEPTH;
  localparam int unsigned StoreDepth = Depth - 1;
  localparam int unsigned StorePtrW = StoreDepth > 1 ? $clog2(StoreDepth) : 1;
  localparam int unsigned StoreCountW = $clog2(StoreDepth + 1);
  localparam logic [NUM_PORTS-1:0] Subtree = port_subtree(PORT);

  typedef struct packed {
    logic [NUM_PORTS-1:0] req;
    pb_mesh_flit_t        flit;
  } input_entry_t;

  function automatic logic [StorePtrW-1:0] store_ptr_next(logic [StorePtrW-1:0] ptr);
    return (ptr == StorePtrW'(StoreDepth - 1)) ? '0 : ptr + StorePtrW'(1);
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================
  logic                            side_active;
  logic                            write_valid;
  pb_mesh_flit_t                   write_flit;
  logic                            write_event;
  logic                            rx_valid_q;

  logic          [ MESH_TILES-1:0] subtree_mask;
  logic          [ MESH_TILES-1:0] write_mask;
  input_entry_t                    write_entry;
  logic                            route_error;

  input_entry_t                    store_q           [StoreDepth];
  logic          [  StorePtrW-1:0] store_read_ptr_q;
  logic          [  StorePtrW-1:0] store_write_ptr_q;
  logic          [StoreCountW-1:0] store_count_q;
  logic          [StoreCountW-1:0] store_count_next;
  logic                            store_empty;
  logic                            store_push;
  logic                            store_pop;

  logic                            head_filled_q;
  pb_mesh_flit_t                   head_flit_q;
  logic          [  NUM_PORTS-1:0] head_pending_q;
  input_entry_t                    store_head;
  input_entry_t                    head_entry_next;
  logic                            head_open;
  logic                            head_load;
  logic                            head_valid;
  logic                            head_event;
  logic          [  NUM_PORTS-1:0] head_rest;
  logic                            head_partial;
  logic                            head_step_match;
  logic                            event_last;
  logic                            event_empty;
  logic                            marker_take;
  logic                            flush_pop;
  logic                            pop;
  logic                            step_error;
  logic                            drop;

  logic                            hold_q;
  logic                            hold_set;
  logic                            hold_clear;

  logic                            route_error_q;
  logic                            step_error_q;
  logic                            drop_q;

  // ==========================================================================
  // Link and local sides
  // ==========================================================================
  if (IsLocal) begin : g_local_side
    logic inject_ready_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) inject_ready_q <= 1'b0;
      else inject_ready_q <= store_count_next != StoreCountW'(StoreDepth);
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
  assign head_valid = head_filled_q && side_active;
  assign head_event = head_flit_q.kind == FLIT_EVENT;
  assign head_step_match = head_flit_q.step == barrier_step;

  assign input_switch_valid = head_valid && head_event && head_pending_q != '0 && !hold_q
                            && !regs_ctrl_flush;
  assign input_switch_req = head_pending_q;
  assign input_switch_flit = head_flit_q;

  // A head leaves on the grant of its last pending copy
  assign head_rest = head_pending_q & ~switch_input_gnt;
  assign event_last = input_switch_valid && head_rest == '0;
  assign head_partial = input_switch_valid && switch_input_gnt != '0 && !event_last;

  assign event_empty = head_valid && head_event && head_pending_q == '0 && !hold_q
                     && !regs_ctrl_flush;
  assign marker_take = head_valid && !head_event && !hold_q && !regs_ctrl_flush;
  assign flush_pop = head_valid && regs_ctrl_flush;
  assign pop = event_last || event_empty || marker_take || flush_pop;

  assign step_error = marker_take && !head_step_match;
  assign drop = flush_pop || event_empty || step_error;

  // ==========================================================================
  // Buffer
  // ==========================================================================
  // The head register is refilled from the oldest store entry, or straight
  // from the write when the store is empty, so a flit written into an empty
  // buffer is at the head in the next cycle.
  assign store_empty = store_count_q == '0;
  assign head_open = !head_filled_q || pop;
  assign head_load = head_open && (!store_empty || write_valid);
  // The store is not a power of two deep, so its read is a mux over the
  // places that exist rather than an index that could pass the end.
  always_comb begin
    store_head = store_q[0];
    for (int unsigned entry = 1; entry < StoreDepth; entry++) begin
      if (store_read_ptr_q == StorePtrW'(entry)) store_head = store_q[entry];
    end
  end

  assign head_entry_next = store_empty ? write_entry : store_head;
  assign store_push = write_valid && !(store_empty && head_open);
  assign store_pop = head_open && !store_empty;

  always_comb begin
    store_count_next = store_count_q;
    if (store_push && !store_pop) store_count_next = store_count_q + StoreCountW'(1);
    if (store_pop && !store_push) store_count_next = store_count_q - StoreCountW'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_filled_q     <= 1'b0;
      store_count_q     <= '0;
      store_read_ptr_q  <= '0;
      store_write_ptr_q <= '0;
    end else if (!side_active) begin
      head_filled_q     <= 1'b0;
      store_count_q     <= '0;
      store_read_ptr_q  <= '0;
      store_write_ptr_q <= '0;
    end else begin
      if (head_open) head_filled_q <= head_load;
      if (store_push != store_pop) store_count_q <= store_count_next;
      if (store_pop) store_read_ptr_q <= store_ptr_next(store_read_ptr_q);
      if (store_push) store_write_ptr_q <= store_ptr_next(store_write_ptr_q);
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) head_flit_q <= head_entry_next.flit;
  end

  always_ff @(posedge clk) begin
    if (head_load) head_pending_q <= head_entry_next.req;
    else if (head_partial) head_pending_q <= head_rest;
  end

  // Every write also lands in the free entry at the write pointer, so the
  // store enables do not wait for the pop. The pointer moves only when the
  // flit stays in the store.
  for (genvar i = 0; i < StoreDepth; i++) begin : g_store
    always_ff @(posedge clk) begin
      if (write_valid && store_write_ptr_q == StorePtrW'(i)) store_q[i] <= write_entry;
    end
  end

  assign input_idle = !head_filled_q && !rx_valid_q;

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
  assign input_barrier_take = hold_set;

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
