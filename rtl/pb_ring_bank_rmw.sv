// ============================================================================
// pb_ring_bank_rmw.sv : ring bank read-modify-write pipeline with forwarding
// ============================================================================

module pb_ring_bank_rmw
  import pb_pkg::*;
#(
    localparam int unsigned LANE_W = $clog2(RING_LANES)
) (
    input logic clk,
    input logic rst_n,

    // Accumulate lane issue
    input logic                           issue_rmw_valid_s0,
    input logic                           issue_rmw_write_s0,
    input logic        [RING_MACRO_W-1:0] issue_rmw_macro_s0,
    input logic        [ RING_WORD_W-1:0] issue_rmw_word_s0,
    input logic        [      LANE_W-1:0] issue_rmw_lane_s0,
    input logic                           issue_rmw_epoch_s0,
    input logic        [    RETIRE_W-1:0] issue_rmw_count_s0,
    input logic signed [    WEIGHT_W-1:0] issue_rmw_weight_s0[RING_LANES],

    // Clear issue
    input logic                   issue_rmw_clear_s0,
    input logic [     SLOT_W-1:0] issue_rmw_clear_slot_s0,
    input logic [RING_WORD_W-1:0] issue_rmw_clear_word_s0,

    // Macro reads
    output logic                    rmw_ram_acc_re_s1,
    output logic [RING_MACRO_W-1:0] rmw_ram_acc_macro_s1,
    output logic [ RING_WORD_W-1:0] rmw_ram_acc_raddr_s1,
    output logic                    rmw_ram_slot_re_s1,
    output logic                    rmw_ram_stage_re_s1,
    output logic [      SLOT_W-1:0] rmw_ram_clear_slot_s1,
    output logic [ RING_WORD_W-1:0] rmw_ram_clear_raddr_s1,
    input  logic [ RING_DATA_W-1:0] ram_rmw_rdata         [RING_MACROS],

    // Macro writes
    output logic                    rmw_ram_acc_we_s4,
    output logic [RING_MACRO_W-1:0] rmw_ram_acc_macro_s4,
    output logic [ RING_WORD_W-1:0] rmw_ram_acc_waddr_s4,
    output logic [ RING_DATA_W-1:0] rmw_ram_acc_wdata_s4,
    output logic                    rmw_ram_clear_we_s4,
    output logic [      SLOT_W-1:0] rmw_ram_clear_slot_s4,
    output logic [ RING_WORD_W-1:0] rmw_ram_clear_waddr_s4,
    output logic [ RING_DATA_W-1:0] rmw_ram_clear_wdata_s4,

    // Unit outputs
    output logic [   RETIRE_W-1:0] bank_seq_retire       [2],
    output logic                   bank_lane_charge_valid,
    output logic [RING_DATA_W-1:0] bank_lane_charge,
    output logic                   ring_tport_rvalid,
    output logic [RING_DATA_W-1:0] ring_tport_rdata
);

  // ==========================================================================
  // Constants and helpers
  // ==========================================================================
  localparam int unsigned PairSumW = WEIGHT_W + 1;
  localparam int unsigned SumW = WEIGHT_W + LANE_W;
  localparam int unsigned BoundW = CHARGE_W + 2;

  localparam logic signed [CHARGE_W-1:0] ChargeMax = {1'b0, {(CHARGE_W - 1) {1'b1}}};
  localparam logic signed [CHARGE_W-1:0] ChargeMin = {1'b1, {(CHARGE_W - 1) {1'b0}}};
  localparam logic signed [WEIGHT_W-1:0] WeightZero = '0;

  function automatic logic signed [CHARGE_W-1:0] clamp_charge(
      input logic signed [BoundW-1:0] value, input logic signed [CHARGE_W-1:0] low,
      input logic signed [CHARGE_W-1:0] high);
    if (value < BoundW'(low)) return low;
    if (value > BoundW'(high)) return high;
    return value[CHARGE_W-1:0];
  endfunction

  function automatic logic same_word(
      input logic [RING_MACRO_W-1:0] macro_a, input logic [RING_WORD_W-1:0] word_a,
      input logic [RING_MACRO_W-1:0] macro_b, input logic [RING_WORD_W-1:0] word_b);
    return (macro_a == macro_b) && (word_a == word_b);
  endfunction

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // Accumulate lane: ring reads ride in it with write low
  logic acc_valid_s1, acc_valid_s2, acc_valid_s3, acc_valid_s4;
  logic acc_write_s1, acc_write_s2, acc_write_s3, acc_write_s4;
  logic [RING_MACRO_W-1:0] acc_macro_s1, acc_macro_s2, acc_macro_s3, acc_macro_s4;
  logic [RING_WORD_W-1:0] acc_word_s1, acc_word_s2, acc_word_s3, acc_word_s4;
  logic [LANE_W-1:0] acc_lane_s1, acc_lane_s2, acc_lane_s3;
  logic acc_epoch_s1, acc_epoch_s2, acc_epoch_s3, acc_epoch_s4;
  logic [RETIRE_W-1:0] acc_count_s1, acc_count_s2, acc_count_s3, acc_count_s4;
  logic signed [WEIGHT_W-1:0] acc_weight_s1[RING_LANES];
  logic [RING_DATA_W-1:0] acc_result_s4;

  // Last written words, kept one cycle for the reader they collided with
  logic [RING_DATA_W-1:0] acc_result_s5;
  logic [RING_DATA_W-1:0] clear_moved_s5;

  // Clear lane
  logic clear_valid_s1, clear_valid_s2, clear_valid_s3, clear_valid_s4;
  logic [SLOT_W-1:0] clear_slot_s1, clear_slot_s2, clear_slot_s3, clear_slot_s4;
  logic [RING_WORD_W-1:0] clear_word_s1, clear_word_s2, clear_word_s3, clear_word_s4;
  logic [RING_DATA_W-1:0] clear_moved_s4;

  // Writers that can forward
  logic acc_source_s2, acc_source_s3, acc_source_s4;

  assign acc_source_s2 = acc_valid_s2 && acc_write_s2;
  assign acc_source_s3 = acc_valid_s3 && acc_write_s3;
  assign acc_source_s4 = acc_valid_s4 && acc_write_s4;

  // ==========================================================================
  // S1 : macro read
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1   <= 1'b0;
      clear_valid_s1 <= 1'b0;
    end else begin
      acc_valid_s1   <= issue_rmw_valid_s0;
      clear_valid_s1 <= issue_rmw_clear_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_rmw_valid_s0) begin
      acc_write_s1  <= issue_rmw_write_s0;
      acc_macro_s1  <= issue_rmw_macro_s0;
      acc_word_s1   <= issue_rmw_word_s0;
      acc_lane_s1   <= issue_rmw_lane_s0;
      acc_epoch_s1  <= issue_rmw_epoch_s0;
      acc_count_s1  <= issue_rmw_count_s0;
      acc_weight_s1 <= issue_rmw_weight_s0;
    end
    if (issue_rmw_clear_s0) begin
      clear_slot_s1 <= issue_rmw_clear_slot_s0;
      clear_word_s1 <= issue_rmw_clear_word_s0;
    end
  end

  // Older writers of the reader's word, one, two and three issues ahead
  logic acc_hit1_s1, acc_hit2_s1, acc_hit3_s1;
  logic clear_hit1_s1, clear_hit2_s1, clear_hit3_s1;
  logic stage_hit1_s1, stage_hit2_s1, stage_hit3_s1;

  assign acc_hit1_s1 = acc_source_s2 && same_word(
      acc_macro_s2, acc_word_s2, acc_macro_s1, acc_word_s1
  );
  assign acc_hit2_s1 = acc_source_s3 && same_word(
      acc_macro_s3, acc_word_s3, acc_macro_s1, acc_word_s1
  );
  assign acc_hit3_s1 = acc_source_s4 && same_word(
      acc_macro_s4, acc_word_s4, acc_macro_s1, acc_word_s1
  );

  // A Clear forwards only as the writer of its slot word
  assign clear_hit1_s1 = clear_valid_s2 && same_word(
      RING_MACRO_W'(clear_slot_s2), clear_word_s2, acc_macro_s1, acc_word_s1
  );
  assign clear_hit2_s1 = clear_valid_s3 && same_word(
      RING_MACRO_W'(clear_slot_s3), clear_word_s3, acc_macro_s1, acc_word_s1
  );
  assign clear_hit3_s1 = clear_valid_s4 && same_word(
      RING_MACRO_W'(clear_slot_s4), clear_word_s4, acc_macro_s1, acc_word_s1
  );

  // A Clear reads the stage word behind accumulates to the stage
  assign stage_hit1_s1 = acc_source_s2 && same_word(
      acc_macro_s2, acc_word_s2, RING_STAGE_MACRO, clear_word_s1
  );
  assign stage_hit2_s1 = acc_source_s3 && same_word(
      acc_macro_s3, acc_word_s3, RING_STAGE_MACRO, clear_word_s1
  );
  assign stage_hit3_s1 = acc_source_s4 && same_word(
      acc_macro_s4, acc_word_s4, RING_STAGE_MACRO, clear_word_s1
  );

  // The writer three ahead writes in this cycle, and the macro leaves a read
  // of that word undefined. The read is dropped and its copy is used in S2.
  assign rmw_ram_acc_re_s1 = acc_valid_s1 && !acc_hit3_s1 && !clear_hit3_s1;
  assign rmw_ram_acc_macro_s1 = acc_macro_s1;
  assign rmw_ram_acc_raddr_s1 = acc_word_s1;
  assign rmw_ram_slot_re_s1 = clear_valid_s1;
  assign rmw_ram_stage_re_s1 = clear_valid_s1 && !stage_hit3_s1;
  assign rmw_ram_clear_slot_s1 = clear_slot_s1;
  assign rmw_ram_clear_raddr_s1 = clear_word_s1;

  // Pair triples of members 0 and 1 and of members 2 and 3
  logic signed [PairSumW-1:0] pair_sum_s1 [2];
  logic signed [CHARGE_W-1:0] pair_low_s1 [2];
  logic signed [CHARGE_W-1:0] pair_high_s1[2];

  for (genvar p = 0; p < 2; p++) begin : g_pair
    logic signed [WEIGHT_W-1:0] first;
    logic signed [WEIGHT_W-1:0] second;

    assign first = acc_weight_s1[2*p];
    assign second = acc_weight_s1[2*p+1];
    assign pair_sum_s1[p] = PairSumW'(first) + PairSumW'(second);
    assign pair_low_s1[p] = ChargeMin + CHARGE_W'((second > WeightZero) ? second : WeightZero);
    assign pair_high_s1[p] = ChargeMax + CHARGE_W'((second < WeightZero) ? second : WeightZero);
  end

  // ==========================================================================
  // S2 : read data and forwarding
  // ==========================================================================
  logic acc_loop_s2, clear_hit1_s2, acc_hit2_s2, clear_hit2_s2, acc_hit3_s2, clear_hit3_s2;
  logic stage_loop_s2, stage_hit2_s2, stage_hit3_s2;
  logic [RING_MACROS-1:0] acc_select_s2;
  logic [NUM_SLOTS-1:0] slot_select_s2;
  logic signed [PairSumW-1:0] pair_sum_s2[2];
  logic signed [CHARGE_W-1:0] pair_low_s2[2];
  logic signed [CHARGE_W-1:0] pair_high_s2[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s2   <= 1'b0;
      clear_valid_s2 <= 1'b0;
    end else begin
      acc_valid_s2   <= acc_valid_s1;
      clear_valid_s2 <= clear_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s1) begin
      acc_write_s2  <= acc_write_s1;
      acc_macro_s2  <= acc_macro_s1;
      acc_select_s2 <= RING_MACROS'(1) << acc_macro_s1;
      acc_word_s2   <= acc_word_s1;
      acc_lane_s2   <= acc_lane_s1;
      acc_epoch_s2  <= acc_epoch_s1;
      acc_count_s2  <= acc_count_s1;
      acc_loop_s2   <= acc_hit1_s1;
      clear_hit1_s2 <= clear_hit1_s1;
      acc_hit2_s2   <= acc_hit2_s1;
      clear_hit2_s2 <= clear_hit2_s1;
      acc_hit3_s2   <= acc_hit3_s1;
      clear_hit3_s2 <= clear_hit3_s1;
      pair_sum_s2   <= pair_sum_s1;
      pair_low_s2   <= pair_low_s1;
      pair_high_s2  <= pair_high_s1;
    end
    if (clear_valid_s1) begin
      clear_slot_s2  <= clear_slot_s1;
      clear_word_s2  <= clear_word_s1;
      slot_select_s2 <= NUM_SLOTS'(1) << clear_slot_s1;
      stage_loop_s2  <= stage_hit1_s1;
      stage_hit2_s2  <= stage_hit2_s1;
      stage_hit3_s2  <= stage_hit3_s1;
    end
  end

  // Read data through one-hot selects decoded in S1
  logic [RING_DATA_W-1:0] acc_rdata_s2;
  logic [RING_DATA_W-1:0] slot_rdata_s2;

  always_comb begin
    acc_rdata_s2 = '0;
    for (int m = 0; m < RING_MACROS; m++) begin
      if (acc_select_s2[m]) acc_rdata_s2 = acc_rdata_s2 | ram_rmw_rdata[m];
    end
  end

  always_comb begin
    slot_rdata_s2 = '0;
    for (int m = 0; m < NUM_SLOTS; m++) begin
      if (slot_select_s2[m]) slot_rdata_s2 = slot_rdata_s2 | ram_rmw_rdata[m];
    end
  end

  // Operand, newest older writer first. The writer one ahead is taken in S3.
  logic [RING_DATA_W-1:0] clear_moved_s3;
  logic [RING_DATA_W-1:0] acc_operand_s2;
  logic [RING_DATA_W-1:0] stage_operand_s2;

  always_comb begin
    if (clear_hit1_s2) acc_operand_s2 = clear_moved_s3;
    else if (acc_hit2_s2) acc_operand_s2 = acc_result_s4;
    else if (clear_hit2_s2) acc_operand_s2 = clear_moved_s4;
    else if (acc_hit3_s2) acc_operand_s2 = acc_result_s5;
    else if (clear_hit3_s2) acc_operand_s2 = clear_moved_s5;
    else acc_operand_s2 = acc_rdata_s2;
  end

  always_comb begin
    if (stage_hit2_s2) stage_operand_s2 = acc_result_s4;
    else if (stage_hit3_s2) stage_operand_s2 = acc_result_s5;
    else stage_operand_s2 = ram_rmw_rdata[RING_STAGE_MACRO];
  end

  // Group triple, with its bounds moved by the sum so that S3 compares the
  // operand before the add instead of after it
  logic signed [    SumW-1:0] sum_s2;
  logic signed [  BoundW-1:0] low_moved_s2;
  logic signed [  BoundW-1:0] high_moved_s2;
  logic signed [CHARGE_W-1:0] low_s2;
  logic signed [CHARGE_W-1:0] high_s2;
  logic signed [  BoundW-1:0] low_bound_s2;
  logic signed [  BoundW-1:0] high_bound_s2;

  assign sum_s2        = SumW'(pair_sum_s2[0]) + SumW'(pair_sum_s2[1]);
  assign low_moved_s2  = BoundW'(pair_low_s2[0]) + BoundW'(pair_sum_s2[1]);
  assign high_moved_s2 = BoundW'(pair_high_s2[0]) + BoundW'(pair_sum_s2[1]);
  assign low_s2        = clamp_charge(low_moved_s2, pair_low_s2[1], pair_high_s2[1]);
  assign high_s2       = clamp_charge(high_moved_s2, pair_low_s2[1], pair_high_s2[1]);
  assign low_bound_s2  = BoundW'(low_s2) - BoundW'(sum_s2);
  assign high_bound_s2 = BoundW'(high_s2) - BoundW'(sum_s2);

  // ==========================================================================
  // S3 : modify
  // ==========================================================================
  logic                          acc_loop_s3;
  logic        [RING_DATA_W-1:0] acc_operand_s3;
  logic signed [       SumW-1:0] sum_s3;
  logic signed [   CHARGE_W-1:0] low_s3;
  logic signed [   CHARGE_W-1:0] high_s3;
  logic signed [     BoundW-1:0] low_bound_s3;
  logic signed [     BoundW-1:0] high_bound_s3;
  logic                          stage_loop_s3;
  logic        [RING_DATA_W-1:0] stage_operand_s3;
  logic        [RING_DATA_W-1:0] lane_charge_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s3   <= 1'b0;
      clear_valid_s3 <= 1'b0;
    end else begin
      acc_valid_s3   <= acc_valid_s2;
      clear_valid_s3 <= clear_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s2) begin
      acc_write_s3   <= acc_write_s2;
      acc_macro_s3   <= acc_macro_s2;
      acc_word_s3    <= acc_word_s2;
      acc_lane_s3    <= acc_lane_s2;
      acc_epoch_s3   <= acc_epoch_s2;
      acc_count_s3   <= acc_count_s2;
      acc_loop_s3    <= acc_loop_s2;
      acc_operand_s3 <= acc_operand_s2;
      sum_s3         <= sum_s2;
      low_s3         <= low_s2;
      high_s3        <= high_s2;
      low_bound_s3   <= low_bound_s2;
      high_bound_s3  <= high_bound_s2;
    end
    if (clear_valid_s2) begin
      clear_slot_s3    <= clear_slot_s2;
      clear_word_s3    <= clear_word_s2;
      stage_loop_s3    <= stage_loop_s2;
      stage_operand_s3 <= stage_operand_s2;
      lane_charge_s3   <= slot_rdata_s2;
    end
  end

  // Add and clamp, closing the loop from the S4 result
  logic        [RING_DATA_W-1:0] acc_base_s3;
  logic signed [   CHARGE_W-1:0] acc_charge_s3;
  logic signed [   CHARGE_W-1:0] acc_total_s3;
  logic signed [   CHARGE_W-1:0] acc_new_s3;
  logic        [RING_DATA_W-1:0] acc_result_s3;

  assign acc_base_s3   = acc_loop_s3 ? acc_result_s4 : acc_operand_s3;
  assign acc_charge_s3 = acc_base_s3[acc_lane_s3*CHARGE_W+:CHARGE_W];
  assign acc_total_s3  = acc_charge_s3 + CHARGE_W'(sum_s3);

  always_comb begin
    if (BoundW'(acc_charge_s3) < low_bound_s3) acc_new_s3 = low_s3;
    else if (BoundW'(acc_charge_s3) > high_bound_s3) acc_new_s3 = high_s3;
    else acc_new_s3 = acc_total_s3;
  end

  always_comb begin
    acc_result_s3 = acc_base_s3;
    acc_result_s3[acc_lane_s3*CHARGE_W+:CHARGE_W] = acc_new_s3;
  end

  assign clear_moved_s3 = stage_loop_s3 ? acc_result_s4 : stage_operand_s3;

  // ==========================================================================
  // S4 : macro write
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s4   <= 1'b0;
      clear_valid_s4 <= 1'b0;
    end else begin
      acc_valid_s4   <= acc_valid_s3;
      clear_valid_s4 <= clear_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_valid_s3) begin
      acc_write_s4  <= acc_write_s3;
      acc_macro_s4  <= acc_macro_s3;
      acc_word_s4   <= acc_word_s3;
      acc_epoch_s4  <= acc_epoch_s3;
      acc_count_s4  <= acc_count_s3;
      acc_result_s4 <= acc_result_s3;
    end
    if (clear_valid_s3) begin
      clear_slot_s4  <= clear_slot_s3;
      clear_word_s4  <= clear_word_s3;
      clear_moved_s4 <= clear_moved_s3;
    end
  end

  assign rmw_ram_acc_we_s4      = acc_source_s4;
  assign rmw_ram_acc_macro_s4   = acc_macro_s4;
  assign rmw_ram_acc_waddr_s4   = acc_word_s4;
  assign rmw_ram_acc_wdata_s4   = acc_result_s4;
  assign rmw_ram_clear_we_s4    = clear_valid_s4;
  assign rmw_ram_clear_slot_s4  = clear_slot_s4;
  assign rmw_ram_clear_waddr_s4 = clear_word_s4;
  assign rmw_ram_clear_wdata_s4 = clear_moved_s4;

  for (genvar e = 0; e < 2; e++) begin : g_retire
    assign bank_seq_retire[e] = (acc_source_s4 && (acc_epoch_s4 == 1'(e))) ? acc_count_s4 : '0;
  end

  assign ring_tport_rvalid      = acc_valid_s4 && !acc_write_s4;
  assign ring_tport_rdata       = acc_result_s4;

  assign bank_lane_charge_valid = clear_valid_s3;
  assign bank_lane_charge       = lane_charge_s3;

  // ==========================================================================
  // S5 : written copy
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (acc_source_s4) acc_result_s5 <= acc_result_s4;
    if (clear_valid_s4) clear_moved_s5 <= clear_moved_s4;
  end

endmodule
