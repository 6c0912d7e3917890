// ============================================================================
// pb_spike_egress.sv : spike map, ordered scan, AXI4-Stream master
// ============================================================================

module pb_spike_egress
  import pb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Neuron lanes
    input logic [NUM_BANKS-1:0] lane_egress_valid,
    input logic [NUM_BANKS-1:0] lane_egress_spike,
    input logic [  LOCAL_W-1:0] lane_egress_index,

    // Sequencer and registers
    input  logic              seq_egress_start,
    input  logic [STEP_W-1:0] seq_egress_step,
    output logic              egress_seq_done,
    output logic              egress_regs_spike,

    // Spike stream
    output logic                m_axis_spk_tvalid,
    input  logic                m_axis_spk_tready,
    output logic [STREAM_W-1:0] m_axis_spk_tdata
);

  // ==========================================================================
  // Map geometry
  // ==========================================================================
  localparam int unsigned MapWordW = (NUM_NEURONS < 64) ? NUM_NEURONS : 64;
  localparam int unsigned MapWords = NUM_NEURONS / MapWordW;
  localparam int unsigned MapWordAW = (MapWords > 1) ? $clog2(MapWords) : 1;
  localparam int unsigned MapCountW = $clog2(MapWords + 1);
  localparam int unsigned BitW = $clog2(MapWordW);
  localparam int unsigned GroupsPerWord = MapWordW / NUM_BANKS;
  localparam int unsigned GroupW = $clog2(GroupsPerWord);
  localparam logic [GroupW-1:0] LastGroup = GroupW'(GroupsPerWord - 1);
  localparam logic [MapCountW-1:0] AllWords = MapCountW'(MapWords);

  typedef logic [BitW-1:0][MapWordW-1:0] bit_masks_t;

  // Mask k selects the positions whose bit number has bit k set
  function automatic bit_masks_t make_bit_masks();
    bit_masks_t masks;
    for (int unsigned k = 0; k < BitW; k++) begin
      for (int unsigned i = 0; i < MapWordW; i++) begin
        masks[k][i] = ((i >> k) & 1) != 0;
      end
    end
    return masks;
  endfunction

  localparam bit_masks_t BitMasks = make_bit_masks();

  // ==========================================================================
  // Phase control
  // ==========================================================================
  logic              armed_q;
  logic              egress_done_q;
  logic              scan_finished;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q       <= 1'b0;
      egress_done_q <= 1'b0;
    end else begin
      egress_done_q <= armed_q && scan_finished;
      if (seq_egress_start) begin
        armed_q <= 1'b1;
      end else if (scan_finished) begin
        armed_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (seq_egress_start) begin
      step_q <= seq_egress_step;
    end
  end

  assign egress_seq_done = egress_done_q;

  // ==========================================================================
  // Spike map
  // ==========================================================================
  // No clear is needed: every phase writes every bit before the scan reads it.
  logic [ MapWordW-1:0] map_q             [MapWords];
  logic                 map_write;
  logic [MapWordAW-1:0] write_word;
  logic [   GroupW-1:0] write_group;
  logic [MapCountW-1:0] fill_q;

  // The lanes run in lockstep, so lane 0 stands for all of them
  logic                 unused_lane_valid;
  assign unused_lane_valid = ^lane_egress_valid[NUM_BANKS-1:1];

  assign map_write = lane_egress_valid[0];
  assign write_group = lane_egress_index[GroupW-1:0];

  if (MapWords > 1) begin : g_word_index
    assign write_word = lane_egress_index[LOCAL_W-1:GroupW];
  end else begin : g_one_word
    assign write_word = '0;
  end

  always_ff @(posedge clk) begin
    if (map_write) map_q[write_word][NUM_BANKS*write_group+:NUM_BANKS] <= lane_egress_spike;
  end

  // Words complete so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (seq_egress_start) begin
      fill_q <= '0;
    end else if (map_write && (write_group == LastGroup)) begin
      fill_q <= MapCountW'(write_word) + 1'b1;
    end
  end

  // ==========================================================================
  // Scan
  // ==========================================================================
  logic [ MapCountW-1:0] scan_word_q;
  logic [ MapWordAW-1:0] scan_base_q;
  logic [  MapWordW-1:0] scan_bits_q;
  logic [  MapWordW-1:0] prefix_or    [BitW+1];
  logic [  MapWordW-1:0] lower_set;
  logic [  MapWordW-1:0] lowest_one;
  logic [  MapWordW-1:0] bits_above;
  logic [  MapWordW-1:0] bits_after;
  logic [2*MapWordW-2:0] tree_any;
  logic [2*MapWordW-2:0] tree_many;
  logic                  scan_many;
  logic                  scan_drained;
  logic [      BitW-1:0] lowest_bit;
  logic                  scan_has_bit;
  logic                  scan_load;
  logic                  beat_push;
  logic                  beat_ready;

  assign beat_push = scan_has_bit && beat_ready;

  // Any and more than one set bit, from a binary tree whose leaves are the
  // word bits, so the load decision does not wait for the prefix OR
  assign tree_any[2*MapWordW-2:MapWordW-1] = scan_bits_q;
  assign tree_many[2*MapWordW-2:MapWordW-1] = '0;
  for (genvar n = 0; n < MapWordW - 1; n++) begin : g_tree
    assign tree_any[n] = tree_any[2*n+1] || tree_any[2*n+2];
    assign tree_many[n] = tree_many[2*n+1] || tree_many[2*n+2]
                       || (tree_any[2*n+1] && tree_any[2*n+2]);
  end

  assign scan_has_bit = tree_any[0];
  assign scan_many    = tree_many[0];

  // Prefix OR in log2 levels, so bit i of lower_set is set when any bit
  // below i is. A two's complement x & -x would ripple across the word.
  assign prefix_or[0] = scan_bits_q;
  for (genvar k = 0; k < BitW; k++) begin : g_prefix
    assign prefix_or[k+1] = prefix_or[k] | (prefix_or[k] << (1 << k));
  end

  assign lower_set  = prefix_or[BitW] << 1;
  assign lowest_one = scan_bits_q & ~lower_set;
  assign bits_above = scan_bits_q & lower_set;

  // Lowest set bit encoded
  for (genvar k = 0; k < BitW; k++) begin : g_encode
    assign lowest_bit[k] = |(lowest_one & BitMasks[k]);
  end

  // The next word is loaded in the cycle the last bit leaves, to keep one
  // beat a cycle across word boundaries.
  assign bits_after   = beat_push ? bits_above : scan_bits_q;
  assign scan_drained = beat_ready ? !scan_many : !scan_has_bit;
  assign scan_load    = scan_drained && (scan_word_q < fill_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_word_q <= '0;
      scan_base_q <= '0;
      scan_bits_q <= '0;
    end else if (seq_egress_start) begin
      scan_word_q <= '0;
      scan_bits_q <= '0;
    end else begin
      if (scan_load) begin
        scan_word_q <= scan_word_q + 1'b1;
        scan_base_q <= MapWordAW'(scan_word_q);
        scan_bits_q <= map_q[MapWordAW'(scan_word_q)];
      end else if (beat_push) begin
        scan_bits_q <= bits_after;
      end
    end
  end

  assign scan_finished = (scan_word_q == AllWords) && !scan_has_bit && beat_ready
                      && !m_axis_spk_tvalid;

  // ==========================================================================
  // Output buffer and stream
  // ==========================================================================
  logic         [SPK_NEURON_W-1:0] beat_neuron;
  logic         [SPK_NEURON_W-1:0] out_neuron;
  pb_spk_beat_t                    out_beat;

  assign beat_neuron = SPK_NEURON_W'({scan_base_q, lowest_bit});

  pb_skid #(
      .WIDTH(SPK_NEURON_W)
  ) u_out_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_push),
      .in_ready (beat_ready),
      .in_data  (beat_neuron),
      .out_valid(m_axis_spk_tvalid),
      .out_ready(m_axis_spk_tready),
      .out_data (out_neuron)
  );

  assign out_beat.step     = step_q;
  assign out_beat.reserved = '0;
  assign out_beat.neuron   = out_neuron;
  assign m_axis_spk_tdata  = out_beat;

  // Registered so that the spike counter does not hang off the tready port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) egress_regs_spike <= 1'b0;
    else egress_regs_spike <= m_axis_spk_tvalid && m_axis_spk_tready;
  end

endmodule
