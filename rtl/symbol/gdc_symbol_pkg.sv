// =============================================================================
// gdc_symbol_pkg.sv : symbol engine slot state types
// =============================================================================

package gdc_symbol_pkg;

  import gdc_pkg::*;

  // ===========================================================================
  // Samples and slot numbers
  // ===========================================================================

  // Real part in the low half, as in the context
  typedef struct packed {
    logic signed [AGC_W-1:0] im;
    logic signed [AGC_W-1:0] re;
  } agc_sample_t;

  typedef struct packed {
    logic signed [COND_W-1:0] im;
    logic signed [COND_W-1:0] re;
  } cond_sample_t;

  typedef logic [ENGINE_SLOT_W-1:0] slot_t;

  localparam int WINDOW_TAPS  = 4;
  localparam int BUFFER_W     = $clog2(ENGINE_BUF_DEPTH);
  localparam int DROP_COUNT_W = 16;

  // ===========================================================================
  // Loop state of one channel
  // ===========================================================================

  typedef struct packed {
    logic [ETA_W-1:0]              eta;
    logic                          hold;
    logic                          parity;
    logic [SEQUENCE_W-1:0]         sequence_number;
    logic                          restart_pending;
    logic signed [TIMING_W-1:0]    integral;
    logic signed [TIMING_W-1:0]    control;
    logic                          skip_seen;
    logic                          stuff_seen;
    agc_sample_t [WINDOW_TAPS-1:0] window;
    agc_sample_t                   middle;
    agc_sample_t                   previous;
  } timing_state_t;

  typedef struct packed {
    logic [CARRIER_W-1:0]        phase;
    logic signed [CARRIER_W-1:0] frequency;
  } carrier_state_t;

  // Record fields that travel with an on-time interpolant
  typedef struct packed {
    logic [SEQUENCE_W-1:0] sequence_number;
    logic                  restart;
    logic                  skip;
    logic                  stuff;
  } symbol_meta_t;

  // ===========================================================================
  // Pipeline timing, in clocks after the visit
  // ===========================================================================

  // Scaled sample into the window, interpolant out
  localparam int STAGE_WINDOW      = 6;
  localparam int STAGE_INTERPOLANT = 19;

  // Visits a slot waits after its last step for every loop write to land
  localparam int DRAIN_VISITS = 3;

endpackage
