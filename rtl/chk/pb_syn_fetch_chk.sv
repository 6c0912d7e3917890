// ============================================================================
// pb_syn_fetch_chk.sv : synapse fetch assertions
// ============================================================================

module pb_syn_fetch_chk
  import pb_pkg::*;
#(
    localparam int unsigned NUM_WAYS     = 2,
    localparam int unsigned ROW_BANKS    = 2,
    localparam int unsigned OFFSET_W     = $clog2(SYN_PER_ROW),
    localparam int unsigned COUNT_W      = $clog2(SYN_PER_ROW + 1),
    localparam int unsigned CREDIT_W     = 5,
    localparam int unsigned BUFFER_DEPTH = 16,
    localparam int unsigned TPORT_WAIT   = 8
) (
    input logic clk,
    input logic rst_n,

    input logic          ingress_fetch_desc_valid,
    input logic          fetch_ingress_desc_ready,
    input pb_list_desc_t ingress_fetch_desc,

    input logic        [SYN_PER_ROW-1:0] fetch_router_valid,
    input pb_contrib_t [SYN_PER_ROW-1:0] fetch_router_contrib,
    input logic                          router_fetch_ready,
    input logic                          fetch_regs_list_error,

    input logic                    tport_syn_req,
    input logic                    tport_syn_we,
    input logic [   SYN_ROW_W-1:0] tport_syn_addr,
    input logic [SYN_ROW_BITS-1:0] tport_syn_wdata,
    input logic                    syn_tport_gnt,
    input logic                    syn_tport_rvalid,

    input logic [ CREDIT_W-1:0] pack_req_credit_s0,
    input logic [ROW_BANKS-1:0] mem_req_block_s0,
    input logic [ROW_BANKS-1:0] req_mem_read_s0,
    input logic [ NUM_WAYS-1:0] req_pack_valid_s0,
    input logic [ NUM_WAYS-1:0] req_pack_bank_s0,
    input logic [ OFFSET_W-1:0] req_pack_offset_s0[NUM_WAYS],
    input logic [  COUNT_W-1:0] req_pack_count_s0 [NUM_WAYS],
    input logic [ NUM_WAYS-1:0] req_pack_last_s0
);

  default clocking @(posedge clk);
  endclocking

  // The assertions sample rst_n as a disable, not as a flop reset.
  // verilator lint_off SYNCASYNCNET
  default disable iff (!rst_n);
  // verilator lint_on SYNCASYNCNET

  // ==========================================================================
  // Model of the entries held by the unit
  // ==========================================================================
  // Entries issued and not yet taken by the router: rows being read, the
  // realignment buffer and the output group. Only the group is outside the
  // credit count.
  localparam int unsigned HELD_W = $clog2(BUFFER_DEPTH + SYN_PER_ROW + 1);

  logic [HELD_W-1:0] held_entries;
  logic [HELD_W-1:0] issued_entries;
  logic [HELD_W-1:0] group_entries;

  always_comb begin
    issued_entries = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (req_pack_valid_s0[way]) begin
        issued_entries = issued_entries + HELD_W'(req_pack_count_s0[way]);
      end
    end
    group_entries = HELD_W'($countones(fetch_router_valid));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_entries <= '0;
    end else begin
      held_entries <= held_entries + issued_entries
                    - ((router_fetch_ready && (|fetch_router_valid)) ? group_entries : '0);
    end
  end

  // ==========================================================================
  // Descriptor handshake
  // ==========================================================================
  a_desc_length :
  assert property (ingress_fetch_desc_valid |-> ingress_fetch_desc.length != '0);

  a_desc_held :
  assert property (
    ingress_fetch_desc_valid && !fetch_ingress_desc_ready
    |=> ingress_fetch_desc_valid && $stable(
      ingress_fetch_desc
  ));

  // ==========================================================================
  // Contribution groups
  // ==========================================================================
  a_group_contiguous :
  assert property (fetch_router_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  a_group_held :
  assert property ((|fetch_router_valid) && !router_fetch_ready |=> $stable(
      fetch_router_valid
  ) && $stable(
      fetch_router_contrib
  ));

  // ==========================================================================
  // Credits
  // ==========================================================================
  a_credit_range :
  assert property (pack_req_credit_s0 <= CREDIT_W'(BUFFER_DEPTH));

  a_credit_covers_issue :
  assert property (issued_entries <= HELD_W'(pack_req_credit_s0));

  a_credit_balance :
  assert property (
    HELD_W'(pack_req_credit_s0) + held_entries - group_entries == HELD_W'(BUFFER_DEPTH));

  // ==========================================================================
  // Row issue
  // ==========================================================================
  a_way_order :
  assert property (req_pack_valid_s0[1] |-> req_pack_valid_s0[0]);

  a_way_banks :
  assert property ((&req_pack_valid_s0) |-> req_pack_bank_s0[0] != req_pack_bank_s0[1]);

  a_one_list_end :
  assert property (!(&(req_pack_valid_s0 & req_pack_last_s0)));

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
    a_way_count :
    assert property (
      req_pack_valid_s0[way]
      |-> req_pack_count_s0[way] != '0
          && COUNT_W'(req_pack_offset_s0[way]) + req_pack_count_s0[way] <= COUNT_W'(SYN_PER_ROW));
  end

  for (genvar bank = 0; bank < ROW_BANKS; bank++) begin : g_bank
    a_bank_read :
    assert property (
      req_mem_read_s0[bank]
      == ((req_pack_valid_s0[0] && req_pack_bank_s0[0] == bank[0])
          || (req_pack_valid_s0[1] && req_pack_bank_s0[1] == bank[0])));

    a_block_respected :
    assert property (mem_req_block_s0[bank] |-> !req_mem_read_s0[bank]);

    a_block_for_request :
    assert property (mem_req_block_s0[bank] |-> tport_syn_req && tport_syn_addr[0] == bank[0]);
  end

  // ==========================================================================
  // Table port
  // ==========================================================================
  a_tport_held :
  assert property (tport_syn_req && !syn_tport_gnt |=> tport_syn_req && $stable(
      tport_syn_we
  ) && $stable(
      tport_syn_addr
  ) && $stable(
      tport_syn_wdata
  ));

  a_tport_gnt_request :
  assert property (syn_tport_gnt |-> tport_syn_req);

  a_tport_gnt_free_bank :
  assert property (syn_tport_gnt |-> !req_mem_read_s0[tport_syn_addr[0]]);

  a_tport_gnt_in_eight :
  assert property ((tport_syn_req && !syn_tport_gnt) [* (TPORT_WAIT - 1)] |=> syn_tport_gnt);

  a_tport_read_data :
  assert property (syn_tport_gnt && !tport_syn_we |-> ##2 syn_tport_rvalid);

  a_tport_read_cause :
  assert property (syn_tport_rvalid |-> $past(syn_tport_gnt && !tport_syn_we, 2));

  // ==========================================================================
  // List errors
  // ==========================================================================
  a_list_error_at_end :
  assert property (fetch_regs_list_error |-> $past(|(req_pack_valid_s0 & req_pack_last_s0), 2));

  // ==========================================================================
  // Reset
  // ==========================================================================
  // From the second sampled cycle of reset, because a reset held from time
  // zero gives the flops no falling edge and clears them only at a clock
  a_reset_quiet :
  assert property (
    disable iff (1'b0)
    !rst_n ##1 !rst_n |-> !fetch_ingress_desc_ready && fetch_router_valid == '0 && !syn_tport_rvalid
        && !fetch_regs_list_error);

  // ==========================================================================
  // Cover points
  // ==========================================================================
  c_list_boundary_pair :
  cover property ((&req_pack_valid_s0) && req_pack_last_s0[0] && !req_pack_last_s0[1]);
  c_tport_forced :
  cover property (|mem_req_block_s0);
  c_credit_exhausted :
  cover property (pack_req_credit_s0 == '0);
  c_group_partial :
  cover property (router_fetch_ready && fetch_router_valid != '0 && fetch_router_valid != '1);
  c_list_error :
  cover property (fetch_regs_list_error);

endmodule
