// ============================================================================
// pb_plast_pkg.sv : plasticity engine widths, formats and rule
// ============================================================================

package pb_plast_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================
  localparam int unsigned NUM_AXONS = 4096;
  localparam int unsigned NUM_NEURONS = 2048;
  localparam int unsigned NUM_PLASTIC = 16384;
  localparam int unsigned NUM_SYNAPSES = 65536;

  localparam int unsigned AXON_W = $clog2(NUM_AXONS);
  localparam int unsigned NEURON_W = $clog2(NUM_NEURONS);
  localparam int unsigned PLASTIC_W = $clog2(NUM_PLASTIC);
  localparam int unsigned PCOUNT_W = PLASTIC_W + 1;
  localparam int unsigned SYN_IDX_W = $clog2(NUM_SYNAPSES);
  localparam int unsigned STEP_W = 16;
  localparam int unsigned STREAM_W = 32;

  // ==========================================================================
  // Field widths of the rule
  // ==========================================================================
  localparam int unsigned TRACE_W = 8;
  localparam int unsigned ELIG_W = 16;
  localparam int unsigned TRACE_DECAY_W = 8;
  localparam int unsigned ELIG_DECAY_W = 12;
  localparam int unsigned AMP_W = 8;
  localparam int unsigned MOD_W = 8;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned DELTA_W = 9;

  // Weight field of a 32-bit synapse slot
  localparam int unsigned WEIGHT_LSB = 15;

  // ==========================================================================
  // Storage geometry
  // ==========================================================================
  // Plastic table: row k in bank k mod 8, word k / 8
  localparam int unsigned PTAB_BANKS = 8;
  localparam int unsigned PTAB_BANK_W = $clog2(PTAB_BANKS);
  localparam int unsigned PTAB_WORDS = NUM_PLASTIC / PTAB_BANKS;
  localparam int unsigned PTAB_WORD_W = $clog2(PTAB_WORDS);

  // Traces: four to a 32-bit word, x on four macros and y on two. Trace i
  // sits in macro i[3:2] (x) or i[2] (y), word i / 16 (x) or i / 8 (y), and
  // byte i[1:0].
  localparam int unsigned TRACE_PER_WORD = 4;
  localparam int unsigned TRACE_WORD_BITS = TRACE_PER_WORD * TRACE_W;
  localparam int unsigned TRACE_WORDS = 256;
  localparam int unsigned TRACE_WORD_W = $clog2(TRACE_WORDS);
  localparam int unsigned X_MACROS = 4;
  localparam int unsigned Y_MACROS = 2;

  // Trace pass groups: 16 axons or 8 neurons per flag read
  localparam int unsigned X_GROUP = X_MACROS * TRACE_PER_WORD;
  localparam int unsigned Y_GROUP = Y_MACROS * TRACE_PER_WORD;

  // ==========================================================================
  // Writer
  // ==========================================================================
  localparam int unsigned UPDATE_DEPTH = 32;
  localparam int unsigned READS_MAX = 16;
  localparam int unsigned WRITES_MAX = 16;

  // ==========================================================================
  // Stream beats, in the neuron engine's formats
  // ==========================================================================
  typedef struct packed {
    logic [STEP_W-1:0] tag;
    logic [3:0]        reserved;
    logic [AXON_W-1:0] axon;
  } pb_plast_pre_beat_t;

  typedef struct packed {
    logic [STEP_W-1:0]   step;
    logic [4:0]          reserved;
    logic [NEURON_W-1:0] neuron;
  } pb_plast_post_beat_t;

  // ==========================================================================
  // Plastic row, 39 bits
  // ==========================================================================
  typedef struct packed {
    logic signed [ELIG_W-1:0] elig;
    logic [NEURON_W-1:0]      neuron;
    logic [AXON_W-1:0]        axon;
  } pb_plast_row_t;

  localparam int unsigned PTAB_ROW_W = $bits(pb_plast_row_t);

  // ==========================================================================
  // Rule and window registers
  // ==========================================================================
  typedef struct packed {
    logic signed [WEIGHT_W-1:0] wmax;
    logic signed [WEIGHT_W-1:0] wmin;
    logic [SHIFT_W-1:0]         lr_shift;
    logic [AMP_W-1:0]           am;
    logic [AMP_W-1:0]           ap;
    logic [ELIG_DECAY_W-1:0]    de;
    logic [TRACE_W-1:0]         yi;
    logic [TRACE_DECAY_W-1:0]   dy;
    logic [TRACE_W-1:0]         xi;
    logic [TRACE_DECAY_W-1:0]   dx;
  } pb_plast_rule_t;

  typedef struct packed {
    logic [31:0]          syn_addr;
    logic [PCOUNT_W-1:0]  count;
    logic [SYN_IDX_W-1:0] base;
  } pb_plast_window_t;

  // ==========================================================================
  // Update, sweep to writer
  // ==========================================================================
  // first marks the first update of a step, whose read waits until every
  // earlier update has had its write response.
  typedef struct packed {
    logic                      first;
    logic [SYN_IDX_W-1:0]      index;
    logic signed [DELTA_W-1:0] delta;
  } pb_plast_update_t;

  localparam int unsigned UPDATE_W = $bits(pb_plast_update_t);

  // ==========================================================================
  // Sequencer phases, as STATUS.PHASE shows them
  // ==========================================================================
  typedef enum logic [2:0] {
    PHASE_IDLE  = 3'd0,
    PHASE_DRAIN = 3'd1,
    PHASE_SWEEP = 3'd2,
    PHASE_TRACE = 3'd3,
    PHASE_DONE  = 3'd4,
    PHASE_CLEAR = 3'd5
  } pb_plast_phase_e;

  // ==========================================================================
  // Error flags, in ERROR bit order
  // ==========================================================================
  typedef enum logic [2:0] {
    ERR_LATE          = 3'd0,
    ERR_OUT_OF_WINDOW = 3'd1,
    ERR_STEP_PROTOCOL = 3'd2,
    ERR_AXI_READ      = 3'd3,
    ERR_AXI_WRITE     = 3'd4,
    ERR_STRAY         = 3'd5,
    ERR_BUS_RESET     = 3'd6,
    ERR_APB           = 3'd7
  } pb_plast_error_e;

  localparam int unsigned NUM_ERRORS = 8;

endpackage
