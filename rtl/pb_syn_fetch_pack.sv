// ============================================================================
// pb_syn_fetch_pack.sv : realignment buffer and contribution groups
// ============================================================================

module pb_syn_fetch_pack
  import pb_pkg::*;
#(
    localparam int unsigned NUM_WAYS  = 2,
    localparam int unsigned ROW_BANKS = 2,
    localparam int unsigned OFFSET_W  = $clog2(SYN_PER_ROW),
    localparam int unsigned COUNT_W   = $clog2(SYN_PER_ROW + 1),
    localparam int unsigned CREDIT_W  = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic [NUM_WAYS-1:0] req_pack_valid_s0,
    input  logic [NUM_WAYS-1:0] req_pack_bank_s0,
    input  logic [OFFSET_W-1:0] req_pack_offset_s0[NUM_WAYS],
    input  logic [ COUNT_W-1:0] req_pack_count_s0 [NUM_WAYS],
    input  logic [NUM_WAYS-1:0] req_pack_last_s0,
    input  logic [  SLOT_W-1:0] req_pack_tag_s0   [NUM_WAYS],
    input  logic [NUM_WAYS-1:0] req_pack_epoch_s0,
    output logic [CREDIT_W-1:0] pack_req_credit_s0,

    input logic [SYN_ROW_BITS-1:0] mem_pack_rdata_s1[ROW_BANKS],

    output logic        [SYN_PER_ROW-1:0] fetch_router_valid,
    output pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib,
    input  logic                          router_fetch_ready,

    output logic fetch_regs_list_error
);

  localparam int unsigned BUFFER_DEPTH = 16;
  localparam int unsigned POINTER_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned FILL_W = $clog2(BUFFER_DEPTH + 1);
  localparam int unsigned PACKED_ENTRIES = NUM_WAYS * SYN_PER_ROW;
  localparam int unsigned PACKED_W = $clog2(PACKED_ENTRIES + 1);

  // ==========================================================================
  // Rows in flight
  // ==========================================================================
  logic [NUM_WAYS-1:0] way_valid_s1;
  logic [NUM_WAYS-1:0] way_bank_s1;
  logic [OFFSET_W-1:0] way_offset_s1[NUM_WAYS];
  logic [ COUNT_W-1:0] way_count_s1 [NUM_WAYS];
  logic [NUM_WAYS-1:0] way_last_s1;
  logic [  SLOT_W-1:0] way_tag_s1   [NUM_WAYS];
  logic [NUM_WAYS-1:0] way_epoch_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      way_valid_s1 <= '0;
    end else begin
      way_valid_s1 <= req_pack_valid_s0;
    end
  end

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_s1
    always_ff @(posedge clk) begin
      if (req_pack_valid_s0[way]) begin
        way_bank_s1[way]   <= req_pack_bank_s0[way];
        way_offset_s1[way] <= req_pack_offset_s0[way];
        way_count_s1[way]  <= req_pack_count_s0[way];
        way_last_s1[way]   <= req_pack_last_s0[way];
        way_tag_s1[way]    <= req_pack_tag_s0[way];
        way_epoch_s1[way]  <= req_pack_epoch_s0[way];
      end
    end
  end

  // ==========================================================================
  // Row decode and end-of-list check
  // ==========================================================================
  pb_syn_entry_t [SYN_PER_ROW-1:0] way_entry_s1     [NUM_WAYS];
  pb_contrib_t   [SYN_PER_ROW-1:0] way_contrib_s1   [NUM_WAYS];
  pb_contrib_t   [SYN_PER_ROW-1:0] way_aligned_s1   [NUM_WAYS];
  logic          [   NUM_WAYS-1:0] way_eol_error_s1;

  always_comb begin
    for (int way = 0; way < NUM_WAYS; way++) begin
      way_entry_s1[way]     = mem_pack_rdata_s1[way_bank_s1[way]];
      way_eol_error_s1[way] = 1'b0;

      for (int entry = 0; entry < SYN_PER_ROW; entry++) begin
        way_contrib_s1[way][entry].neuron = way_entry_s1[way][entry].neuron;
        way_contrib_s1[way][entry].weight = way_entry_s1[way][entry].weight;
        way_contrib_s1[way][entry].slot    = way_tag_s1[way]
                                           + way_entry_s1[way][entry].delay_m1 + 1'b1;
        way_contrib_s1[way][entry].delay16 = &way_entry_s1[way][entry].delay_m1;
        way_contrib_s1[way][entry].epoch = way_epoch_s1[way];

        // Only the list's own entries are checked
        if ((COUNT_W'(entry) >= COUNT_W'(way_offset_s1[way]))
            && (COUNT_W'(entry) < COUNT_W'(way_offset_s1[way]) + way_count_s1[way])) begin
          if (way_entry_s1[way][entry].eol != (way_last_s1[way]
              && (COUNT_W'(entry) == COUNT_W'(way_offset_s1[way]) + way_count_s1[way] - 1'b1))) begin
            way_eol_error_s1[way] = 1'b1;
          end
        end
      end

      for (int lane = 0; lane < SYN_PER_ROW; lane++) begin
        way_aligned_s1[way][lane] = way_contrib_s1[way][OFFSET_W'(lane)+way_offset_s1[way]];
      end
    end
  end

  // One error pulse per faulty list, when its last row arrives
  logic list_error_open_s1;
  logic way0_error_s1;
  logic way1_error_s1;
  logic error_open_after0_s1;
  logic error_open_next_s1;
  logic list_error_s1;

  always_comb begin
    way0_error_s1 = list_error_open_s1 || way_eol_error_s1[0];
    error_open_after0_s1 = way_valid_s1[0] ? (way0_error_s1 && !way_last_s1[0]) : list_error_open_s1;
    way1_error_s1 = error_open_after0_s1 || way_eol_error_s1[1];
    error_open_next_s1   = way_valid_s1[1] ? (way1_error_s1 && !way_last_s1[1]) : error_open_after0_s1;
    list_error_s1        = (way_valid_s1[0] && way_last_s1[0] && way0_error_s1)
                        || (way_valid_s1[1] && way_last_s1[1] && way1_error_s1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_error_open_s1    <= 1'b0;
      fetch_regs_list_error <= 1'b0;
    end else begin
      list_error_open_s1    <= error_open_next_s1;
      fetch_regs_list_error <= list_error_s1;
    end
  end

  // ==========================================================================
  // Packing
  // ==========================================================================
  // The valid entries of row A come first, then those of row B.
  logic [COUNT_W-1:0] count_a_s1;
  logic [COUNT_W-1:0] count_b_s1;
  logic [PACKED_W-1:0] write_count_s1;
  pb_contrib_t [PACKED_ENTRIES-1:0] packed_s1;

  assign count_a_s1     = way_valid_s1[0] ? way_count_s1[0] : '0;
  assign count_b_s1     = way_valid_s1[1] ? way_count_s1[1] : '0;
  assign write_count_s1 = PACKED_W'(count_a_s1) + PACKED_W'(count_b_s1);

  always_comb begin
    for (int position = 0; position < PACKED_ENTRIES; position++) begin
      if (COUNT_W'(position) < count_a_s1) begin
        packed_s1[position] = way_aligned_s1[0][position%SYN_PER_ROW];
      end else begin
        packed_s1[position] = way_aligned_s1[1][OFFSET_W'(PACKED_W'(position) - PACKED_W'(count_a_s1))];
      end
    end
  end

  // ==========================================================================
  // Realignment buffer
  // ==========================================================================
  pb_contrib_t [BUFFER_DEPTH-1:0] buffer_entry_s2;
  logic        [   POINTER_W-1:0] buffer_write_ptr_s1;
  logic        [   POINTER_W-1:0] buffer_read_ptr_s2;
  logic        [      FILL_W-1:0] buffer_count_s2;
  logic        [   POINTER_W-1:0] write_position_s1   [BUFFER_DEPTH];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
      if (PACKED_W'(write_position_s1[entry]) < write_count_s1) begin
        buffer_entry_s2[entry] <= packed_s1[write_position_s1[entry][PACKED_W-2:0]];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < BUFFER_DEPTH; entry++) begin
      write_position_s1[entry] = POINTER_W'(entry) - buffer_write_ptr_s1;
    end
  end

  // ==========================================================================
  // Output group
  // ==========================================================================
  logic                group_load_s2;
  logic [ COUNT_W-1:0] pop_count_s2;
  logic [PACKED_W-1:0] issue_count_s0;

  assign group_load_s2 = !(|fetch_router_valid) || router_fetch_ready;
  assign pop_count_s2  = !group_load_s2 ? '0
                       : (buffer_count_s2 >= FILL_W'(SYN_PER_ROW)) ? COUNT_W'(SYN_PER_ROW)
                       : COUNT_W'(buffer_count_s2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_router_valid <= '0;
    end else if (group_load_s2) begin
      for (int lane = 0; lane < SYN_PER_ROW; lane++) begin
        fetch_router_valid[lane] <= COUNT_W'(lane) < pop_count_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < SYN_PER_ROW; lane++) begin
      if (COUNT_W'(lane) < pop_count_s2) begin
        fetch_router_contrib[lane] <= buffer_entry_s2[buffer_read_ptr_s2+POINTER_W'(lane)];
      end
    end
  end

  // ==========================================================================
  // Pointers and credits
  // ==========================================================================
  // A credit is one buffer entry. The requester takes credits when it issues
  // a row, and they return when the entries leave for the output group.
  assign issue_count_s0 = (req_pack_valid_s0[0] ? PACKED_W'(req_pack_count_s0[0]) : '0)
                        + (req_pack_valid_s0[1] ? PACKED_W'(req_pack_count_s0[1]) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_ptr_s1 <= '0;
      buffer_read_ptr_s2  <= '0;
      buffer_count_s2     <= '0;
      pack_req_credit_s0  <= CREDIT_W'(BUFFER_DEPTH);
    end else begin
      buffer_write_ptr_s1 <= buffer_write_ptr_s1 + POINTER_W'(write_count_s1);
      buffer_read_ptr_s2 <= buffer_read_ptr_s2 + POINTER_W'(pop_count_s2);
      buffer_count_s2 <= buffer_count_s2 + FILL_W'(write_count_s1) - FILL_W'(pop_count_s2);
      pack_req_credit_s0  <= pack_req_credit_s0 - CREDIT_W'(issue_count_s0)
                           + CREDIT_W'(pop_count_s2);
    end
  end

endmodule
