// ============================================================================
// pb_syn_fetch_req.sv : synapse row requester, two lists in flight
// ============================================================================

module pb_syn_fetch_req
  import pb_pkg::*;
#(
    localparam int unsigned NUM_WAYS   = 2,
    localparam int unsigned ROW_BANKS  = 2,
    localparam int unsigned BANK_ROW_W = SYN_ROW_W - 1,
    localparam int unsigned OFFSET_W   = $clog2(SYN_PER_ROW),
    localparam int unsigned COUNT_W    = $clog2(SYN_PER_ROW + 1),
    localparam int unsigned CREDIT_W   = 5
) (
    input logic clk,
    input logic rst_n,

    input  logic          ingress_fetch_desc_valid,
    output logic          fetch_ingress_desc_ready,
    input  pb_list_desc_t ingress_fetch_desc,

    input logic [ CREDIT_W-1:0] pack_req_credit_s0,
    input logic [ROW_BANKS-1:0] mem_req_block_s0,

    output logic [ ROW_BANKS-1:0] req_mem_read_s0,
    output logic [BANK_ROW_W-1:0] req_mem_addr_s0[ROW_BANKS],

    output logic [NUM_WAYS-1:0] req_pack_valid_s0,
    output logic [NUM_WAYS-1:0] req_pack_bank_s0,
    output logic [OFFSET_W-1:0] req_pack_offset_s0[NUM_WAYS],
    output logic [ COUNT_W-1:0] req_pack_count_s0 [NUM_WAYS],
    output logic [NUM_WAYS-1:0] req_pack_last_s0,
    output logic [  SLOT_W-1:0] req_pack_tag_s0   [NUM_WAYS],
    output logic [NUM_WAYS-1:0] req_pack_epoch_s0
);

  localparam logic [COUNT_W-1:0] FullRow = COUNT_W'(SYN_PER_ROW);

  // ==========================================================================
  // Lists in flight
  // ==========================================================================
  // Entry 0 is the list being issued and entry 1 the next one. Entry 1 is
  // never valid while entry 0 is empty.
  logic [           1:0] list_valid_s0;
  logic [ SYN_IDX_W-1:0] list_index_s0    [2];
  logic [LIST_LEN_W-1:0] list_remaining_s0[2];
  logic [    SLOT_W-1:0] list_tag_s0      [2];
  logic [           1:0] list_epoch_s0;

  // ==========================================================================
  // Candidate rows
  // ==========================================================================
  // Row A is the next row of the current list. Row B follows it: the next
  // row of the same list, or the first row of the next list when row A ends
  // the current one.
  logic [ SYN_ROW_W-1:0] a_row_s0;
  logic [  OFFSET_W-1:0] a_offset_s0;
  logic [   COUNT_W-1:0] a_room_s0;
  logic [   COUNT_W-1:0] a_count_s0;
  logic                  a_last_s0;
  logic [LIST_LEN_W-1:0] a_rest_s0;

  logic                  b_exists_s0;
  logic                  b_next_list_s0;
  logic [ SYN_ROW_W-1:0] b_row_s0;
  logic [  OFFSET_W-1:0] b_offset_s0;
  logic [   COUNT_W-1:0] b_room_s0;
  logic [   COUNT_W-1:0] b_count_s0;
  logic                  b_last_s0;
  logic [LIST_LEN_W-1:0] b_rest_s0;
  logic [    SLOT_W-1:0] b_tag_s0;
  logic                  b_epoch_s0;

  always_comb begin
    a_row_s0    = list_index_s0[0][SYN_IDX_W-1:OFFSET_W];
    a_offset_s0 = list_index_s0[0][OFFSET_W-1:0];
    a_room_s0   = FullRow - COUNT_W'(a_offset_s0);
    a_last_s0   = list_remaining_s0[0] <= LIST_LEN_W'(a_room_s0);
    a_count_s0  = a_last_s0 ? list_remaining_s0[0][COUNT_W-1:0] : a_room_s0;
    a_rest_s0   = list_remaining_s0[0] - LIST_LEN_W'(a_room_s0);

    if (!a_last_s0) begin
      b_exists_s0    = 1'b1;
      b_next_list_s0 = 1'b0;
      b_row_s0       = a_row_s0 + 1'b1;
      b_offset_s0    = '0;
      b_room_s0      = FullRow;
      b_tag_s0       = list_tag_s0[0];
      b_epoch_s0     = list_epoch_s0[0];
      b_last_s0      = a_rest_s0 <= LIST_LEN_W'(FullRow);
      b_count_s0     = b_last_s0 ? a_rest_s0[COUNT_W-1:0] : FullRow;
      b_rest_s0      = a_rest_s0 - LIST_LEN_W'(FullRow);
    end else begin
      b_exists_s0    = list_valid_s0[1];
      b_next_list_s0 = 1'b1;
      b_row_s0       = list_index_s0[1][SYN_IDX_W-1:OFFSET_W];
      b_offset_s0    = list_index_s0[1][OFFSET_W-1:0];
      b_room_s0      = FullRow - COUNT_W'(b_offset_s0);
      b_tag_s0       = list_tag_s0[1];
      b_epoch_s0     = list_epoch_s0[1];
      b_last_s0      = list_remaining_s0[1] <= LIST_LEN_W'(b_room_s0);
      b_count_s0     = b_last_s0 ? list_remaining_s0[1][COUNT_W-1:0] : b_room_s0;
      b_rest_s0      = list_remaining_s0[1] - LIST_LEN_W'(b_room_s0);
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  // Row B never ends the next list, so at most one list ends per cycle and
  // the end-of-list check reports at most one error a cycle. A short next
  // list goes out as row A one cycle later, which costs nothing because
  // descriptors arrive at most one a cycle.
  logic             issue_a_s0;
  logic             issue_b_s0;
  logic             a_bank_s0;
  logic             b_bank_s0;
  logic [COUNT_W:0] both_count_s0;

  assign a_bank_s0 = a_row_s0[0];
  assign b_bank_s0 = b_row_s0[0];
  assign both_count_s0 = a_count_s0 + b_count_s0;

  assign issue_a_s0 = list_valid_s0[0]
      && (CREDIT_W'(a_count_s0) <= pack_req_credit_s0)
      && !mem_req_block_s0[a_bank_s0];

  assign issue_b_s0 = issue_a_s0
      && b_exists_s0
      && (b_bank_s0 != a_bank_s0)
      && (CREDIT_W'(both_count_s0) <= pack_req_credit_s0)
      && !mem_req_block_s0[b_bank_s0]
      && !(b_next_list_s0 && b_last_s0);

  // Bank reads
  always_comb begin
    for (int bank = 0; bank < ROW_BANKS; bank++) begin
      if (issue_a_s0 && (a_bank_s0 == bank[0])) begin
        req_mem_read_s0[bank] = 1'b1;
        req_mem_addr_s0[bank] = a_row_s0[SYN_ROW_W-1:1];
      end else begin
        req_mem_read_s0[bank] = issue_b_s0 && (b_bank_s0 == bank[0]);
        req_mem_addr_s0[bank] = b_row_s0[SYN_ROW_W-1:1];
      end
    end
  end

  // Rows to the packer
  assign req_pack_valid_s0     = {issue_b_s0, issue_a_s0};
  assign req_pack_bank_s0      = {b_bank_s0, a_bank_s0};
  assign req_pack_offset_s0[0] = a_offset_s0;
  assign req_pack_offset_s0[1] = b_offset_s0;
  assign req_pack_count_s0[0]  = a_count_s0;
  assign req_pack_count_s0[1]  = b_count_s0;
  assign req_pack_last_s0      = {b_last_s0, a_last_s0};
  assign req_pack_tag_s0[0]    = list_tag_s0[0];
  assign req_pack_tag_s0[1]    = b_tag_s0;
  assign req_pack_epoch_s0     = {b_epoch_s0, list_epoch_s0[0]};

  // ==========================================================================
  // List update
  // ==========================================================================
  logic                  current_done_s0;
  logic                  keep_current_s0;
  logic                  keep_next_s0;
  logic                  take_desc_s0;
  logic                  next_fill_s0;
  logic [ SYN_IDX_W-1:0] current_index_next_s0;
  logic [LIST_LEN_W-1:0] current_remaining_next_s0;
  logic [ SYN_IDX_W-1:0] next_index_next_s0;
  logic [LIST_LEN_W-1:0] next_remaining_next_s0;

  assign current_done_s0 = issue_a_s0 && (a_last_s0 || (issue_b_s0 && !b_next_list_s0 && b_last_s0));
  assign keep_current_s0 = list_valid_s0[0] && !current_done_s0;
  assign keep_next_s0 = list_valid_s0[1];
  assign take_desc_s0 = ingress_fetch_desc_valid && fetch_ingress_desc_ready;
  assign next_fill_s0 = (keep_current_s0 && (keep_next_s0 || take_desc_s0))
      || (keep_next_s0 && take_desc_s0);

  // Issued rows leave the list row aligned
  always_comb begin
    current_index_next_s0     = list_index_s0[0];
    current_remaining_next_s0 = list_remaining_s0[0];
    if (issue_b_s0 && !b_next_list_s0) begin
      current_index_next_s0     = {b_row_s0 + 1'b1, OFFSET_W'(0)};
      current_remaining_next_s0 = b_rest_s0;
    end else if (issue_a_s0) begin
      current_index_next_s0     = {a_row_s0 + 1'b1, OFFSET_W'(0)};
      current_remaining_next_s0 = a_rest_s0;
    end

    // The next list only moves on after row B, which also ends the current one
    next_index_next_s0     = list_index_s0[1];
    next_remaining_next_s0 = list_remaining_s0[1];
    if (issue_b_s0 && b_next_list_s0) begin
      next_index_next_s0     = {b_row_s0 + 1'b1, OFFSET_W'(0)};
      next_remaining_next_s0 = b_rest_s0;
    end
  end

  // Shift the lists down and fill from the descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_s0            <= '0;
      fetch_ingress_desc_ready <= 1'b0;
    end else begin
      list_valid_s0[0]         <= keep_current_s0 || keep_next_s0 || take_desc_s0;
      list_valid_s0[1]         <= next_fill_s0;
      fetch_ingress_desc_ready <= !next_fill_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_current_s0) begin
      list_index_s0[0]     <= current_index_next_s0;
      list_remaining_s0[0] <= current_remaining_next_s0;
    end else if (keep_next_s0) begin
      list_index_s0[0]     <= next_index_next_s0;
      list_remaining_s0[0] <= next_remaining_next_s0;
      list_tag_s0[0]       <= list_tag_s0[1];
      list_epoch_s0[0]     <= list_epoch_s0[1];
    end else if (take_desc_s0) begin
      list_index_s0[0]     <= ingress_fetch_desc.base;
      list_remaining_s0[0] <= ingress_fetch_desc.length;
      list_tag_s0[0]       <= ingress_fetch_desc.tag;
      list_epoch_s0[0]     <= ingress_fetch_desc.epoch;
    end

    if (take_desc_s0) begin
      list_index_s0[1]     <= ingress_fetch_desc.base;
      list_remaining_s0[1] <= ingress_fetch_desc.length;
      list_tag_s0[1]       <= ingress_fetch_desc.tag;
      list_epoch_s0[1]     <= ingress_fetch_desc.epoch;
    end
  end

endmodule
