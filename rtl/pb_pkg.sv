// ============================================================================
// pb_pkg.sv : shared widths, formats and parameters
// ============================================================================

package pb_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  // PB_SMALL shrinks the tables and the bank count for the formal proofs.
`ifdef PB_SMALL
  localparam int unsigned NUM_NEURONS = 32;
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned NUM_AXONS = 16;
  localparam int unsigned NUM_SYNAPSES = 256;
`else
  localparam int unsigned NUM_NEURONS = 2048;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned NUM_AXONS = 4096;
  localparam int unsigned NUM_SYNAPSES = 65536;
`endif
  localparam int unsigned NEURON_W = $clog2(NUM_NEURONS);
  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned BANK_NEURONS = NUM_NEURONS / NUM_BANKS;
  localparam int unsigned LOCAL_W = NEURON_W - BANK_W;
  localparam int unsigned NUM_SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned AXON_W = $clog2(NUM_AXONS);
  localparam int unsigned SYN_IDX_W = $clog2(NUM_SYNAPSES);
  localparam int unsigned SYN_PER_ROW = 4;
  localparam int unsigned SYN_ROWS = NUM_SYNAPSES / SYN_PER_ROW;
  localparam int unsigned SYN_ROW_W = $clog2(SYN_ROWS);
  localparam int unsigned NUM_PROFILES = 16;
  localparam int unsigned PROFILE_IDX_W = $clog2(NUM_PROFILES);

  // ==========================================================================
  // Field widths
  // ==========================================================================
  localparam int unsigned STEP_W = 16;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned DELAY_W = 4;
  localparam int unsigned CHARGE_W = 16;
  localparam int unsigned MEMBRANE_W = 24;
  localparam int unsigned REFRAC_W = 8;
  localparam int unsigned DECAY_W = 12;
  localparam int unsigned THRESHOLD_W = 24;
  localparam int unsigned LIST_LEN_W = 12;
  localparam int unsigned STREAM_W = 32;
  localparam int unsigned EVT_AXON_W = 12;
  localparam int unsigned SPK_NEURON_W = 11;

  // Contributions not yet retired, per epoch
  localparam int unsigned INFLIGHT_W = 18;

  // ==========================================================================
  // Ring bank geometry
  // ==========================================================================
  localparam int unsigned RING_LANES = 4;
  localparam int unsigned RING_WORDS = BANK_NEURONS / RING_LANES;
  localparam int unsigned RING_WORD_W = $clog2(RING_WORDS);
  localparam int unsigned RING_DATA_W = RING_LANES * CHARGE_W;

  // Macro select inside a bank: slots 0..15, then the wrap stage
  localparam int unsigned RING_MACROS = NUM_SLOTS + 1;
  localparam int unsigned RING_MACRO_W = $clog2(RING_MACROS);
  localparam logic [RING_MACRO_W-1:0] RING_STAGE_MACRO = RING_MACRO_W'(NUM_SLOTS);

  // ==========================================================================
  // Neuron state macro geometry
  // ==========================================================================
  localparam int unsigned NSTATE_PER_WORD = 2;
  localparam int unsigned NSTATE_WORDS = BANK_NEURONS / NSTATE_PER_WORD;
  localparam int unsigned NSTATE_WORD_AW = $clog2(NSTATE_WORDS);
  localparam int unsigned NSTATE_SLOT_W = 64;
  localparam int unsigned NSTATE_DATA_W = NSTATE_PER_WORD * NSTATE_SLOT_W;

  // ==========================================================================
  // Stream beats
  // ==========================================================================
  typedef struct packed {
    logic [STEP_W-1:0]     tag;
    logic [3:0]            reserved;
    logic [EVT_AXON_W-1:0] axon;
  } pb_evt_beat_t;

  typedef struct packed {
    logic [STEP_W-1:0]       step;
    logic [4:0]              reserved;
    logic [SPK_NEURON_W-1:0] neuron;
  } pb_spk_beat_t;

  // ==========================================================================
  // Table formats
  // ==========================================================================
  typedef struct packed {
    logic                       eol;
    logic signed [WEIGHT_W-1:0] weight;
    logic [DELAY_W-1:0]         delay_m1;
    logic [NEURON_W-1:0]        neuron;
  } pb_syn_entry_t;

  typedef struct packed {
    logic [LIST_LEN_W-1:0] length;
    logic [SYN_IDX_W-1:0]  base;
  } pb_axon_entry_t;

  typedef struct packed {
    logic [PROFILE_IDX_W-1:0]     profile;
    logic [REFRAC_W-1:0]          refrac;
    logic signed [MEMBRANE_W-1:0] membrane;
  } pb_neuron_state_t;

  typedef enum logic {
    RESET_TO_ZERO  = 1'b0,
    RESET_SUBTRACT = 1'b1
  } pb_reset_mode_e;

  typedef struct packed {
    logic [REFRAC_W-1:0]           refrac_period;
    pb_reset_mode_e                reset_mode;
    logic signed [THRESHOLD_W-1:0] threshold;
    logic [DECAY_W-1:0]            decay;
  } pb_profile_t;

  localparam int unsigned SYN_ENTRY_W = $bits(pb_syn_entry_t);
  localparam int unsigned SYN_ROW_BITS = SYN_PER_ROW * SYN_ENTRY_W;
  localparam int unsigned AXON_ENTRY_W = $bits(pb_axon_entry_t);
  localparam int unsigned NEURON_STATE_W = $bits(pb_neuron_state_t);
  localparam int unsigned PROFILE_W = $bits(pb_profile_t);

  // ==========================================================================
  // Internal transfers
  // ==========================================================================

  // List descriptor, ingress to synapse fetch
  typedef struct packed {
    logic [SYN_IDX_W-1:0]  base;
    logic [LIST_LEN_W-1:0] length;
    logic [SLOT_W-1:0]     tag;
    logic                  epoch;
  } pb_list_desc_t;

  // One contribution, synapse fetch to router to ring bank
  typedef struct packed {
    logic [NEURON_W-1:0]        neuron;
    logic signed [WEIGHT_W-1:0] weight;
    logic [SLOT_W-1:0]          slot;
    logic                       delay16;
    logic                       epoch;
  } pb_contrib_t;

  // Retirements of one bank in one cycle, per epoch
  localparam int unsigned RETIRE_W = $clog2(RING_LANES + 1);

  // ==========================================================================
  // Table port to the table owners
  // ==========================================================================
  typedef enum logic [1:0] {
    TABLE_AXON   = 2'd0,
    TABLE_NEURON = 2'd1,
    TABLE_RING   = 2'd2,
    TABLE_SYN    = 2'd3
  } pb_table_e;

  // ==========================================================================
  // Saturating helpers
  // ==========================================================================
  function automatic logic signed [CHARGE_W-1:0] sat_charge(
      input logic signed [CHARGE_W+1:0] value);
    localparam logic signed [CHARGE_W+1:0] Max = (CHARGE_W + 2)'(2 ** (CHARGE_W - 1) - 1);
    localparam logic signed [CHARGE_W+1:0] Min = -(CHARGE_W + 2)'(2 ** (CHARGE_W - 1));
    if (value > Max) return Max[CHARGE_W-1:0];
    if (value < Min) return Min[CHARGE_W-1:0];
    return value[CHARGE_W-1:0];
  endfunction

  function automatic logic signed [MEMBRANE_W-1:0] sat_membrane(
      input logic signed [MEMBRANE_W+1:0] value);
    localparam logic signed [MEMBRANE_W+1:0] Max = (MEMBRANE_W + 2)'(2 ** (MEMBRANE_W - 1) - 1);
    localparam logic signed [MEMBRANE_W+1:0] Min = -(MEMBRANE_W + 2)'(2 ** (MEMBRANE_W - 1));
    if (value > Max) return Max[MEMBRANE_W-1:0];
    if (value < Min) return Min[MEMBRANE_W-1:0];
    return value[MEMBRANE_W-1:0];
  endfunction

endpackage
