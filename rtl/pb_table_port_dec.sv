// ============================================================================
// pb_table_port_dec.sv : AXI4 burst beats and table address decode
// ============================================================================

module pb_table_port_dec
  import pb_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_ADDR_W = 20,
    parameter int unsigned WORD_W     = 14
) (
    input logic clk,
    input logic rst_n,
    input logic port_ready,

    // Address channel (AW or AR)
    input  logic                  axi_valid,
    output logic                  axi_ready,
    input  logic [  AXI_ID_W-1:0] axi_id,
    input  logic [AXI_ADDR_W-1:0] axi_addr,
    input  logic [           7:0] axi_len,
    input  logic [           2:0] axi_size,
    input  logic [           1:0] axi_burst,

    // Decoded beats
    output logic                     dec_beat_valid,
    input  logic                     dec_beat_ready,
    output logic      [AXI_ID_W-1:0] dec_beat_id,
    output logic                     dec_beat_last,
    output logic                     dec_beat_slverr,
    output logic                     dec_beat_decerr,
    output pb_table_e                dec_beat_table,
    output logic      [  WORD_W-1:0] dec_beat_word,
    output logic      [  BANK_W-1:0] dec_beat_lane,
    output logic                     dec_beat_half,
    output logic      [         1:0] dec_beat_quad,
    output logic      [         7:0] dec_beat_bytes
);

  // ==========================================================================
  // Address map
  // ==========================================================================
  localparam logic [AXI_ADDR_W-1:0] AxonBase = AXI_ADDR_W'('h00000);
  localparam logic [AXI_ADDR_W-1:0] AxonSize = AXI_ADDR_W'('h04000);
  localparam logic [AXI_ADDR_W-1:0] NstateBase = AXI_ADDR_W'('h10000);
  localparam logic [AXI_ADDR_W-1:0] NstateSize = AXI_ADDR_W'('h04000);
  localparam logic [AXI_ADDR_W-1:0] RingBase = AXI_ADDR_W'('h20000);
  localparam logic [AXI_ADDR_W-1:0] RingSize = AXI_ADDR_W'('h10000);
  localparam logic [AXI_ADDR_W-1:0] SynBase = AXI_ADDR_W'('h40000);
  localparam logic [AXI_ADDR_W-1:0] SynSize = AXI_ADDR_W'('h40000);

  // Ring slot s starts at 2 * 2048 * s whatever the neuron count
  localparam int unsigned RingSlotLsb = 12;

  localparam logic [1:0] BurstFixed = 2'b00;
  localparam logic [1:0] BurstWrap = 2'b10;

  // ==========================================================================
  // Address channel buffer
  // ==========================================================================
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } addr_cmd_t;

  addr_cmd_t cmd_in;
  addr_cmd_t cmd;
  logic      cmd_valid;
  logic      cmd_ready;
  logic      skid_ready;

  // The skid is ready while empty, also in reset, so the port is gated
  assign axi_ready = skid_ready && port_ready;

  assign cmd_in = '{
          id: axi_id,
          addr: axi_addr,
          len: axi_len,
          size: axi_size,
          burst: axi_burst
      };

  pb_skid #(
      .WIDTH($bits(addr_cmd_t))
  ) u_cmd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_valid && port_ready),
      .in_ready (skid_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd)
  );

  // ==========================================================================
  // Burst generator
  // ==========================================================================
  logic                  burst_busy_q;
  logic [  AXI_ID_W-1:0] burst_id_q;
  logic [AXI_ADDR_W-1:0] burst_addr_q;
  logic [           7:0] burst_left_q;
  logic [           1:0] burst_size_q;
  logic [           1:0] burst_type_q;
  logic [           6:0] burst_wrap_mask_q;
  logic                  burst_bad_q;

  logic                  beat_fire;
  logic                  burst_load;
  logic                  cmd_bad;
  logic [           2:0] cmd_size_mask;
  logic [AXI_ADDR_W-1:0] size_bytes;
  logic [AXI_ADDR_W-1:0] size_mask;
  logic [AXI_ADDR_W-1:0] wrap_mask;
  logic [AXI_ADDR_W-1:0] addr_incr;
  logic [AXI_ADDR_W-1:0] addr_next;

  assign beat_fire = dec_beat_valid && dec_beat_ready;
  assign cmd_ready = !burst_busy_q || (beat_fire && dec_beat_last);
  assign burst_load = cmd_valid && cmd_ready;

  // Malformed bursts still run all their beats, each answered with SLVERR
  assign cmd_size_mask = 3'((4'd1 << cmd.size[1:0]) - 4'd1);
  always_comb begin
    cmd_bad = 1'b0;
    if (cmd.burst == 2'b11 || cmd.size > 3'd3) cmd_bad = 1'b1;
    if (cmd.burst == BurstWrap) begin
      if (!(cmd.len inside {8'd1, 8'd3, 8'd7, 8'd15})) cmd_bad = 1'b1;
      if ((cmd.addr[2:0] & cmd_size_mask) != 3'd0) cmd_bad = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_busy_q <= 1'b0;
    end else if (burst_load) begin
      burst_busy_q <= 1'b1;
    end else if (beat_fire && dec_beat_last) begin
      burst_busy_q <= 1'b0;
    end
  end

  // Next beat address
  assign size_bytes = AXI_ADDR_W'(4'd1 << burst_size_q);
  assign size_mask  = size_bytes - AXI_ADDR_W'(1);
  assign wrap_mask  = AXI_ADDR_W'(burst_wrap_mask_q);
  assign addr_incr  = (burst_addr_q & ~size_mask) + size_bytes;

  always_comb begin
    case (burst_type_q)
      BurstFixed: addr_next = burst_addr_q;
      BurstWrap:  addr_next = (burst_addr_q & ~wrap_mask) | (addr_incr & wrap_mask);
      default:    addr_next = addr_incr;
    endcase
  end

  always_ff @(posedge clk) begin
    if (burst_load) begin
      burst_id_q        <= cmd.id;
      burst_addr_q      <= cmd.addr;
      burst_left_q      <= cmd.len;
      burst_size_q      <= cmd.size[1:0];
      burst_type_q      <= cmd.burst;
      burst_wrap_mask_q <= 7'({cmd.len[3:0], 3'b111} >> (2'd3 - cmd.size[1:0]));
      burst_bad_q       <= cmd_bad;
    end else if (beat_fire) begin
      burst_addr_q <= addr_next;
      burst_left_q <= burst_left_q - 8'd1;
    end
  end

  // ==========================================================================
  // Beat decode
  // ==========================================================================
  logic                in_axon;
  logic                in_nstate;
  logic                in_ring;
  logic                in_syn;

  logic [NEURON_W-1:0] nstate_neuron;
  logic [ LOCAL_W-1:0] nstate_local;
  logic [  SLOT_W-1:0] ring_slot;
  logic [         2:0] lane_low;
  logic [         2:0] lane_high;

  assign in_axon       = (burst_addr_q & ~(AxonSize - 1'b1)) == AxonBase;
  assign in_nstate     = (burst_addr_q & ~(NstateSize - 1'b1)) == NstateBase;
  assign in_ring       = (burst_addr_q & ~(RingSize - 1'b1)) == RingBase;
  assign in_syn        = (burst_addr_q & ~(SynSize - 1'b1)) == SynBase;

  // A 64-bit beat holds one neuron state, or ring neurons 4k to 4k+3, which
  // sit at one word in every bank
  assign nstate_neuron = burst_addr_q[3+:NEURON_W];
  assign nstate_local  = nstate_neuron[NEURON_W-1:BANK_W];
  assign ring_slot     = burst_addr_q[RingSlotLsb+:SLOT_W];

  always_comb begin
    dec_beat_table = TABLE_AXON;
    dec_beat_word  = '0;
    if (in_axon) begin
      dec_beat_table = TABLE_AXON;
      dec_beat_word  = WORD_W'(burst_addr_q[3+:AXON_W-1]);
    end else if (in_nstate) begin
      dec_beat_table = TABLE_NEURON;
      dec_beat_word  = WORD_W'(nstate_local[LOCAL_W-1:1]);
    end else if (in_ring) begin
      dec_beat_table = TABLE_RING;
      dec_beat_word  = WORD_W'({ring_slot, burst_addr_q[BANK_W+3+:RING_WORD_W]});
    end else if (in_syn) begin
      dec_beat_table = TABLE_SYN;
      dec_beat_word  = WORD_W'(burst_addr_q[4+:SYN_ROW_W]);
    end
  end

  // Byte lanes of a narrow or unaligned beat
  assign lane_low  = burst_addr_q[2:0];
  assign lane_high = (burst_addr_q[2:0] & ~size_mask[2:0]) + size_mask[2:0];

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      dec_beat_bytes[i] = (3'(i) >= lane_low) && (3'(i) <= lane_high);
    end
  end

  assign dec_beat_valid  = burst_busy_q;
  assign dec_beat_id     = burst_id_q;
  assign dec_beat_last   = burst_left_q == 8'd0;
  assign dec_beat_slverr = burst_bad_q;
  assign dec_beat_decerr = !(in_axon || in_nstate || in_ring || in_syn);
  assign dec_beat_lane   = in_nstate ? nstate_neuron[BANK_W-1:0] : '0;
  assign dec_beat_half   = in_syn ? burst_addr_q[3] : in_nstate && nstate_local[0];
  assign dec_beat_quad   = burst_addr_q[4:3];

endmodule
