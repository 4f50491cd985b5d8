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

  // Phase and frequency errors are limited to this width before the loop
  localparam int LOOP_ERROR_W = 13;

  localparam int TIMING_METRIC_W    = 20;
  localparam int CARRIER_METRIC_W   = 16;
  localparam int AMPLITUDE_METRIC_W = 12;

  typedef struct packed {
    logic [CARRIER_W-1:0]               phase;
    logic signed [CARRIER_W-1:0]        frequency;
    agc_sample_t                        previous;
    logic signed [TIMING_METRIC_W-1:0]  timing_metric;
    logic [CARRIER_METRIC_W-1:0]        carrier_metric;
    logic [AMPLITUDE_METRIC_W-1:0]      amplitude_metric;
    logic                               timing_lock;
    logic                               carrier_lock;
  } carrier_state_t;

  // Restart value of the carrier metric, the largest limited phase error
  localparam logic [CARRIER_METRIC_W-1:0] CARRIER_METRIC_RESTART = 16'd4096;

  // ===========================================================================
  // Modulations
  // ===========================================================================

  typedef enum logic [1:0] {
    FORM_AXIS     = 2'd0,
    FORM_DIAGONAL = 2'd1,
    FORM_EIGHT    = 2'd2
  } detector_form_e;

  typedef enum logic [1:0] {
    SOFT_DIRECT  = 2'd0,
    SOFT_PRODUCT = 2'd1,
    SOFT_ROTATED = 2'd2
  } soft_source_e;

  typedef struct packed {
    detector_form_e phase_form;
    detector_form_e frequency_form;
    logic           frequency_rotated;
    soft_source_e   soft_source;
  } carrier_mode_t;

  function automatic carrier_mode_t carrier_mode(input mod_e mod);
    carrier_mode_t mode;
    mode = '{phase_form: FORM_DIAGONAL, frequency_form: FORM_DIAGONAL,
             frequency_rotated: 1'b1, soft_source: SOFT_DIRECT};
    case (mod)
      MOD_BPSK: begin
        mode.phase_form        = FORM_AXIS;
        mode.frequency_form    = FORM_AXIS;
        mode.frequency_rotated = 1'b0;
      end
      MOD_8PSK: begin
        mode.phase_form        = FORM_EIGHT;
        mode.frequency_form    = FORM_EIGHT;
        mode.frequency_rotated = 1'b0;
      end
      MOD_PI4QPSK: begin
        mode.phase_form        = FORM_EIGHT;
        mode.frequency_rotated = 1'b0;
        mode.soft_source       = SOFT_PRODUCT;
      end
      MOD_DQPSK: begin
        mode.soft_source = SOFT_ROTATED;
      end
      default: begin
      end
    endcase
    return mode;
  endfunction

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
