// =============================================================================
// gdc_lock.sv : timing and carrier lock detectors
// =============================================================================

module gdc_lock
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                               clk,
  input  logic                               rst_n,
  input  logic [15:0]                        timing_threshold,
  input  logic [15:0]                        carrier_threshold,

  // On-time and mid interpolants
  input  logic                               symbol_valid,
  input  slot_t                              symbol_slot,
  input  agc_sample_t                        symbol,
  input  agc_sample_t                        middle,

  // Unlimited phase error and the derotated symbol
  input  logic                               error_valid,
  input  slot_t                              error_slot,
  input  logic                               error_eight,
  input  logic signed [AGC_W+1:0]            error,
  input  agc_sample_t                        rotated,

  // Flags as they stand
  input  slot_t                              flag_slot,
  output logic                               timing_lock,
  output logic                               carrier_lock,

  // Slot state load and store
  input  logic                               load_valid,
  input  slot_t                              load_slot,
  input  logic signed [TIMING_METRIC_W-1:0]  load_timing_metric,
  input  logic [CARRIER_METRIC_W-1:0]        load_carrier_metric,
  input  logic [AMPLITUDE_METRIC_W-1:0]      load_amplitude_metric,
  input  logic                               load_timing_lock,
  input  logic                               load_carrier_lock,
  input  slot_t                              store_slot,
  output logic signed [TIMING_METRIC_W-1:0]  store_timing_metric,
  output logic [CARRIER_METRIC_W-1:0]        store_carrier_metric,
  output logic [AMPLITUDE_METRIC_W-1:0]      store_amplitude_metric,
  output logic                               store_timing_lock,
  output logic                               store_carrier_lock
);

  localparam int MAGNITUDE_W       = AGC_W;
  localparam int NORM_W            = AGC_W + 1;
  localparam int DETECT_W          = AGC_W + 2;
  localparam int PRODUCT_W         = 32;
  localparam int LIMIT_W           = CARRIER_METRIC_W + 1;
  localparam int AMPLITUDE_LIMIT_W = AMPLITUDE_METRIC_W + 1;
  localparam int THRESHOLD_W       = TIMING_METRIC_W + 1;
  localparam int AMPLITUDE_SHIFT   = 4;
  localparam int TIMING_SHIFT      = 6;
  localparam int CARRIER_SHIFT     = 5;

  // The rounding sums take one more bit than the gaps they round, except in
  // the timing metric, whose gap never comes near its range
  localparam logic signed [TIMING_METRIC_W:0]   TIMING_HALF    =
      (TIMING_METRIC_W + 1)'(1 << (TIMING_SHIFT - 1));
  localparam logic signed [LIMIT_W:0]           CARRIER_HALF   =
      (LIMIT_W + 1)'(1 << (CARRIER_SHIFT - 1));
  localparam logic signed [AMPLITUDE_LIMIT_W:0] AMPLITUDE_HALF =
      (AMPLITUDE_LIMIT_W + 1)'(1 << (CARRIER_SHIFT - 1));

  localparam logic [CARRIER_METRIC_W-1:0]   ERROR_LEVEL_MAX     = '1;
  localparam logic [AMPLITUDE_METRIC_W-1:0] AMPLITUDE_LEVEL_MAX = '1;

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic signed [TIMING_METRIC_W-1:0] timing_metric [ENGINE_SLOTS];
  logic [CARRIER_METRIC_W-1:0]       carrier_metric [ENGINE_SLOTS];
  logic [AMPLITUDE_METRIC_W-1:0]     amplitude_metric [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]           timing_flag;
  logic [ENGINE_SLOTS-1:0]           carrier_flag;

  assign timing_lock            = timing_flag[flag_slot];
  assign carrier_lock           = carrier_flag[flag_slot];
  assign store_timing_metric    = timing_metric[store_slot];
  assign store_carrier_metric   = carrier_metric[store_slot];
  assign store_amplitude_metric = amplitude_metric[store_slot];
  assign store_timing_lock      = timing_flag[store_slot];
  assign store_carrier_lock     = carrier_flag[store_slot];

  // ===========================================================================
  // Thresholds with hysteresis
  // ===========================================================================

  logic                            timing_enable;
  logic signed [THRESHOLD_W-1:0]   timing_set;
  logic signed [THRESHOLD_W-1:0]   timing_clear;
  logic                            carrier_enable;
  logic [THRESHOLD_W-1:0]          carrier_set;
  logic [THRESHOLD_W-1:0]          carrier_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_enable  <= 1'b0;
      carrier_enable <= 1'b0;
    end else begin
      timing_enable  <= (timing_threshold != '0);
      carrier_enable <= (carrier_threshold != '0);
    end
  end

  always_ff @(posedge clk) begin
    timing_set     <= THRESHOLD_W'(timing_threshold);
    timing_clear   <= THRESHOLD_W'(timing_threshold) - THRESHOLD_W'(timing_threshold >> 2);
    carrier_set    <= THRESHOLD_W'(carrier_threshold);
    carrier_clear  <= THRESHOLD_W'(carrier_threshold) + THRESHOLD_W'(carrier_threshold >> 2);
  end

  // ===========================================================================
  // Timing metric
  // ===========================================================================

  logic                               timing_valid_1;
  slot_t                              timing_slot_1;
  logic [MAGNITUDE_W-1:0]             on_re_1;
  logic [MAGNITUDE_W-1:0]             on_im_1;
  logic [MAGNITUDE_W-1:0]             mid_re_1;
  logic [MAGNITUDE_W-1:0]             mid_im_1;
  logic                               timing_valid_2;
  slot_t                              timing_slot_2;
  logic [NORM_W-1:0]                  on_norm_2;
  logic [NORM_W-1:0]                  mid_norm_2;
  logic                               timing_valid_3;
  slot_t                              timing_slot_3;
  logic signed [TIMING_METRIC_W-1:0]  contrast_3;
  logic                               timing_valid_4;
  slot_t                              timing_slot_4;
  logic signed [TIMING_METRIC_W:0]    timing_gap_4;
  logic                               timing_valid_5;
  slot_t                              timing_slot_5;
  logic signed [TIMING_METRIC_W-1:0]  timing_step_5;
  logic                               timing_valid_6;
  slot_t                              timing_slot_6;
  logic signed [TIMING_METRIC_W-1:0]  timing_next_6;
  logic signed [TIMING_METRIC_W-1:0]  timing_next;

  function automatic logic [MAGNITUDE_W-1:0] magnitude(input logic signed [AGC_W-1:0] value);
    return value[AGC_W-1] ? MAGNITUDE_W'(-value) : MAGNITUDE_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_valid_1 <= 1'b0;
      timing_valid_2 <= 1'b0;
      timing_valid_3 <= 1'b0;
      timing_valid_4 <= 1'b0;
      timing_valid_5 <= 1'b0;
      timing_valid_6 <= 1'b0;
    end else begin
      timing_valid_1 <= symbol_valid;
      timing_valid_2 <= timing_valid_1;
      timing_valid_3 <= timing_valid_2;
      timing_valid_4 <= timing_valid_3;
      timing_valid_5 <= timing_valid_4;
      timing_valid_6 <= timing_valid_5;
    end
  end

  assign timing_next = timing_metric[timing_slot_5] + timing_step_5;

  always_ff @(posedge clk) begin
    timing_slot_1 <= symbol_slot;
    on_re_1       <= magnitude(symbol.re);
    on_im_1       <= magnitude(symbol.im);
    mid_re_1      <= magnitude(middle.re);
    mid_im_1      <= magnitude(middle.im);
    timing_slot_2 <= timing_slot_1;
    on_norm_2     <= NORM_W'(on_re_1) + NORM_W'(on_im_1);
    mid_norm_2    <= NORM_W'(mid_re_1) + NORM_W'(mid_im_1);
    timing_slot_3 <= timing_slot_2;
    contrast_3    <= TIMING_METRIC_W'(on_norm_2) - TIMING_METRIC_W'(mid_norm_2);
    timing_slot_4 <= timing_slot_3;
    timing_gap_4  <= (TIMING_METRIC_W + 1)'(contrast_3) -
                     (TIMING_METRIC_W + 1)'(timing_metric[timing_slot_3]);
    timing_slot_5 <= timing_slot_4;
    timing_step_5 <= TIMING_METRIC_W'((timing_gap_4 + TIMING_HALF) >>> TIMING_SHIFT);
    timing_slot_6 <= timing_slot_5;
    timing_next_6 <= timing_next;
  end

  // ===========================================================================
  // Carrier metrics
  // ===========================================================================

  logic                               carrier_valid_1;
  slot_t                              carrier_slot_1;
  logic                               carrier_eight_1;
  logic [DETECT_W-1:0]                error_magnitude_1;
  logic [MAGNITUDE_W-1:0]             rotated_re_1;
  logic [MAGNITUDE_W-1:0]             rotated_im_1;
  logic                               carrier_valid_2;
  slot_t                              carrier_slot_2;
  logic                               carrier_eight_2;
  logic [CARRIER_METRIC_W-1:0]        error_level_2;
  logic [NORM_W-1:0]                  rotated_norm_2;
  logic                               carrier_valid_3;
  slot_t                              carrier_slot_3;
  logic                               carrier_eight_3;
  logic [CARRIER_METRIC_W-1:0]        error_level_3;
  logic [AMPLITUDE_METRIC_W-1:0]      amplitude_level_3;
  logic                               carrier_valid_4;
  slot_t                              carrier_slot_4;
  logic                               carrier_eight_4;
  logic signed [LIMIT_W-1:0]          carrier_gap_4;
  logic signed [AMPLITUDE_LIMIT_W-1:0] amplitude_gap_4;
  logic                               carrier_valid_5;
  slot_t                              carrier_slot_5;
  logic                               carrier_eight_5;
  logic signed [LIMIT_W-1:0]          carrier_step_5;
  logic signed [AMPLITUDE_LIMIT_W-1:0] amplitude_step_5;
  logic                               carrier_valid_6;
  slot_t                              carrier_slot_6;
  logic                               carrier_eight_6;
  logic [CARRIER_METRIC_W-1:0]        carrier_next_6;
  logic [AMPLITUDE_METRIC_W-1:0]      amplitude_next_6;
  logic                               carrier_valid_7;
  slot_t                              carrier_slot_7;
  logic [PRODUCT_W-1:0]               error_scaled_7;
  logic [PRODUCT_W-1:0]               set_level_7;
  logic [PRODUCT_W-1:0]               clear_level_7;
  logic [CARRIER_METRIC_W-1:0]        carrier_next;
  logic [AMPLITUDE_METRIC_W-1:0]      amplitude_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_valid_1 <= 1'b0;
      carrier_valid_2 <= 1'b0;
      carrier_valid_3 <= 1'b0;
      carrier_valid_4 <= 1'b0;
      carrier_valid_5 <= 1'b0;
      carrier_valid_6 <= 1'b0;
      carrier_valid_7 <= 1'b0;
    end else begin
      carrier_valid_1 <= error_valid;
      carrier_valid_2 <= carrier_valid_1;
      carrier_valid_3 <= carrier_valid_2;
      carrier_valid_4 <= carrier_valid_3;
      carrier_valid_5 <= carrier_valid_4;
      carrier_valid_6 <= carrier_valid_5;
      carrier_valid_7 <= carrier_valid_6;
    end
  end

  // Both filter outputs stay between the smallest and largest input, so the
  // sums need no saturation
  assign carrier_next   = CARRIER_METRIC_W'(LIMIT_W'(carrier_metric[carrier_slot_5]) +
                                            carrier_step_5);
  assign amplitude_next = AMPLITUDE_METRIC_W'(AMPLITUDE_LIMIT_W'(amplitude_metric[carrier_slot_5]) +
                                              amplitude_step_5);

  always_ff @(posedge clk) begin
    carrier_slot_1    <= error_slot;
    carrier_eight_1   <= error_eight;
    error_magnitude_1 <= error[DETECT_W-1] ? DETECT_W'(-error) : DETECT_W'(error);
    rotated_re_1      <= magnitude(rotated.re);
    rotated_im_1      <= magnitude(rotated.im);

    carrier_slot_2    <= carrier_slot_1;
    carrier_eight_2   <= carrier_eight_1;
    error_level_2     <= (error_magnitude_1 > DETECT_W'(ERROR_LEVEL_MAX)) ?
                         ERROR_LEVEL_MAX : CARRIER_METRIC_W'(error_magnitude_1);
    rotated_norm_2    <= NORM_W'(rotated_re_1) + NORM_W'(rotated_im_1);

    carrier_slot_3    <= carrier_slot_2;
    carrier_eight_3   <= carrier_eight_2;
    error_level_3     <= error_level_2;
    amplitude_level_3 <= ((rotated_norm_2 >> AMPLITUDE_SHIFT) > NORM_W'(AMPLITUDE_LEVEL_MAX)) ?
                         AMPLITUDE_LEVEL_MAX :
                         AMPLITUDE_METRIC_W'(rotated_norm_2 >> AMPLITUDE_SHIFT);

    carrier_slot_4    <= carrier_slot_3;
    carrier_eight_4   <= carrier_eight_3;
    carrier_gap_4     <= LIMIT_W'(error_level_3) - LIMIT_W'(carrier_metric[carrier_slot_3]);
    amplitude_gap_4   <= AMPLITUDE_LIMIT_W'(amplitude_level_3) -
                         AMPLITUDE_LIMIT_W'(amplitude_metric[carrier_slot_3]);

    carrier_slot_5    <= carrier_slot_4;
    carrier_eight_5   <= carrier_eight_4;
    carrier_step_5    <= LIMIT_W'(((LIMIT_W + 1)'(carrier_gap_4) + CARRIER_HALF) >>> CARRIER_SHIFT);
    amplitude_step_5  <= AMPLITUDE_LIMIT_W'(((AMPLITUDE_LIMIT_W + 1)'(amplitude_gap_4) +
                                             AMPLITUDE_HALF) >>> CARRIER_SHIFT);

    carrier_slot_6    <= carrier_slot_5;
    carrier_eight_6   <= carrier_eight_5;
    carrier_next_6    <= carrier_next;
    amplitude_next_6  <= amplitude_next;

    carrier_slot_7    <= carrier_slot_6;
    error_scaled_7    <= carrier_eight_6 ? PRODUCT_W'({carrier_next_6, 9'h000}) :
                                           PRODUCT_W'({carrier_next_6, 8'h00});
    set_level_7       <= PRODUCT_W'(carrier_set) * PRODUCT_W'(amplitude_next_6);
    clear_level_7     <= PRODUCT_W'(carrier_clear) * PRODUCT_W'(amplitude_next_6);
  end

  // ===========================================================================
  // State writes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (timing_valid_5) begin
      timing_metric[timing_slot_5] <= timing_next;
    end
    if (carrier_valid_5) begin
      carrier_metric[carrier_slot_5]   <= carrier_next;
      amplitude_metric[carrier_slot_5] <= amplitude_next;
    end
    if (load_valid) begin
      timing_metric[load_slot]    <= load_timing_metric;
      carrier_metric[load_slot]   <= load_carrier_metric;
      amplitude_metric[load_slot] <= load_amplitude_metric;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_flag  <= '0;
      carrier_flag <= '0;
    end else begin
      if (timing_valid_6) begin
        if (!timing_enable) begin
          timing_flag[timing_slot_6] <= 1'b0;
        end else if (THRESHOLD_W'(timing_next_6) >= timing_set) begin
          timing_flag[timing_slot_6] <= 1'b1;
        end else if (THRESHOLD_W'(timing_next_6) < timing_clear) begin
          timing_flag[timing_slot_6] <= 1'b0;
        end
      end
      if (carrier_valid_7) begin
        if (!carrier_enable) begin
          carrier_flag[carrier_slot_7] <= 1'b0;
        end else if (error_scaled_7 < set_level_7) begin
          carrier_flag[carrier_slot_7] <= 1'b1;
        end else if (error_scaled_7 >= clear_level_7) begin
          carrier_flag[carrier_slot_7] <= 1'b0;
        end
      end
      if (load_valid) begin
        timing_flag[load_slot]  <= load_timing_lock;
        carrier_flag[load_slot] <= load_carrier_lock;
      end
    end
  end

endmodule
