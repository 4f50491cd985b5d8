// =============================================================================
// gdc_carrier.sv : derotation, carrier loop and differential decoding
// =============================================================================

module gdc_carrier
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic [7:0]                kp_shift,
  input  logic [7:0]                ki_shift,
  input  logic [7:0]                fll_shift,
  input  logic [15:0]               timing_threshold,
  input  logic [15:0]               carrier_threshold,

  // On-time interpolant
  input  logic                      symbol_valid,
  input  slot_t                     symbol_slot,
  input  agc_sample_t               symbol,
  input  agc_sample_t               symbol_middle,
  input  carrier_mode_t             symbol_mode,
  input  symbol_meta_t              symbol_meta,

  // Timing flag and metric of the interpolant's slot as they stand
  output logic                              timing_flag,
  output logic signed [TIMING_METRIC_W-1:0] timing_metric,

  // Soft symbol, fourteen clocks later
  output logic                      soft_valid,
  output slot_t                     soft_slot,
  output logic signed [SOFT_W-1:0]  soft_i,
  output logic signed [SOFT_W-1:0]  soft_q,
  output symbol_meta_t              soft_meta,
  output logic                      soft_timing_lock,
  output logic                      soft_carrier_lock,

  // Slot state load and store
  input  logic                      load_valid,
  input  slot_t                     load_slot,
  input  carrier_state_t            load_state,
  input  slot_t                     store_slot,
  output carrier_state_t            store_state
);

  // Stages are named by their clock after the visit, the interpolant
  // arriving in clock 19
  localparam int FIRST = 20;
  localparam int LAST  = 49;

  localparam int PRODUCT_W     = AGC_W + SINCOS_W;
  localparam int SUM_W         = PRODUCT_W + 1;
  localparam int CROSS_W       = 2 * AGC_W;
  localparam int CROSS_SUM_W   = CROSS_W + 1;
  localparam int ROTATED_W     = AGC_W + 1;
  localparam int ROTATE_SHIFT  = SINCOS_W - 1;
  localparam int PRODUCT_SHIFT = 13;
  localparam int SHIFT_W       = 9;
  localparam int TERM_SHIFT    = CARRIER_W - ANGLE_W;
  localparam int HALF_W        = CARRIER_W + 1;
  localparam int WRAP_W        = CARRIER_W - 1;
  localparam int TRIANGLE_W    = ANGLE_W + 1;
  localparam int CROSS_SHIFT   = 13;
  localparam int TURN_SHIFT    = 15;
  localparam int WIDE_W        = AGC_W + TERM_SHIFT + 1;
  localparam int TERM_LIMIT    = 24;

  typedef struct packed {
    slot_t         slot;
    symbol_meta_t  meta;
    carrier_mode_t mode;
    schedule_row_t row;
    logic          timing_lock;
    logic          carrier_lock;
    logic          dwelling;
    logic          nearing;
  } carry_t;

  function automatic logic signed [AGC_W-1:0] round_sample(
    input logic signed [CROSS_SUM_W-1:0] value,
    input int                            shift
  );
    logic signed [CROSS_SUM_W-1:0] rounded;
    rounded = (value + (CROSS_SUM_W'(1) <<< (shift - 1))) >>> shift;
    if (rounded > CROSS_SUM_W'((1 << (AGC_W - 1)) - 1)) begin
      return AGC_W'((1 << (AGC_W - 1)) - 1);
    end else if (rounded < -CROSS_SUM_W'(1 << (AGC_W - 1))) begin
      return AGC_W'(-(1 << (AGC_W - 1)));
    end
    return rounded[AGC_W-1:0];
  endfunction

  function automatic logic signed [SOFT_W-1:0] soft_value(
    input logic signed [ROTATED_W-1:0] value,
    input int                          shift
  );
    logic signed [ROTATED_W:0] rounded;
    rounded = ((ROTATED_W + 1)'(value) + ((ROTATED_W + 1)'(1) <<< (shift - 1))) >>> shift;
    if (rounded > (ROTATED_W + 1)'((1 << (SOFT_W - 1)) - 1)) begin
      return SOFT_W'((1 << (SOFT_W - 1)) - 1);
    end else if (rounded < -(ROTATED_W + 1)'(1 << (SOFT_W - 1))) begin
      return SOFT_W'(-(1 << (SOFT_W - 1)));
    end
    return rounded[SOFT_W-1:0];
  endfunction

  // A gain shift s is split into a shift by s - 1 here and a rounding shift
  // by one in the next stage, which keeps the variable shifter off the adder.
  // The scaled error is below 2^23 in size, so neither step saturates.
  function automatic logic signed [HALF_W-1:0] half_shift(
    input logic signed [ANGLE_W-1:0] error,
    input logic [SHIFT_W-1:0]        shift
  );
    logic signed [HALF_W-1:0] scaled;
    scaled = HALF_W'($signed({error, TERM_SHIFT'(0)}));
    if (shift == '0) begin
      return scaled <<< 1;
    end
    return scaled >>> (shift - 1'b1);
  endfunction

  function automatic logic signed [CARRIER_W-1:0] finish_shift(
    input logic signed [HALF_W-1:0] half,
    input logic                     round
  );
    return CARRIER_W'((half + $signed(HALF_W'(round))) >>> 1);
  endfunction

  // A setting and a negative offset that sum below 0 give a shift of 0
  function automatic logic [SHIFT_W-1:0] offset_shift(
    input logic [7:0]        setting,
    input logic signed [3:0] offset
  );
    logic signed [SHIFT_W:0] sum;
    sum = $signed({2'b00, setting}) + (SHIFT_W + 1)'(offset);
    return sum[SHIFT_W] ? '0 : sum[SHIFT_W-1:0];
  endfunction

  // The FLL error takes the cross-product width, whose scaled value can pass
  // 24 bits, so its term saturates and is cleared for a shift of 24 or more
  function automatic logic signed [WIDE_W-1:0] wide_half_shift(
    input logic signed [AGC_W-1:0] error,
    input logic [SHIFT_W-1:0]      shift
  );
    logic signed [WIDE_W-1:0] scaled;
    scaled = WIDE_W'($signed({error, TERM_SHIFT'(0)}));
    if (shift == '0) begin
      return scaled <<< 1;
    end
    return scaled >>> (shift - 1'b1);
  endfunction

  function automatic logic signed [CARRIER_W-1:0] wide_finish_shift(
    input logic signed [WIDE_W-1:0] half,
    input logic                     round
  );
    logic signed [WIDE_W-1:0] rounded;
    rounded = (half + $signed(WIDE_W'(round))) >>> 1;
    if (rounded > WIDE_W'((1 << (CARRIER_W - 1)) - 1)) begin
      return CARRIER_W'((1 << (CARRIER_W - 1)) - 1);
    end else if (rounded < -WIDE_W'(1 << (CARRIER_W - 1))) begin
      return CARRIER_W'(-(1 << (CARRIER_W - 1)));
    end
    return rounded[CARRIER_W-1:0];
  endfunction

  // The frequency wraps within half the point spacing per symbol, which keeps
  // the low 24 - m bits of the sum with their top bit as the sign. The sums
  // are therefore taken modulo 2^23 only.
  function automatic logic signed [CARRIER_W-1:0] wrap_frequency(
    input logic [WRAP_W-1:0] value,
    input fold_order_t       order
  );
    case (order)
      ORDER_TWO:   return CARRIER_W'($signed(value));
      ORDER_EIGHT: return CARRIER_W'($signed(value[WRAP_W-3:0]));
      default:     return CARRIER_W'($signed(value[WRAP_W-2:0]));
    endcase
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [CARRIER_W-1:0]        phase [ENGINE_SLOTS];
  logic signed [CARRIER_W-1:0] frequency [ENGINE_SLOTS];
  agc_sample_t                 previous [ENGINE_SLOTS];
  logic signed [ANGLE_W-1:0]   folded_previous [ENGINE_SLOTS];
  logic [ACQUIRE_W-1:0]        acquire [ENGINE_SLOTS];

  logic                        timing_lock;
  logic                        carrier_lock;
  logic                        carrier_dwelling;
  logic                        carrier_near;

  assign store_state.phase     = phase[store_slot];
  assign store_state.frequency = frequency[store_slot];
  assign store_state.previous  = previous[store_slot];
  assign store_state.folded    = folded_previous[store_slot];
  assign store_state.acquire   = acquire[store_slot];

  assign timing_flag           = timing_lock;

  // ===========================================================================
  // Token line
  // ===========================================================================

  logic   valid_at [FIRST:LAST];
  carry_t carry_at [FIRST:LAST];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = FIRST; stage <= LAST; stage++) begin
        valid_at[stage] <= 1'b0;
      end
    end else begin
      valid_at[FIRST] <= symbol_valid;
      for (int stage = FIRST + 1; stage <= LAST; stage++) begin
        valid_at[stage] <= valid_at[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    carry_at[FIRST] <= '{slot: symbol_slot, meta: symbol_meta, mode: symbol_mode,
                         row: schedule_row(symbol_mode.order, acquire[symbol_slot]),
                         timing_lock: timing_lock, carrier_lock: carrier_lock,
                         dwelling: carrier_dwelling, nearing: carrier_near};
    for (int stage = FIRST + 1; stage <= LAST; stage++) begin
      carry_at[stage] <= carry_at[stage-1];
    end
  end

  // ===========================================================================
  // Records since the restart
  // ===========================================================================

  logic [ACQUIRE_W-1:0] acquire_20;
  logic [ACQUIRE_W-1:0] next_acquire;

  always_ff @(posedge clk) begin
    acquire_20 <= acquire[symbol_slot];
  end

  // The count stops at ACQUIRE_HELD while the flag is set and wraps to 0
  // while it is clear, so a lost carrier starts the schedule again. An 8PSK
  // count waits at ACQUIRE_WAIT for timing lock, so that row 0 still has time
  // after a late timing lock.
  logic waiting_20;

  assign waiting_20 = (carry_at[20].mode.order == ORDER_EIGHT) && !carry_at[20].timing_lock &&
                      (acquire_20 == ACQUIRE_W'(ACQUIRE_WAIT));

  always_comb begin
    if (!carry_at[20].carrier_lock) begin
      next_acquire = waiting_20 ? acquire_20 : acquire_20 + 1'b1;
    end else if (acquire_20 >= ACQUIRE_W'(ACQUIRE_HELD)) begin
      next_acquire = ACQUIRE_W'(ACQUIRE_HELD);
    end else begin
      next_acquire = acquire_20 + 1'b1;
    end
  end

  // ===========================================================================
  // Sine and cosine of the carrier phase
  // ===========================================================================

  logic signed [SINCOS_W-1:0] sine;
  logic signed [SINCOS_W-1:0] cosine;
  agc_sample_t                symbol_line [SINCOS_LATENCY];

  gdc_sincos u_sincos (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (symbol_valid),
    .phase (phase[symbol_slot]),
    .sin   (sine),
    .cos   (cosine)
  );

  always_ff @(posedge clk) begin
    symbol_line[0] <= symbol;
    for (int stage = 1; stage < SINCOS_LATENCY; stage++) begin
      symbol_line[stage] <= symbol_line[stage-1];
    end
  end

  // ===========================================================================
  // Derotation
  // ===========================================================================

  logic signed [PRODUCT_W-1:0] re_cos_26;
  logic signed [PRODUCT_W-1:0] im_sin_26;
  logic signed [PRODUCT_W-1:0] im_cos_26;
  logic signed [PRODUCT_W-1:0] re_sin_26;
  logic signed [SUM_W-1:0]     sum_re_27;
  logic signed [SUM_W-1:0]     sum_im_27;
  agc_sample_t                 rotated_28;
  agc_sample_t                 delayed;

  assign delayed = symbol_line[SINCOS_LATENCY-1];

  always_ff @(posedge clk) begin
    re_cos_26     <= PRODUCT_W'(delayed.re) * PRODUCT_W'(cosine);
    im_sin_26     <= PRODUCT_W'(delayed.im) * PRODUCT_W'(sine);
    im_cos_26     <= PRODUCT_W'(delayed.im) * PRODUCT_W'(cosine);
    re_sin_26     <= PRODUCT_W'(delayed.re) * PRODUCT_W'(sine);
    sum_re_27     <= SUM_W'(re_cos_26) + SUM_W'(im_sin_26);
    sum_im_27     <= SUM_W'(im_cos_26) - SUM_W'(re_sin_26);
    rotated_28.re <= round_sample(CROSS_SUM_W'(sum_re_27), ROTATE_SHIFT);
    rotated_28.im <= round_sample(CROSS_SUM_W'(sum_im_27), ROTATE_SHIFT);
  end

  // ===========================================================================
  // Cross-product frequency detector
  // ===========================================================================

  logic [CARRIER_W-1:0]          half_frequency;
  logic signed [SINCOS_W-1:0]    half_sine;
  logic signed [SINCOS_W-1:0]    half_cosine;
  agc_sample_t                   on_time_20;
  agc_sample_t                   middle_20;
  logic signed [CROSS_W-1:0]     on_mid_re_re_21;
  logic signed [CROSS_W-1:0]     on_mid_im_im_21;
  logic signed [CROSS_W-1:0]     on_mid_im_re_21;
  logic signed [CROSS_W-1:0]     on_mid_re_im_21;
  logic signed [CROSS_SUM_W-1:0] turn_re_22;
  logic signed [CROSS_SUM_W-1:0] turn_im_22;
  agc_sample_t                   turn_23;
  agc_sample_t                   turn_24;
  agc_sample_t                   turn_25;
  logic signed [PRODUCT_W-1:0]   turn_im_cos_26;
  logic signed [PRODUCT_W-1:0]   turn_re_sin_26;
  logic signed [SUM_W-1:0]       advance_27;
  logic signed [AGC_W-1:0]       cross_line [28:44];

  // Half the loop frequency, from the frequency that stands before the
  // record's own update
  assign half_frequency = CARRIER_W'(frequency[symbol_slot] >>> 1);

  gdc_sincos u_half_sincos (
    .clk   (clk),
    .rst_n (rst_n),
    .valid (symbol_valid),
    .phase (half_frequency),
    .sin   (half_sine),
    .cos   (half_cosine)
  );

  always_ff @(posedge clk) begin
    on_time_20      <= symbol;
    middle_20       <= symbol_middle;
    on_mid_re_re_21 <= CROSS_W'(on_time_20.re) * CROSS_W'(middle_20.re);
    on_mid_im_im_21 <= CROSS_W'(on_time_20.im) * CROSS_W'(middle_20.im);
    on_mid_im_re_21 <= CROSS_W'(on_time_20.im) * CROSS_W'(middle_20.re);
    on_mid_re_im_21 <= CROSS_W'(on_time_20.re) * CROSS_W'(middle_20.im);
    turn_re_22      <= CROSS_SUM_W'(on_mid_re_re_21) + CROSS_SUM_W'(on_mid_im_im_21);
    turn_im_22      <= CROSS_SUM_W'(on_mid_im_re_21) - CROSS_SUM_W'(on_mid_re_im_21);
    turn_23.re      <= round_sample(turn_re_22, CROSS_SHIFT);
    turn_23.im      <= round_sample(turn_im_22, CROSS_SHIFT);
    turn_24         <= turn_23;
    turn_25         <= turn_24;
    turn_im_cos_26  <= PRODUCT_W'(turn_25.im) * PRODUCT_W'(half_cosine);
    turn_re_sin_26  <= PRODUCT_W'(turn_25.re) * PRODUCT_W'(half_sine);
    advance_27      <= SUM_W'(turn_im_cos_26) - SUM_W'(turn_re_sin_26);
    cross_line[28]  <= round_sample(CROSS_SUM_W'(advance_27), TURN_SHIFT);
    for (int stage = 29; stage <= 44; stage++) begin
      cross_line[stage] <= cross_line[stage-1];
    end
  end

  // ===========================================================================
  // Differential product
  // ===========================================================================

  agc_sample_t                   reference;
  logic signed [CROSS_W-1:0]     re_re_29;
  logic signed [CROSS_W-1:0]     im_im_29;
  logic signed [CROSS_W-1:0]     im_re_29;
  logic signed [CROSS_W-1:0]     re_im_29;
  logic signed [CROSS_SUM_W-1:0] step_re_30;
  logic signed [CROSS_SUM_W-1:0] step_im_30;
  agc_sample_t                   step_31;
  agc_sample_t                   step_32;
  logic signed [ROTATED_W-1:0]   turned_re_32;
  logic signed [ROTATED_W-1:0]   turned_im_32;
  agc_sample_t                   rotated_29;
  agc_sample_t                   rotated_30;
  agc_sample_t                   rotated_31;
  agc_sample_t                   rotated_32;

  assign reference = previous[carry_at[28].slot];

  always_ff @(posedge clk) begin
    re_re_29     <= CROSS_W'(rotated_28.re) * CROSS_W'(reference.re);
    im_im_29     <= CROSS_W'(rotated_28.im) * CROSS_W'(reference.im);
    im_re_29     <= CROSS_W'(rotated_28.im) * CROSS_W'(reference.re);
    re_im_29     <= CROSS_W'(rotated_28.re) * CROSS_W'(reference.im);
    step_re_30   <= CROSS_SUM_W'(re_re_29) + CROSS_SUM_W'(im_im_29);
    step_im_30   <= CROSS_SUM_W'(im_re_29) - CROSS_SUM_W'(re_im_29);
    step_31.re   <= round_sample(step_re_30, PRODUCT_SHIFT);
    step_31.im   <= round_sample(step_im_30, PRODUCT_SHIFT);
    step_32      <= step_31;
    turned_re_32 <= ROTATED_W'(step_31.re) - ROTATED_W'(step_31.im);
    turned_im_32 <= ROTATED_W'(step_31.re) + ROTATED_W'(step_31.im);
    rotated_29   <= rotated_28;
    rotated_30   <= rotated_29;
    rotated_31   <= rotated_30;
    rotated_32   <= rotated_31;
  end

  // ===========================================================================
  // Soft outputs
  // ===========================================================================

  always_ff @(posedge clk) begin
    case (carry_at[32].mode.soft_source)
      SOFT_PRODUCT: begin
        soft_i <= soft_value(ROTATED_W'(step_32.re), 2);
        soft_q <= soft_value(ROTATED_W'(step_32.im), 2);
      end
      SOFT_ROTATED: begin
        soft_i <= soft_value(turned_re_32, 3);
        soft_q <= soft_value(turned_im_32, 3);
      end
      default: begin
        soft_i <= soft_value(ROTATED_W'(rotated_32.re), 2);
        soft_q <= soft_value(ROTATED_W'(rotated_32.im), 2);
      end
    endcase
  end

  assign soft_valid        = valid_at[33];
  assign soft_slot         = carry_at[33].slot;
  assign soft_meta         = carry_at[33].meta;
  assign soft_timing_lock  = carry_at[33].timing_lock;
  assign soft_carrier_lock = carry_at[33].carrier_lock;

  // ===========================================================================
  // Angle and fold
  // ===========================================================================

  logic [ANGLE_W-1:0]         angle_41;
  logic signed [ANGLE_W-1:0]  folded_42;
  logic [ANGLE_W-1:0]         offset_41;
  logic [ANGLE_W-1:0]         relative_41;

  gdc_phase_detector u_phase_detector (
    .clk      (clk),
    .value_re (rotated_28.re),
    .value_im (rotated_28.im),
    .angle    (angle_41)
  );

  assign offset_41   = (carry_at[41].mode.diagonal &&
                        !(carry_at[41].mode.alternate && carry_at[41].meta.sequence_number[0])) ?
                       EIGHTH_TURN : '0;
  assign relative_41 = angle_41 - offset_41;

  always_ff @(posedge clk) begin
    folded_42 <= ANGLE_W'(relative_41 << carry_at[41].mode.order);
  end

  // ===========================================================================
  // Phase error terms with the gear shift
  // ===========================================================================

  gear_setting_t                   setting_41;
  logic                            integral_42;
  logic                            hold_42;
  fll_detector_e                   detector_42;
  logic signed [3:0]               fll_offset_42;
  fll_detector_e                   detector_43;
  logic signed [3:0]               fll_offset_43;
  logic signed [ANGLE_W-1:0]       phase_error_42;
  logic [SHIFT_W-1:0]              kp_42;
  logic [SHIFT_W-1:0]              ki_42;
  logic signed [HALF_W-1:0]        half_proportional_43;
  logic signed [HALF_W-1:0]        half_integral_43;
  logic                            round_proportional_43;
  logic                            round_integral_43;
  logic                            integral_43;
  logic signed [CARRIER_W-1:0]     proportional_line [44:49];
  logic signed [CARRIER_W-1:0]     integral_line [44:46];

  assign setting_41 = carrier_gear(carry_at[41].mode.order, carry_at[41].row,
                                   carry_at[41].carrier_lock, carry_at[41].dwelling,
                                   carry_at[41].nearing, carry_at[41].timing_lock);

  // An unlocked 8PSK record before timing lock is held off the carrier flag
  // as well as one of a gear without integral term
  always_ff @(posedge clk) begin
    kp_42         <= offset_shift(kp_shift, setting_41.kp_offset);
    ki_42         <= offset_shift(ki_shift, setting_41.ki_offset);
    integral_42   <= setting_41.integral;
    hold_42       <= !setting_41.integral || ((carry_at[41].mode.order == ORDER_EIGHT) &&
                                              !carry_at[41].carrier_lock &&
                                              !carry_at[41].timing_lock);
    detector_42   <= setting_41.detector;
    fll_offset_42 <= setting_41.fll_offset;
    detector_43   <= detector_42;
    fll_offset_43 <= fll_offset_42;
  end

  assign phase_error_42 = folded_42 >>> carry_at[42].mode.order;

  always_ff @(posedge clk) begin
    half_proportional_43  <= half_shift(phase_error_42, kp_42);
    half_integral_43      <= half_shift(phase_error_42, ki_42);
    round_proportional_43 <= (kp_42 != '0);
    round_integral_43     <= (ki_42 != '0);
    integral_43           <= integral_42;
    proportional_line[44] <= finish_shift(half_proportional_43, round_proportional_43);
    integral_line[44]     <= integral_43 ? finish_shift(half_integral_43, round_integral_43) : '0;
    for (int stage = 45; stage <= 49; stage++) begin
      proportional_line[stage] <= proportional_line[stage-1];
    end
    for (int stage = 45; stage <= 46; stage++) begin
      integral_line[stage] <= integral_line[stage-1];
    end
  end

  // ===========================================================================
  // Frequency detector on successive folded angles
  // ===========================================================================

  logic signed [ANGLE_W-1:0]    fold_step_43;
  logic signed [TRIANGLE_W-1:0] triangle_44;
  logic signed [ANGLE_W-1:0]    frequency_error_44;
  logic [SHIFT_W-1:0]           frequency_shift_44;
  fll_detector_e                detector_44;
  logic signed [AGC_W-1:0]      detector_error_44;
  logic signed [WIDE_W-1:0]     half_frequency_45;
  logic                         frequency_enable_45;
  logic signed [CARRIER_W-1:0]  frequency_term_46;

  always_ff @(posedge clk) begin
    fold_step_43 <= folded_42 - folded_previous[carry_at[42].slot];
  end

  // A step beyond a quarter turn falls back towards 0 at half a turn
  always_ff @(posedge clk) begin
    if (fold_step_43 > ANGLE_W'(QUARTER_TURN)) begin
      triangle_44 <= TRIANGLE_W'(2 * QUARTER_TURN) - TRIANGLE_W'(fold_step_43);
    end else if (fold_step_43 < -ANGLE_W'(QUARTER_TURN)) begin
      triangle_44 <= -TRIANGLE_W'(2 * QUARTER_TURN) - TRIANGLE_W'(fold_step_43);
    end else begin
      triangle_44 <= TRIANGLE_W'(fold_step_43);
    end
  end

  assign frequency_error_44 = ANGLE_W'(triangle_44 >>> carry_at[44].mode.order);

  // ===========================================================================
  // FLL term in the detector of the gear
  // ===========================================================================

  always_ff @(posedge clk) begin
    frequency_shift_44 <= offset_shift(fll_shift, fll_offset_43);
    detector_44        <= (fll_shift == '0) ? FLL_OFF : detector_43;
  end

  assign detector_error_44 = (detector_44 == FLL_CROSS) ? cross_line[44] :
                                                          AGC_W'(frequency_error_44);

  always_ff @(posedge clk) begin
    half_frequency_45   <= wide_half_shift(detector_error_44, frequency_shift_44);
    frequency_enable_45 <= (detector_44 != FLL_OFF) && (frequency_shift_44 < SHIFT_W'(TERM_LIMIT));
    frequency_term_46   <= frequency_enable_45 ? wide_finish_shift(half_frequency_45, 1'b1) : '0;
  end

  // ===========================================================================
  // Frequency and phase updates
  // ===========================================================================

  logic [WRAP_W-1:0]             increment_47;
  logic [WRAP_W-1:0]             unwrapped_48;
  logic signed [CARRIER_W-1:0]   frequency_49;
  logic signed [CARRIER_W-1:0]   next_frequency;
  logic [CARRIER_W-1:0]          next_phase;

  always_ff @(posedge clk) begin
    increment_47 <= WRAP_W'(integral_line[46] + frequency_term_46);
    unwrapped_48 <= WRAP_W'(frequency[carry_at[47].slot]) + increment_47;
  end

  assign next_frequency = wrap_frequency(unwrapped_48, carry_at[48].mode.order);

  assign next_phase = phase[carry_at[49].slot] + frequency_49 + proportional_line[49];

  always_ff @(posedge clk) begin
    frequency_49 <= next_frequency;
  end

  always_ff @(posedge clk) begin
    if (valid_at[20]) begin
      acquire[carry_at[20].slot] <= next_acquire;
    end
    if (valid_at[28]) begin
      previous[carry_at[28].slot] <= rotated_28;
    end
    if (valid_at[42]) begin
      folded_previous[carry_at[42].slot] <= folded_42;
    end
    if (valid_at[48]) begin
      frequency[carry_at[48].slot] <= next_frequency;
    end
    if (valid_at[49]) begin
      phase[carry_at[49].slot] <= next_phase;
    end
    if (load_valid) begin
      frequency[load_slot]       <= load_state.frequency;
      phase[load_slot]           <= load_state.phase;
      previous[load_slot]        <= load_state.previous;
      folded_previous[load_slot] <= load_state.folded;
      acquire[load_slot]         <= load_state.acquire;
    end
  end

  // ===========================================================================
  // Lock detectors
  // ===========================================================================

  gdc_lock u_lock (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .timing_threshold      (timing_threshold),
    .carrier_threshold     (carrier_threshold),
    .symbol_valid          (symbol_valid),
    .symbol_slot           (symbol_slot),
    .symbol                (symbol),
    .middle                (symbol_middle),
    .symbol_single         (symbol_mode.order == ORDER_TWO),
    .fold_valid            (valid_at[42]),
    .fold_slot             (carry_at[42].slot),
    .fold_eight            (carry_at[42].mode.order == ORDER_EIGHT),
    .fold_hold             (hold_42),
    .folded                (folded_42),
    .flag_slot             (symbol_slot),
    .timing_lock           (timing_lock),
    .carrier_lock          (carrier_lock),
    .carrier_dwelling      (carrier_dwelling),
    .carrier_near          (carrier_near),
    .flag_timing_metric    (timing_metric),
    .load_valid            (load_valid),
    .load_slot             (load_slot),
    .load_timing_metric    (load_state.timing_metric),
    .load_lock_metric      (load_state.lock_metric),
    .load_dwell            (load_state.dwell),
    .load_timing_dwell     (load_state.timing_dwell),
    .load_timing_lock      (load_state.timing_lock),
    .load_carrier_lock     (load_state.carrier_lock),
    .store_slot            (store_slot),
    .store_timing_metric   (store_state.timing_metric),
    .store_lock_metric     (store_state.lock_metric),
    .store_dwell           (store_state.dwell),
    .store_timing_dwell    (store_state.timing_dwell),
    .store_timing_lock     (store_state.timing_lock),
    .store_carrier_lock    (store_state.carrier_lock)
  );

endmodule
