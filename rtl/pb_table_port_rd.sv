// ============================================================================
// pb_table_port_rd.sv : table port read engine with reorder buffer
// ============================================================================

module pb_table_port_rd
  import pb_pkg::*;
#(
    parameter  int unsigned AXI_ID_W  = 4,
    parameter  int unsigned WORD_W    = 14,
    parameter  int unsigned ROB_DEPTH = 8,
    localparam int unsigned TAG_W     = $clog2(ROB_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Decoded read beats
    input  logic                     dec_beat_valid,
    output logic                     dec_beat_ready,
    input  logic      [AXI_ID_W-1:0] dec_beat_id,
    input  logic                     dec_beat_last,
    input  logic                     dec_beat_slverr,
    input  logic                     dec_beat_decerr,
    input  pb_table_e                dec_beat_table,
    input  logic      [  WORD_W-1:0] dec_beat_word,
    input  logic      [  BANK_W-1:0] dec_beat_lane,
    input  logic                     dec_beat_half,
    input  logic      [         1:0] dec_beat_quad,
    input  logic      [         7:0] dec_beat_bytes,

    // Requests to the owner arbiters
    output logic                      rd_req,
    output pb_table_e                 rd_table,
    output logic      [   WORD_W-1:0] rd_word,
    output logic      [NUM_BANKS-1:0] rd_lanes,
    output logic      [    TAG_W-1:0] rd_tag,
    input  logic      [NUM_BANKS-1:0] rd_gnt,

    // Read returns
    input logic                               axon_rvalid,
    input logic           [        TAG_W-1:0] axon_rtag,
    input pb_axon_entry_t [              1:0] axon_rdata,
    input logic                               syn_rvalid,
    input logic           [        TAG_W-1:0] syn_rtag,
    input logic           [ SYN_ROW_BITS-1:0] syn_rdata,
    input logic           [    NUM_BANKS-1:0] nstate_rvalid,
    input logic           [        TAG_W-1:0] nstate_rtag  [NUM_BANKS],
    input logic           [NSTATE_DATA_W-1:0] nstate_rdata [NUM_BANKS],
    input logic           [    NUM_BANKS-1:0] ring_rvalid,
    input logic           [        TAG_W-1:0] ring_rtag    [NUM_BANKS],
    input logic           [  RING_DATA_W-1:0] ring_rdata   [NUM_BANKS],

    // AXI4 read data
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [        63:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // ==========================================================================
  // Beat acceptance
  // ==========================================================================
  typedef struct packed {
    pb_table_e            table_sel;
    logic [WORD_W-1:0]    word;
    logic [NUM_BANKS-1:0] lanes;
    logic [TAG_W-1:0]     tag;
  } issue_t;

  logic                   beat_access;
  logic                   beat_fire;
  logic   [NUM_BANKS-1:0] beat_lanes;
  logic   [          1:0] beat_resp;
  issue_t                 issue_in;
  issue_t                 issue_head;
  logic                   issue_full;
  logic                   issue_empty;
  logic                   issue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [          1:0] issue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic   [    TAG_W-1:0] rob_head_q;
  logic   [    TAG_W-1:0] rob_tail_q;
  logic   [      TAG_W:0] rob_count_q;
  logic                   rob_space;
  logic                   rob_pop;

  assign beat_access    = !dec_beat_slverr && !dec_beat_decerr;
  assign rob_space      = rob_count_q != (TAG_W + 1)'(ROB_DEPTH);

  // Error beats take a reorder slot but make no access
  assign dec_beat_ready = rob_space && (!beat_access || !issue_full);
  assign beat_fire      = dec_beat_valid && dec_beat_ready;

  always_comb begin
    beat_lanes = '0;
    case (dec_beat_table)
      TABLE_NEURON: beat_lanes[dec_beat_lane] = 1'b1;
      TABLE_RING: begin
        for (int j = 0; j < RING_LANES; j++) begin
          if (dec_beat_bytes[2*j] || dec_beat_bytes[2*j+1]) beat_lanes[j%NUM_BANKS] = 1'b1;
        end
      end
      default: beat_lanes[0] = 1'b1;
    endcase
  end

  always_comb begin
    beat_resp = RespOkay;
    if (dec_beat_decerr) beat_resp = RespDecerr;
    if (dec_beat_slverr) beat_resp = RespSlverr;
  end

  assign issue_in = '{
          table_sel: dec_beat_table,
          word: dec_beat_word,
          lanes: beat_lanes,
          tag: rob_tail_q
      };

  // ==========================================================================
  // Issue queue
  // ==========================================================================
  // The queue decouples the owner grants from the beat generator, so a grant
  // only moves the queue head and never reaches the address counters.
  logic [NUM_BANKS-1:0] head_granted_q;
  logic [NUM_BANKS-1:0] head_granted_next;

  pb_fifo #(
      .WIDTH($bits(issue_t)),
      .DEPTH(2)
  ) u_issue_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (beat_fire && beat_access),
      .push_data(issue_in),
      .full     (issue_full),
      .pop      (issue_pop),
      .pop_data (issue_head),
      .empty    (issue_empty),
      .count    (issue_count)
  );

  assign head_granted_next = head_granted_q | rd_gnt;
  assign issue_pop         = !issue_empty && ((issue_head.lanes & ~head_granted_next) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_granted_q <= '0;
    end else if (issue_pop) begin
      head_granted_q <= '0;
    end else if (|rd_gnt) begin
      head_granted_q <= head_granted_next;
    end
  end

  assign rd_req   = !issue_empty;
  assign rd_table = issue_head.table_sel;
  assign rd_word  = issue_head.word;
  assign rd_lanes = issue_head.lanes & ~head_granted_q;
  assign rd_tag   = issue_head.tag;

  // ==========================================================================
  // Return data placement
  // ==========================================================================
  logic                 rob_valid_q[ROB_DEPTH];
  logic [NUM_BANKS-1:0] rob_wait_q [ROB_DEPTH];
  logic [         63:0] rob_data_q [ROB_DEPTH];
  logic [          1:0] rob_resp_q [ROB_DEPTH];
  logic                 rob_last_q [ROB_DEPTH];
  logic [ AXI_ID_W-1:0] rob_id_q   [ROB_DEPTH];
  logic                 rob_half_q [ROB_DEPTH];
  logic [          1:0] rob_quad_q [ROB_DEPTH];

  logic [         63:0] axon_beat;
  logic [         63:0] syn_beat;
  logic [         63:0] nstate_beat[NUM_BANKS];
  logic [         63:0] ring_beat  [NUM_BANKS];

  // Axon pair fills the whole beat
  assign axon_beat = {
    (32 - AXON_ENTRY_W)'(0), axon_rdata[1], (32 - AXON_ENTRY_W)'(0), axon_rdata[0]
  };

  // Synapse half row: entries 2h and 2h+1
  always_comb begin
    logic                   half;
    logic [SYN_ENTRY_W-1:0] entry_lo;
    logic [SYN_ENTRY_W-1:0] entry_hi;
    half     = rob_half_q[syn_rtag];
    entry_lo = syn_rdata[(2*half)*SYN_ENTRY_W+:SYN_ENTRY_W];
    entry_hi = syn_rdata[(2*half+1)*SYN_ENTRY_W+:SYN_ENTRY_W];
    syn_beat = {(32 - SYN_ENTRY_W)'(0), entry_hi, (32 - SYN_ENTRY_W)'(0), entry_lo};
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_lane_beat
    // Neuron state: even or odd local index of the word
    always_comb begin
      logic half;
      half           = rob_half_q[nstate_rtag[b]];
      nstate_beat[b] = 64'(nstate_rdata[b][half*NSTATE_SLOT_W+:NEURON_STATE_W]);
    end

    // Ring: this bank holds halfwords j with j mod NUM_BANKS equal to b
    always_comb begin
      logic [1:0] quad;
      logic [3:0] neuron_low;
      logic [1:0] sub;
      quad         = rob_quad_q[ring_rtag[b]];
      ring_beat[b] = '0;
      for (int j = b; j < RING_LANES; j += NUM_BANKS) begin
        neuron_low             = {quad, 2'(j)};
        sub                    = 2'(neuron_low >> BANK_W);
        ring_beat[b][16*j+:16] = ring_rdata[b][CHARGE_W*sub+:CHARGE_W];
      end
    end
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================
  logic [NUM_BANKS-1:0] rob_wait_clear[ROB_DEPTH];
  logic [         63:0] rob_data_set  [ROB_DEPTH];

  always_comb begin
    for (int e = 0; e < ROB_DEPTH; e++) begin
      rob_wait_clear[e] = '0;
      rob_data_set[e]   = '0;
      if (axon_rvalid && axon_rtag == TAG_W'(e)) begin
        rob_wait_clear[e][0] = 1'b1;
        rob_data_set[e]      = rob_data_set[e] | axon_beat;
      end
      if (syn_rvalid && syn_rtag == TAG_W'(e)) begin
        rob_wait_clear[e][0] = 1'b1;
        rob_data_set[e]      = rob_data_set[e] | syn_beat;
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (nstate_rvalid[b] && nstate_rtag[b] == TAG_W'(e)) begin
          rob_wait_clear[e][b] = 1'b1;
          rob_data_set[e]      = rob_data_set[e] | nstate_beat[b];
        end
        if (ring_rvalid[b] && ring_rtag[b] == TAG_W'(e)) begin
          rob_wait_clear[e][b] = 1'b1;
          rob_data_set[e]      = rob_data_set[e] | ring_beat[b];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < ROB_DEPTH; e++) begin
        rob_valid_q[e] <= 1'b0;
        rob_wait_q[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < ROB_DEPTH; e++) begin
        if (beat_fire && rob_tail_q == TAG_W'(e)) begin
          rob_valid_q[e] <= 1'b1;
          rob_wait_q[e]  <= beat_access ? beat_lanes : '0;
        end else begin
          if (rob_pop && rob_head_q == TAG_W'(e)) rob_valid_q[e] <= 1'b0;
          rob_wait_q[e] <= rob_wait_q[e] & ~rob_wait_clear[e];
        end
      end
    end
  end

  // Slots are cleared on allocation, so error beats read as zero and ring
  // halfwords from several banks can be ORed in.
  always_ff @(posedge clk) begin
    for (int e = 0; e < ROB_DEPTH; e++) begin
      if (beat_fire && rob_tail_q == TAG_W'(e)) begin
        rob_data_q[e] <= '0;
        rob_resp_q[e] <= beat_resp;
        rob_last_q[e] <= dec_beat_last;
        rob_id_q[e]   <= dec_beat_id;
        rob_half_q[e] <= dec_beat_half;
        rob_quad_q[e] <= dec_beat_quad;
      end else if (|rob_wait_clear[e]) begin
        rob_data_q[e] <= rob_data_q[e] | rob_data_set[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q  <= '0;
      rob_tail_q  <= '0;
      rob_count_q <= '0;
    end else begin
      if (beat_fire) rob_tail_q <= rob_tail_q + TAG_W'(1);
      if (rob_pop) rob_head_q <= rob_head_q + TAG_W'(1);
      if (beat_fire && !rob_pop) rob_count_q <= rob_count_q + (TAG_W + 1)'(1);
      else if (rob_pop && !beat_fire) rob_count_q <= rob_count_q - (TAG_W + 1)'(1);
    end
  end

  // ==========================================================================
  // Read data channel
  // ==========================================================================
  logic                r_valid_q;
  logic [        63:0] r_data_q;
  logic [         1:0] r_resp_q;
  logic                r_last_q;
  logic [AXI_ID_W-1:0] r_id_q;

  assign rob_pop = rob_valid_q[rob_head_q] && (rob_wait_q[rob_head_q] == '0)
      && (!r_valid_q || s_axi_rready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (rob_pop) begin
      r_valid_q <= 1'b1;
    end else if (s_axi_rready) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rob_pop) begin
      r_data_q <= rob_data_q[rob_head_q];
      r_resp_q <= rob_resp_q[rob_head_q];
      r_last_q <= rob_last_q[rob_head_q];
      r_id_q   <= rob_id_q[rob_head_q];
    end
  end

  assign s_axi_rvalid = r_valid_q;
  assign s_axi_rdata  = r_data_q;
  assign s_axi_rresp  = r_resp_q;
  assign s_axi_rlast  = r_last_q;
  assign s_axi_rid    = r_id_q;

endmodule
