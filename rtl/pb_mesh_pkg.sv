// ============================================================================
// pb_mesh_pkg.sv : mesh router widths, formats and ports
// ============================================================================

package pb_mesh_pkg;

  // ==========================================================================
  // Mesh geometry
  // ==========================================================================
  localparam int unsigned MESH_MAX_DIM = 8;
  localparam int unsigned COORD_W = $clog2(MESH_MAX_DIM);
  localparam int unsigned MESH_TILES = MESH_MAX_DIM * MESH_MAX_DIM;

  // ==========================================================================
  // Ports
  // ==========================================================================
  // Link ports come first, so a link index is a port index.
  localparam int unsigned NUM_LINKS = 4;
  localparam int unsigned NUM_PORTS = NUM_LINKS + 1;
  localparam int unsigned PORT_W = $clog2(NUM_PORTS);

  typedef enum logic [PORT_W-1:0] {
    PORT_NORTH = 3'd0,
    PORT_EAST  = 3'd1,
    PORT_SOUTH = 3'd2,
    PORT_WEST  = 3'd3,
    PORT_LOCAL = 3'd4
  } pb_mesh_port_e;

  // ==========================================================================
  // Field widths
  // ==========================================================================
  localparam int unsigned STEP_W = 16;
  localparam int unsigned AXON_W = 12;
  localparam int unsigned NEURON_W = 11;
  localparam int unsigned STREAM_W = 32;
  localparam int unsigned NUM_NEURONS = 2048;
  localparam int unsigned NUM_RECORDS = 4096;
  localparam int unsigned RECORD_IDX_W = $clog2(NUM_RECORDS);
  localparam int unsigned RECORD_COUNT_W = 8;

  // ==========================================================================
  // Link
  // ==========================================================================
  // The credit loop is six cycles (grant, output register, input register
  // and split, credit register, sender's credit register, counter update),
  // so eight entries keep a link at one flit a cycle.
  localparam int unsigned LINK_DEPTH = 8;
  localparam int unsigned LINK_DEPTH_W = $clog2(LINK_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(LINK_DEPTH + 1);
  localparam int unsigned LOCAL_DEPTH = 4;
  localparam int unsigned EJECT_DEPTH = 4;

  // ==========================================================================
  // Stream beats
  // ==========================================================================
  typedef struct packed {
    logic [STEP_W-1:0]   step;
    logic [4:0]          reserved;
    logic [NEURON_W-1:0] neuron;
  } pb_mesh_spk_beat_t;

  typedef struct packed {
    logic [STEP_W-1:0] tag;
    logic [3:0]        reserved;
    logic [AXON_W-1:0] axon;
  } pb_mesh_evt_beat_t;

  // ==========================================================================
  // Tables
  // ==========================================================================
  typedef struct packed {
    logic [RECORD_COUNT_W-1:0] count;
    logic [RECORD_IDX_W-1:0]   base;
  } pb_mesh_neuron_entry_t;

  typedef struct packed {
    logic [AXON_W-1:0]     axon;
    logic [MESH_TILES-1:0] mask;
  } pb_mesh_record_t;

  localparam int unsigned NEURON_ENTRY_W = $bits(pb_mesh_neuron_entry_t);
  localparam int unsigned RECORD_W = $bits(pb_mesh_record_t);

  // ==========================================================================
  // Flit
  // ==========================================================================
  typedef enum logic {
    FLIT_EVENT  = 1'b0,
    FLIT_MARKER = 1'b1
  } pb_mesh_kind_e;

  typedef struct packed {
    logic [MESH_TILES-1:0] mask;
    logic [AXON_W-1:0]     axon;
    logic [STEP_W-1:0]     step;
    pb_mesh_kind_e         kind;
  } pb_mesh_flit_t;

  localparam int unsigned FLIT_W = $bits(pb_mesh_flit_t);

  // ==========================================================================
  // Errors
  // ==========================================================================
  typedef enum int unsigned {
    ERR_ROUTE         = 0,
    ERR_MASK_RANGE    = 1,
    ERR_BARRIER_STEP  = 2,
    ERR_STEP_PROTOCOL = 3,
    ERR_SPIKE_STEP    = 4,
    ERR_EMPTY_MASK    = 5,
    ERR_ZERO_COUNT    = 6
  } pb_mesh_error_e;

  localparam int unsigned NUM_ERRORS = 7;

  // ==========================================================================
  // Counters
  // ==========================================================================
  localparam int unsigned COUNTER_W = 32;

endpackage
