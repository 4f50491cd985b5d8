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
  localparam int LAST  = 41;

  localparam int PRODUCT_W      = AGC_W + SINCOS_W;
  localparam int SUM_W          = PRODUCT_W + 1;
  localparam int CROSS_W        = 2 * AGC_W;
  localparam int CROSS_SUM_W    = CROSS_W + 1;
  localparam int ROTATED_W      = AGC_W + 1;
  localparam int DETECT_W       = AGC_W + 2;
  localparam int FREQ_DETECT_W  = ROTATED_W + 2;
  localparam int FREQ_SCALED_W  = FREQ_DETECT_W + 12;
  localparam int ROTATE_SHIFT   = SINCOS_W - 1;
  localparam int PRODUCT_SHIFT  = 13;

  typedef struct packed {
    slot_t         slot;
    symbol_meta_t  meta;
    carrier_mode_t mode;
    logic          timing_lock;
    logic          carrier_lock;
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

  function automatic logic signed [CARRIER_W-1:0] saturate_carrier(
    input logic signed [FREQ_SCALED_W+1:0] value
  );
    if (value > (FREQ_SCALED_W + 2)'((1 << (CARRIER_W - 1)) - 1)) begin
      return CARRIER_W'((1 << (CARRIER_W - 1)) - 1);
    end else if (value < -(FREQ_SCALED_W + 2)'(1 << (CARRIER_W - 1))) begin
      return CARRIER_W'(-(1 << (CARRIER_W - 1)));
    end
    return value[CARRIER_W-1:0];
  endfunction

  function automatic logic signed [LOOP_ERROR_W-1:0] limit_error(
    input logic signed [FREQ_DETECT_W-1:0] value
  );
    if (value > FREQ_DETECT_W'((1 << (LOOP_ERROR_W - 1)) - 1)) begin
      return LOOP_ERROR_W'((1 << (LOOP_ERROR_W - 1)) - 1);
    end else if (value < -FREQ_DETECT_W'(1 << (LOOP_ERROR_W - 1))) begin
      return LOOP_ERROR_W'(-(1 << (LOOP_ERROR_W - 1)));
    end
    return value[LOOP_ERROR_W-1:0];
  endfunction

  // A gain shift s is split into a shift by s - 1 here and a rounding shift
  // by one in the next stage, which keeps the variable shifter off the adder
  function automatic logic signed [FREQ_SCALED_W:0] half_shift(
    input logic signed [FREQ_SCALED_W-1:0] value,
    input logic [7:0]                      shift
  );
    if (shift == '0) begin
      return {value, 1'b0};
    end
    return (FREQ_SCALED_W + 1)'(value) >>> (shift - 1'b1);
  endfunction

  function automatic logic signed [CARRIER_W-1:0] finish_shift(
    input logic signed [FREQ_SCALED_W:0] half,
    input logic                          round
  );
    return saturate_carrier((FREQ_SCALED_W + 2)'(
        (half + $signed((FREQ_SCALED_W + 1)'(round))) >>> 1));
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [CARRIER_W-1:0]        phase [ENGINE_SLOTS];
  logic signed [CARRIER_W-1:0] frequency [ENGINE_SLOTS];
  agc_sample_t                 previous [ENGINE_SLOTS];

  logic                        timing_lock;
  logic                        carrier_lock;

  assign store_state.phase     = phase[store_slot];
  assign store_state.frequency = frequency[store_slot];
  assign store_state.previous  = previous[store_slot];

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
                         timing_lock: timing_lock, carrier_lock: carrier_lock};
    for (int stage = FIRST + 1; stage <= LAST; stage++) begin
      carry_at[stage] <= carry_at[stage-1];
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
  // Phase detector
  // ===========================================================================

  logic signed [DETECT_W-1:0] phase_error_32;

  gdc_phase_detector #(
    .INPUT_W (AGC_W)
  ) u_phase_detector (
    .clk      (clk),
    .form     (carry_at[28].mode.phase_form),
    .value_re (rotated_28.re),
    .value_im (rotated_28.im),
    .error    (phase_error_32)
  );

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
  // Frequency detector
  // ===========================================================================

  logic signed [ROTATED_W-1:0]     frequency_re;
  logic signed [ROTATED_W-1:0]     frequency_im;
  logic signed [FREQ_DETECT_W-1:0] frequency_error_36;

  assign frequency_re = carry_at[32].mode.frequency_rotated ? turned_re_32 :
                        ROTATED_W'(step_32.re);
  assign frequency_im = carry_at[32].mode.frequency_rotated ? turned_im_32 :
                        ROTATED_W'(step_32.im);

  gdc_phase_detector #(
    .INPUT_W (ROTATED_W)
  ) u_frequency_detector (
    .clk      (clk),
    .form     (carry_at[32].mode.frequency_form),
    .value_re (frequency_re),
    .value_im (frequency_im),
    .error    (frequency_error_36)
  );

  // ===========================================================================
  // Loop terms
  // ===========================================================================

  logic signed [LOOP_ERROR_W-1:0]  phase_error_33;
  logic signed [LOOP_ERROR_W-1:0]  frequency_error_37;
  logic signed [FREQ_SCALED_W-1:0] scaled_phase_error;
  logic signed [FREQ_SCALED_W-1:0] scaled_frequency_error;
  logic signed [FREQ_SCALED_W:0]   half_integral_34;
  logic signed [FREQ_SCALED_W:0]   half_proportional_34;
  logic                            round_integral_34;
  logic                            round_proportional_34;
  logic signed [CARRIER_W-1:0]     integral_line [35:39];
  logic signed [CARRIER_W-1:0]     proportional_line [35:41];
  logic signed [FREQ_SCALED_W:0]   half_frequency_38;
  logic                            frequency_enable_38;
  logic signed [CARRIER_W-1:0]     frequency_term_39;
  logic signed [CARRIER_W:0]       increment_40;
  logic signed [CARRIER_W-1:0]     frequency_41;

  // Both detectors are limited before the loop, which keeps the large
  // errors of an AGC that is still settling from throwing the loop into a
  // false lock
  always_ff @(posedge clk) begin
    phase_error_33     <= limit_error(FREQ_DETECT_W'(phase_error_32));
    frequency_error_37 <= limit_error(frequency_error_36);
  end

  assign scaled_phase_error     = FREQ_SCALED_W'($signed({phase_error_33, 12'h000}));
  assign scaled_frequency_error = FREQ_SCALED_W'($signed({frequency_error_37, 12'h000}));

  always_ff @(posedge clk) begin
    half_integral_34      <= half_shift(scaled_phase_error, ki_shift);
    half_proportional_34  <= half_shift(scaled_phase_error, kp_shift);
    round_integral_34     <= (ki_shift != '0);
    round_proportional_34 <= (kp_shift != '0);
    integral_line[35]     <= finish_shift(half_integral_34, round_integral_34);
    proportional_line[35] <= finish_shift(half_proportional_34, round_proportional_34);
    for (int stage = 36; stage <= 39; stage++) begin
      integral_line[stage] <= integral_line[stage-1];
    end
    for (int stage = 36; stage <= 41; stage++) begin
      proportional_line[stage] <= proportional_line[stage-1];
    end
  end

  // The FLL stops once the carrier lock flag that the record carries is set
  always_ff @(posedge clk) begin
    half_frequency_38   <= half_shift(scaled_frequency_error, fll_shift);
    frequency_enable_38 <= (fll_shift != '0) && !carry_at[37].carrier_lock;
    frequency_term_39   <= frequency_enable_38 ? finish_shift(half_frequency_38, 1'b1) : '0;
    increment_40        <= (CARRIER_W + 1)'(integral_line[39]) +
                           (CARRIER_W + 1)'(frequency_term_39);
  end

  // ===========================================================================
  // Loop state writes
  // ===========================================================================

  logic signed [CARRIER_W-1:0] next_frequency;
  logic [CARRIER_W-1:0]        next_phase;

  assign next_frequency = saturate_carrier((FREQ_SCALED_W + 2)'(frequency[carry_at[40].slot]) +
                                           (FREQ_SCALED_W + 2)'(increment_40));
  assign next_phase     = phase[carry_at[41].slot] + frequency_41 + proportional_line[41];

  always_ff @(posedge clk) begin
    frequency_41 <= next_frequency;
  end

  always_ff @(posedge clk) begin
    if (valid_at[28]) begin
      previous[carry_at[28].slot] <= rotated_28;
    end
    if (valid_at[40]) begin
      frequency[carry_at[40].slot] <= next_frequency;
    end
    if (valid_at[41]) begin
      phase[carry_at[41].slot] <= next_phase;
    end
    if (load_valid) begin
      frequency[load_slot] <= load_state.frequency;
      phase[load_slot]     <= load_state.phase;
      previous[load_slot]  <= load_state.previous;
    end
  end

  // ===========================================================================
  // Lock detectors
  // ===========================================================================

  gdc_lock u_lock (
    .clk                  (clk),
    .rst_n                (rst_n),
    .timing_threshold     (timing_threshold),
    .carrier_threshold    (carrier_threshold),
    .symbol_valid         (symbol_valid),
    .symbol_slot          (symbol_slot),
    .symbol               (symbol),
    .middle               (symbol_middle),
    .error_valid          (valid_at[32]),
    .error_slot           (carry_at[32].slot),
    .error_eight          (carry_at[32].mode.phase_form == FORM_EIGHT),
    .error                (phase_error_32),
    .rotated              (rotated_32),
    .flag_slot            (symbol_slot),
    .timing_lock          (timing_lock),
    .carrier_lock         (carrier_lock),
    .load_valid           (load_valid),
    .load_slot            (load_slot),
    .load_timing_metric   (load_state.timing_metric),
    .load_carrier_metric  (load_state.carrier_metric),
    .load_amplitude_metric (load_state.amplitude_metric),
    .load_timing_lock     (load_state.timing_lock),
    .load_carrier_lock    (load_state.carrier_lock),
    .store_slot           (store_slot),
    .store_timing_metric  (store_state.timing_metric),
    .store_carrier_metric (store_state.carrier_metric),
    .store_amplitude_metric (store_state.amplitude_metric),
    .store_timing_lock    (store_state.timing_lock),
    .store_carrier_lock   (store_state.carrier_lock)
  );

endmodule
