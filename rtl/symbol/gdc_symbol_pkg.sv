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

  // Timing loop nudges per restart
  localparam int TIMING_NUDGE       = 1 << 19;
  localparam int TIMING_NUDGE_LEVEL = -512;
  localparam int TIMING_NUDGES      = 15;
  localparam int NUDGE_COUNT_W      = 4;

  typedef struct packed {
    logic [ETA_W-1:0]              eta;
    logic                          hold;
    logic                          parity;
    logic [SEQUENCE_W-1:0]         sequence_number;
    logic                          restart_pending;
    logic signed [TIMING_W-1:0]    integral;
    logic signed [TIMING_W-1:0]    control;
    logic [NUDGE_COUNT_W-1:0]      nudges;
    logic                          nudge_down;
    logic                          skip_seen;
    logic                          stuff_seen;
    agc_sample_t [WINDOW_TAPS-1:0] window;
    agc_sample_t                   middle;
    agc_sample_t                   previous;
  } timing_state_t;

  localparam int TIMING_METRIC_W = 20;
  localparam int LOCK_METRIC_W   = 16;
  localparam int DWELL_W         = $clog2(LOCK_DWELL);

  localparam int ACQUIRE_W       = 12;
  localparam int REACQUIRE_COUNT = 512;
  localparam int ACQUIRE_HELD    = (1 << ACQUIRE_W) - REACQUIRE_COUNT;

  typedef struct packed {
    logic [CARRIER_W-1:0]               phase;
    logic signed [CARRIER_W-1:0]        frequency;
    agc_sample_t                        previous;
    logic signed [ANGLE_W-1:0]          folded;
    logic signed [TIMING_METRIC_W-1:0]  timing_metric;
    logic signed [LOCK_METRIC_W-1:0]    lock_metric;
    logic [DWELL_W-1:0]                 dwell;
    logic [DWELL_W-1:0]                 timing_dwell;
    logic [ACQUIRE_W-1:0]               acquire;
    logic                               timing_lock;
    logic                               carrier_lock;
  } carrier_state_t;

  // ===========================================================================
  // Angle of the derotated symbol
  // ===========================================================================

  // Vectoring steps carry three guard bits over the symbol, which covers the
  // fold, the diagonal and the CORDIC gain of 1.65
  localparam int CORDIC_W = AGC_W + 3;

  typedef logic [CORDIC_STEPS-1:0][ANGLE_W-1:0] cordic_table_t;

  // Step angles atan(2^-i) in 2^-16 turn
  localparam cordic_table_t CORDIC_ANGLES = {
    16'd5,    16'd10,   16'd20,   16'd41,
    16'd81,   16'd163,  16'd326,  16'd651,
    16'd1297, 16'd2555, 16'd4836, 16'd8192
  };

  localparam logic [ANGLE_W-1:0] HALF_TURN      = 16'h8000;
  localparam logic [ANGLE_W-1:0] EIGHTH_TURN    = 16'h2000;
  localparam int                 QUARTER_TURN   = 1 << (ANGLE_W - 2);

  // ===========================================================================
  // Modulations
  // ===========================================================================

  // Fold order m, for 2^m constellation points
  typedef logic [1:0] fold_order_t;

  localparam fold_order_t ORDER_TWO   = 2'd1;
  localparam fold_order_t ORDER_FOUR  = 2'd2;
  localparam fold_order_t ORDER_EIGHT = 2'd3;

  typedef enum logic [1:0] {
    SOFT_DIRECT  = 2'd0,
    SOFT_PRODUCT = 2'd1,
    SOFT_ROTATED = 2'd2
  } soft_source_e;

  // An alternating mode takes the diagonal offset on even records only
  typedef struct packed {
    fold_order_t  order;
    logic         diagonal;
    logic         alternate;
    soft_source_e soft_source;
  } carrier_mode_t;

  function automatic carrier_mode_t carrier_mode(input mod_e mod);
    carrier_mode_t mode;
    mode = '{order: ORDER_FOUR, diagonal: 1'b1, alternate: 1'b0, soft_source: SOFT_DIRECT};
    case (mod)
      MOD_BPSK: begin
        mode.order    = ORDER_TWO;
        mode.diagonal = 1'b0;
      end
      MOD_8PSK: begin
        mode.order    = ORDER_EIGHT;
        mode.diagonal = 1'b0;
      end
      MOD_PI4QPSK: begin
        mode.alternate   = 1'b1;
        mode.soft_source = SOFT_PRODUCT;
      end
      MOD_DQPSK: begin
        mode.soft_source = SOFT_ROTATED;
      end
      default: begin
      end
    endcase
    return mode;
  endfunction

  // ===========================================================================
  // Carrier loop gears
  // ===========================================================================

  typedef enum logic [1:0] {
    FLL_OFF    = 2'd0,
    FLL_FOLDED = 2'd1,
    FLL_CROSS  = 2'd2
  } fll_detector_e;

  // Offsets to the loop settings. A gear without integral term holds the
  // carrier lock flag.
  typedef struct packed {
    logic signed [3:0] kp_offset;
    logic signed [3:0] ki_offset;
    logic              integral;
    fll_detector_e     detector;
    logic signed [3:0] fll_offset;
  } gear_setting_t;

  // A row of the schedule takes effect at its first record since the
  // restart, with an acquisition gear, a settling gear for the carrier lock
  // dwell and a tracking gear. A row without its own settling gear repeats
  // the acquisition gear there.
  typedef struct packed {
    logic [ACQUIRE_W-1:0] first;
    gear_setting_t        acquisition;
    gear_setting_t        settling;
    gear_setting_t        tracking;
  } gear_row_t;

  localparam int EIGHT_ROWS   = 9;
  localparam int ACQUIRE_WAIT = 128;

  typedef logic [$clog2(EIGHT_ROWS)-1:0] schedule_row_t;

  localparam gear_setting_t FOLDED_WIDE  = '{4'sd0,  4'sd0,  1'b1, FLL_FOLDED, 4'sd0};
  localparam gear_setting_t FOLDED_START = '{4'sd0,  -4'sd2, 1'b1, FLL_FOLDED, -4'sd2};
  localparam gear_setting_t FOLDED_FAST  = '{4'sd0,  -4'sd2, 1'b1, FLL_FOLDED, -4'sd1};
  localparam gear_setting_t FOLDED_SLOW  = '{4'sd0,  -4'sd2, 1'b1, FLL_FOLDED, 4'sd0};
  localparam gear_setting_t CROSS_WIDE   = '{4'sd1,  4'sd0,  1'b0, FLL_CROSS,  4'sd3};
  localparam gear_setting_t CROSS_NARROW = '{4'sd1,  4'sd0,  1'b0, FLL_CROSS,  4'sd6};
  localparam gear_setting_t STEP_ONE     = '{4'sd0,  4'sd1,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t STEP_TWO     = '{4'sd1,  4'sd2,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t STEP_THREE   = '{4'sd2,  4'sd3,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t STEP_FOUR    = '{4'sd3,  4'sd5,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t TRACK_EARLY  = '{4'sd1,  4'sd1,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t TRACK_WIDE   = '{4'sd1,  4'sd2,  1'b1, FLL_OFF,    4'sd0};
  localparam gear_setting_t TRACK_NARROW = '{4'sd3,  4'sd5,  1'b1, FLL_OFF,    4'sd0};

  // FLL offset step of a folded FLL gear once the lock metric is near. 8PSK
  // takes its step only while the timing flag is set.
  localparam logic signed [3:0] NEAR_STEP       = 4'sd3;
  localparam logic signed [3:0] EIGHT_NEAR_STEP = 4'sd2;

  // Single row of the other orders, which settle in their tracking gear
  localparam gear_row_t SINGLE_ROW = '{12'd0, FOLDED_WIDE, TRACK_WIDE, TRACK_WIDE};

  // Schedule of 8PSK
  localparam gear_row_t [EIGHT_ROWS-1:0] EIGHT_SCHEDULE = {
    gear_row_t'{12'd3392, STEP_FOUR,    STEP_FOUR,    TRACK_NARROW},
    gear_row_t'{12'd2816, STEP_THREE,   STEP_THREE,   TRACK_NARROW},
    gear_row_t'{12'd2240, STEP_TWO,     STEP_TWO,     TRACK_NARROW},
    gear_row_t'{12'd1792, STEP_ONE,     STEP_ONE,     TRACK_NARROW},
    gear_row_t'{12'd704,  CROSS_NARROW, CROSS_NARROW, TRACK_WIDE},
    gear_row_t'{12'd320,  CROSS_WIDE,   CROSS_WIDE,   TRACK_WIDE},
    gear_row_t'{12'd192,  FOLDED_SLOW,  TRACK_EARLY,  TRACK_EARLY},
    gear_row_t'{12'd160,  FOLDED_FAST,  TRACK_EARLY,  TRACK_EARLY},
    gear_row_t'{12'd0,    FOLDED_START, TRACK_EARLY,  TRACK_EARLY}
  };

  // Last row whose first record is at most the count
  function automatic schedule_row_t schedule_row(
    input fold_order_t          order,
    input logic [ACQUIRE_W-1:0] count
  );
    schedule_row_t row;
    row = '0;
    if (order == ORDER_EIGHT) begin
      for (int index = 1; index < EIGHT_ROWS; index++) begin
        if (count >= EIGHT_SCHEDULE[index].first) begin
          row = schedule_row_t'(index);
        end
      end
    end
    return row;
  endfunction

  function automatic gear_setting_t carrier_gear(
    input fold_order_t   order,
    input schedule_row_t row,
    input logic          locked,
    input logic          dwelling,
    input logic          near,
    input logic          timing
  );
    schedule_row_t index;
    logic          eight;
    gear_setting_t gear;

    // A row past the schedule, which the count never selects, reads as row 0
    // so that no state of the row register leaves the table
    index = (row < schedule_row_t'(EIGHT_ROWS)) ? row : '0;
    eight = (order == ORDER_EIGHT);
    if (locked) begin
      return eight ? EIGHT_SCHEDULE[index].tracking : SINGLE_ROW.tracking;
    end
    if (dwelling) begin
      return eight ? EIGHT_SCHEDULE[index].settling : SINGLE_ROW.settling;
    end

    // Near step
    gear = eight ? EIGHT_SCHEDULE[index].acquisition : SINGLE_ROW.acquisition;
    if (near && (gear.detector == FLL_FOLDED)) begin
      if (!eight) begin
        gear.fll_offset = gear.fll_offset + NEAR_STEP;
      end else if (timing) begin
        gear.fll_offset = gear.fll_offset + EIGHT_NEAR_STEP;
      end
    end
    return gear;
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
  localparam int DRAIN_VISITS = 4;

endpackage
