// ============================================================================
// pb_table_port_wr.sv : table port write engine, combining and RMW
// ============================================================================

module pb_table_port_wr
  import pb_pkg::*;
#(
    parameter  int unsigned AXI_ID_W = 4,
    parameter  int unsigned WORD_W   = 14,
    localparam int unsigned WDATA_W  = 128
) (
    input logic clk,
    input logic rst_n,
    input logic port_ready,
    input logic seq_tport_phase_busy,

    // Decoded write beats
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
    input  logic      [         7:0] dec_beat_bytes,

    // AXI4 write data and response
    input  logic [        63:0] s_axi_wdata,
    input  logic [         7:0] s_axi_wstrb,
    // Beats are counted from AWLEN, and the checker compares WLAST with it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    // Requests to the owner arbiters
    output logic                      wr_req,
    output logic                      wr_we,
    output pb_table_e                 wr_table,
    output logic      [   WORD_W-1:0] wr_word,
    output logic      [NUM_BANKS-1:0] wr_lanes,
    output logic      [  WDATA_W-1:0] wr_wdata,
    input  logic                      wr_gnt,
    input  logic                      wr_rvalid,
    input  logic      [  WDATA_W-1:0] wr_rdata
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  localparam int unsigned Bytes = WDATA_W / 8;

  // ==========================================================================
  // Memory word and beat container
  // ==========================================================================
  // Write data is gathered in a 16-byte container that holds two beats in
  // table slot layout. The memory word packs the same fields without the
  // reserved bits.
  function automatic logic [WDATA_W-1:0] container_to_word(pb_table_e table_sel,
                                                           logic [WDATA_W-1:0] c);
    logic [WDATA_W-1:0] w;
    w = '0;
    case (table_sel)
      TABLE_AXON: begin
        for (int s = 0; s < 2; s++) w[s*AXON_ENTRY_W+:AXON_ENTRY_W] = c[32*s+:AXON_ENTRY_W];
      end
      TABLE_SYN: begin
        for (int s = 0; s < SYN_PER_ROW; s++) w[s*SYN_ENTRY_W+:SYN_ENTRY_W] = c[32*s+:SYN_ENTRY_W];
      end
      default: begin
        for (int s = 0; s < NSTATE_PER_WORD; s++) begin
          w[s*NSTATE_SLOT_W+:NEURON_STATE_W] = c[s*NSTATE_SLOT_W+:NEURON_STATE_W];
        end
      end
    endcase
    return w;
  endfunction

  function automatic logic [WDATA_W-1:0] word_to_container(pb_table_e table_sel,
                                                           logic [WDATA_W-1:0] w);
    logic [WDATA_W-1:0] c;
    c = '0;
    case (table_sel)
      TABLE_AXON: begin
        for (int s = 0; s < 2; s++) c[32*s+:AXON_ENTRY_W] = w[s*AXON_ENTRY_W+:AXON_ENTRY_W];
      end
      TABLE_SYN: begin
        for (int s = 0; s < SYN_PER_ROW; s++) c[32*s+:SYN_ENTRY_W] = w[s*SYN_ENTRY_W+:SYN_ENTRY_W];
      end
      default: begin
        for (int s = 0; s < NSTATE_PER_WORD; s++) begin
          c[s*NSTATE_SLOT_W+:NEURON_STATE_W] = w[s*NSTATE_SLOT_W+:NEURON_STATE_W];
        end
      end
    endcase
    return c;
  endfunction

  // Container bytes that carry table bits
  function automatic logic [Bytes-1:0] needed_bytes(pb_table_e table_sel);
    logic [Bytes-1:0] mask;
    mask = '0;
    case (table_sel)
      TABLE_AXON: begin
        for (int s = 0; s < 2; s++) mask[4*s+:4] = 4'((1 << ((AXON_ENTRY_W + 7) / 8)) - 1);
      end
      TABLE_SYN: begin
        for (int s = 0; s < SYN_PER_ROW; s++) mask[4*s+:4] = 4'((1 << ((SYN_ENTRY_W + 7) / 8)) - 1);
      end
      default: begin
        for (int s = 0; s < NSTATE_PER_WORD; s++) begin
          mask[8*s+:8] = 8'((1 << ((NEURON_STATE_W + 7) / 8)) - 1);
        end
      end
    endcase
    return mask;
  endfunction

  // ==========================================================================
  // Write data buffer
  // ==========================================================================
  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
  } wbeat_t;

  wbeat_t w_in;
  wbeat_t w_head;
  logic   w_valid;
  logic   w_ready;
  logic   w_skid_ready;

  assign w_in         = '{data: s_axi_wdata, strb: s_axi_wstrb};
  assign s_axi_wready = w_skid_ready && port_ready;

  pb_skid #(
      .WIDTH($bits(wbeat_t))
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_axi_wvalid && port_ready),
      .in_ready (w_skid_ready),
      .in_data  (w_in),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w_head)
  );

  // ==========================================================================
  // Beat response
  // ==========================================================================
  logic       beat_valid;
  logic       beat_take;
  logic       beat_access;
  logic [1:0] beat_resp;
  logic [1:0] burst_resp_q;
  logic [1:0] burst_resp;

  assign beat_valid     = dec_beat_valid && w_valid;
  assign dec_beat_ready = beat_take;
  assign w_ready        = beat_take;

  always_comb begin
    beat_resp = RespOkay;
    if (dec_beat_table == TABLE_RING) beat_resp = RespSlverr;
    if (dec_beat_decerr) beat_resp = RespDecerr;
    if (dec_beat_slverr) beat_resp = RespSlverr;
  end

  assign beat_access = beat_resp == RespOkay;
  assign burst_resp  = (beat_resp > burst_resp_q) ? beat_resp : burst_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_resp_q <= RespOkay;
    end else if (beat_take) begin
      burst_resp_q <= dec_beat_last ? RespOkay : burst_resp;
    end
  end

  // ==========================================================================
  // Combining stage
  // ==========================================================================
  // Beats of one burst are gathered per memory word. The two states of a
  // neuron word are four beats apart, so neuron words get one container per
  // lane and the other tables use container 0. A container is pushed when a
  // beat of its lane needs another word, and all of them when the burst ends.
  typedef struct packed {
    pb_table_e          table_sel;
    logic [WORD_W-1:0]  word;
    logic [BANK_W-1:0]  lane;
    logic [WDATA_W-1:0] data;
    logic [Bytes-1:0]   be;
  } cont_t;

  typedef struct packed {
    pb_table_e           table_sel;
    logic [WORD_W-1:0]   word;
    logic [BANK_W-1:0]   lane;
    logic [WDATA_W-1:0]  data;
    logic [Bytes-1:0]    be;
    logic access;
    logic                full;
    logic                last;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
  } word_t;

  logic  [NUM_BANKS-1:0] cont_valid_q;
  cont_t                 cont_q       [NUM_BANKS];
  logic                  closing_q;
  logic  [ AXI_ID_W-1:0] close_id_q;
  logic  [          1:0] close_resp_q;

  logic  [  WDATA_W-1:0] beat_data;
  logic  [    Bytes-1:0] beat_be;
  logic  [   BANK_W-1:0] beat_cont;
  cont_t                 beat_new;
  logic                  beat_hit;
  logic                  beat_evict;
  logic                  beat_load;
  logic                  beat_merge;
  logic  [   BANK_W-1:0] close_sel;
  logic                  close_final;
  logic                  close_push;
  logic                  evict_push;
  logic                  word_push;
  cont_t                 push_cont;
  logic                  word_full;
  word_t                 word_in;

  assign beat_data = dec_beat_half ? {w_head.data, 64'b0} : {64'b0, w_head.data};
  assign beat_be   = dec_beat_half ? {w_head.strb & dec_beat_bytes, 8'b0}
                                   : {8'b0, w_head.strb & dec_beat_bytes};
  assign beat_cont = (dec_beat_table == TABLE_NEURON) ? dec_beat_lane : '0;

  assign beat_new = '{
          table_sel: dec_beat_table,
          word: dec_beat_word,
          lane: dec_beat_lane,
          data: beat_data,
          be: beat_be
      };

  assign beat_hit = cont_valid_q[beat_cont] && cont_q[beat_cont].table_sel == dec_beat_table
      && cont_q[beat_cont].word == dec_beat_word;
  assign beat_evict = cont_valid_q[beat_cont] && !beat_hit;

  // Closing pushes the lowest container first and marks the final push
  always_comb begin
    close_sel = '0;
    for (int k = NUM_BANKS - 1; k >= 0; k--) begin
      if (cont_valid_q[k]) close_sel = BANK_W'(k);
    end
  end

  assign close_final = (cont_valid_q & (cont_valid_q - 1'b1)) == '0;
  assign close_push  = closing_q && !word_full;

  // While the final container of a burst leaves, the next burst may start
  always_comb begin
    beat_take = 1'b0;
    if (beat_valid) begin
      if (closing_q) beat_take = close_push && close_final;
      else beat_take = !beat_access || !beat_evict || !word_full;
    end
  end

  assign evict_push = !closing_q && beat_take && beat_access && beat_evict;
  assign beat_merge = !closing_q && beat_take && beat_access && beat_hit;
  assign beat_load  = beat_take && beat_access && !beat_merge;
  assign word_push  = close_push || evict_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cont_valid_q <= '0;
      closing_q    <= 1'b0;
    end else begin
      if (close_push) begin
        cont_valid_q[close_sel] <= 1'b0;
        if (close_final) closing_q <= 1'b0;
      end
      if (beat_load) cont_valid_q[beat_cont] <= 1'b1;
      if (beat_take && dec_beat_last) closing_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take && dec_beat_last) begin
      close_id_q   <= dec_beat_id;
      close_resp_q <= burst_resp;
    end
    for (int k = 0; k < NUM_BANKS; k++) begin
      if (beat_load && beat_cont == BANK_W'(k)) begin
        cont_q[k] <= beat_new;
      end else if (beat_merge && beat_cont == BANK_W'(k)) begin
        for (int i = 0; i < Bytes; i++) begin
          if (beat_be[i]) cont_q[k].data[8*i+:8] <= beat_data[8*i+:8];
        end
        cont_q[k].be <= cont_q[k].be | beat_be;
      end
    end
  end

  // A burst that wrote nothing still closes with one entry for its response
  assign push_cont = closing_q ? cont_q[close_sel] : cont_q[beat_cont];

  assign word_in = '{
          table_sel: push_cont.table_sel,
          word: push_cont.word,
          lane: push_cont.lane,
          data: push_cont.data,
          be: push_cont.be,
          access : !closing_q || (cont_valid_q != '0),
          full:
          (
          push_cont.be & needed_bytes(push_cont.table_sel)
          ) ==
          needed_bytes
          (
              push_cont.table_sel
          ),
          last: closing_q && close_final,
          resp: close_resp_q,
          id: close_id_q
      };

  // ==========================================================================
  // Word queue
  // ==========================================================================
  word_t word_head;
  logic word_empty;
  logic word_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */


  pb_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(2)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (word_push),
      .push_data(word_in),
      .full     (word_full),
      .pop      (word_pop),
      .pop_data (word_head),
      .empty    (word_empty),
      .count    (word_count)
  );

  // ==========================================================================
  // Read-merge-write
  // ==========================================================================
  typedef enum logic [1:0] {
    RMW_START = 2'd0,
    RMW_WAIT  = 2'd1,
    RMW_WRITE = 2'd2
  } rmw_state_e;

  rmw_state_e               rmw_state_q;
  logic                     rmw_wait;
  logic                     rmw_stale_q;
  logic       [WDATA_W-1:0] rmw_word_q;
  logic       [WDATA_W-1:0] rmw_merged;
  logic       [WDATA_W-1:0] read_container;
  logic                     head_neuron;
  logic                     head_skip;
  logic                     phase_hit;
  logic                     b_full;
  logic                     b_room;

  assign head_neuron = word_head.table_sel == TABLE_NEURON;
  assign head_skip   = !word_empty && rmw_state_q == RMW_START && !word_head.access;
  assign phase_hit   = head_neuron && seq_tport_phase_busy;
  assign b_room      = !word_head.last || !b_full;

  always_comb begin
    read_container = word_to_container(word_head.table_sel, wr_rdata);
    for (int i = 0; i < Bytes; i++) begin
      if (word_head.be[i]) read_container[8*i+:8] = word_head.data[8*i+:8];
    end
    rmw_merged = container_to_word(word_head.table_sel, read_container);
  end

  always_comb begin
    wr_req   = 1'b0;
    wr_we    = 1'b0;
    wr_wdata = rmw_word_q;
    if (!word_empty) begin
      unique case (rmw_state_q)
        RMW_START: begin
          wr_req   = word_head.access && (!word_head.full || b_room);
          wr_we    = word_head.full;
          wr_wdata = container_to_word(word_head.table_sel, word_head.data);
        end
        RMW_WRITE: begin
          wr_req = b_room;
          wr_we  = 1'b1;
        end
        default: ;
      endcase
    end
  end

  assign wr_table = word_head.table_sel;
  assign wr_word  = word_head.word;
  always_comb begin
    wr_lanes = '0;
    if (word_head.table_sel == TABLE_NEURON) wr_lanes[word_head.lane] = 1'b1;
    else wr_lanes[0] = 1'b1;
  end

  assign word_pop = (head_skip && b_room) || (wr_req && wr_we && wr_gnt);

  // A neuron pair read before a phase is stale once the phase has run, so the
  // read is repeated after the phase.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_state_q <= RMW_START;
      rmw_stale_q <= 1'b0;
    end else begin
      unique case (rmw_state_q)
        RMW_START: begin
          if (wr_req && !wr_we && wr_gnt) begin
            rmw_state_q <= RMW_WAIT;
            rmw_stale_q <= 1'b0;
          end
        end
        RMW_WAIT: begin
          if (wr_rvalid) begin
            rmw_state_q <= (rmw_stale_q || phase_hit) ? RMW_START : RMW_WRITE;
          end else if (phase_hit) begin
            rmw_stale_q <= 1'b1;
          end
        end
        RMW_WRITE: begin
          if (word_pop) rmw_state_q <= RMW_START;
          else if (phase_hit) rmw_state_q <= RMW_START;
        end
        default: rmw_state_q <= RMW_START;
      endcase
    end
  end

  assign rmw_wait = rmw_state_q == RMW_WAIT;

  always_ff @(posedge clk) begin
    if (rmw_wait && wr_rvalid) rmw_word_q <= rmw_merged;
  end

  // ==========================================================================
  // Write response
  // ==========================================================================
  logic [AXI_ID_W+1:0] b_head;
  logic                b_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [         1:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pb_fifo #(
      .WIDTH(AXI_ID_W + 2),
      .DEPTH(2)
  ) u_b_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (word_pop && word_head.last),
      .push_data({word_head.id, word_head.resp}),
      .full     (b_full),
      .pop      (s_axi_bvalid && s_axi_bready),
      .pop_data (b_head),
      .empty    (b_empty),
      .count    (b_count)
  );

  assign s_axi_bvalid = !b_empty;
  assign s_axi_bid    = b_head[2+:AXI_ID_W];
  assign s_axi_bresp  = b_head[1:0];

endmodule
