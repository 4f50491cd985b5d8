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
  input  logic                               symbol_single,

  // Folded angle of the derotated symbol
  input  logic                               fold_valid,
  input  slot_t                              fold_slot,
  input  logic                               fold_eight,
  input  logic                               fold_hold,
  input  logic signed [ANGLE_W-1:0]          folded,

  // Flags and timing metric as they stand
  input  slot_t                              flag_slot,
  output logic                               timing_lock,
  output logic                               carrier_lock,
  output logic                               carrier_dwelling,
  output logic                               carrier_near,
  output logic signed [TIMING_METRIC_W-1:0]  flag_timing_metric,

  // Slot state load and store
  input  logic                               load_valid,
  input  slot_t                              load_slot,
  input  logic signed [TIMING_METRIC_W-1:0]  load_timing_metric,
  input  logic signed [LOCK_METRIC_W-1:0]    load_lock_metric,
  input  logic [DWELL_W-1:0]                 load_dwell,
  input  logic [DWELL_W-1:0]                 load_timing_dwell,
  input  logic                               load_timing_lock,
  input  logic                               load_carrier_lock,
  input  slot_t                              store_slot,
  output logic signed [TIMING_METRIC_W-1:0]  store_timing_metric,
  output logic signed [LOCK_METRIC_W-1:0]    store_lock_metric,
  output logic [DWELL_W-1:0]                 store_dwell,
  output logic [DWELL_W-1:0]                 store_timing_dwell,
  output logic                               store_timing_lock,
  output logic                               store_carrier_lock
);

  localparam int MAGNITUDE_W   = AGC_W;
  localparam int NORM_W        = AGC_W + 1;
  localparam int THRESHOLD_W   = TIMING_METRIC_W + 1;
  localparam int LEVEL_W       = LOCK_METRIC_W + 2;
  localparam int GAP_W         = LOCK_METRIC_W + 1;
  localparam int TIMING_SHIFT  = 6;
  localparam int TIMING_RANGE  = 1 << 14;

  // The timing rounding sum takes one more bit than its gap, which never
  // comes near its range
  localparam logic signed [TIMING_METRIC_W:0] TIMING_HALF =
      (TIMING_METRIC_W + 1)'(1 << (TIMING_SHIFT - 1));
  localparam logic signed [GAP_W:0]           LOCK_HALF   =
      (GAP_W + 1)'(1 << (LOCK_METRIC_SHIFT - 1));
  localparam logic signed [LOCK_METRIC_W-1:0] ON_POINT    =
      LOCK_METRIC_W'(QUARTER_TURN);
  localparam logic [DWELL_W-1:0]              DWELL_LAST  = DWELL_W'(LOCK_DWELL - 1);

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic signed [TIMING_METRIC_W-1:0] timing_metric [ENGINE_SLOTS];
  logic signed [LOCK_METRIC_W-1:0]   lock_metric [ENGINE_SLOTS];
  logic [DWELL_W-1:0]                dwell [ENGINE_SLOTS];
  logic [DWELL_W-1:0]                timing_dwell [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]           timing_flag;
  logic [ENGINE_SLOTS-1:0]           carrier_flag;
  logic [ENGINE_SLOTS-1:0]           counting;
  logic [ENGINE_SLOTS-1:0]           near_flag;

  assign timing_lock            = timing_flag[flag_slot];
  assign carrier_lock           = carrier_flag[flag_slot];
  assign carrier_dwelling       = counting[flag_slot];
  assign carrier_near           = near_flag[flag_slot];
  assign flag_timing_metric     = timing_metric[flag_slot];
  assign store_timing_metric    = timing_metric[store_slot];
  assign store_lock_metric      = lock_metric[store_slot];
  assign store_dwell            = dwell[store_slot];
  assign store_timing_dwell     = timing_dwell[store_slot];
  assign store_timing_lock      = timing_flag[store_slot];
  assign store_carrier_lock     = carrier_flag[store_slot];

  // ===========================================================================
  // Thresholds with hysteresis
  // ===========================================================================

  logic                            timing_enable;
  logic signed [THRESHOLD_W-1:0]   timing_set;
  logic signed [THRESHOLD_W-1:0]   timing_clear;
  logic                            carrier_enable;
  logic signed [LEVEL_W-1:0]       four_set;
  logic signed [LEVEL_W-1:0]       four_clear;
  logic signed [LEVEL_W-1:0]       eight_set;
  logic signed [LEVEL_W-1:0]       eight_clear;
  logic signed [LEVEL_W-1:0]       four_near;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing_enable  <= 1'b0;
      carrier_enable <= 1'b0;
    end else begin
      timing_enable  <= (timing_threshold != '0);
      carrier_enable <= (carrier_threshold != '0);
    end
  end

  // Eight-point constellations take half the level, and clear at half that
  always_ff @(posedge clk) begin
    timing_set   <= THRESHOLD_W'(timing_threshold);
    timing_clear <= THRESHOLD_W'(timing_threshold) - THRESHOLD_W'(timing_threshold >> 2);
    four_set     <= LEVEL_W'(carrier_threshold);
    four_clear   <= LEVEL_W'(carrier_threshold) - LEVEL_W'(carrier_threshold >> 2);
    eight_set    <= LEVEL_W'(carrier_threshold >> 1);
    eight_clear  <= LEVEL_W'(carrier_threshold >> 2);
    four_near    <= LEVEL_W'(carrier_threshold >> 2);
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
  logic [MAGNITUDE_W-1:0]             range_1;
  logic                               timing_valid_2;
  slot_t                              timing_slot_2;
  logic                               in_range_2;
  logic                               in_range_3;
  logic                               in_range_4;
  logic                               in_range_5;
  logic                               in_range_6;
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
    range_1       <= symbol_single ? MAGNITUDE_W'(2 * TIMING_RANGE) : MAGNITUDE_W'(TIMING_RANGE);
    timing_slot_2 <= timing_slot_1;
    in_range_2    <= (on_re_1 < range_1) && (on_im_1 < range_1) && (mid_re_1 < range_1) &&
                     (mid_im_1 < range_1);
    in_range_3    <= in_range_2;
    in_range_4    <= in_range_3;
    in_range_5    <= in_range_4;
    in_range_6    <= in_range_5;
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
  // Carrier metric
  // ===========================================================================

  logic                              carrier_valid_1;
  slot_t                             carrier_slot_1;
  logic                              carrier_eight_1;
  logic                              carrier_hold_1;
  logic signed [GAP_W-1:0]           closeness_1;
  logic                              carrier_valid_2;
  slot_t                             carrier_slot_2;
  logic                              carrier_eight_2;
  logic                              carrier_hold_2;
  logic signed [GAP_W-1:0]           lock_gap_2;
  logic                              carrier_valid_3;
  slot_t                             carrier_slot_3;
  logic                              carrier_eight_3;
  logic                              carrier_hold_3;
  logic signed [GAP_W-1:0]           lock_step_3;
  logic                              carrier_valid_4;
  slot_t                             carrier_slot_4;
  logic                              carrier_eight_4;
  logic                              carrier_hold_4;
  logic signed [LOCK_METRIC_W-1:0]   lock_next_4;
  logic                              carrier_valid_5;
  slot_t                             carrier_slot_5;
  logic                              carrier_hold_5;
  logic                              above_5;
  logic                              below_5;
  logic                              near_5;
  logic signed [LOCK_METRIC_W-1:0]   lock_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carrier_valid_1 <= 1'b0;
      carrier_valid_2 <= 1'b0;
      carrier_valid_3 <= 1'b0;
      carrier_valid_4 <= 1'b0;
      carrier_valid_5 <= 1'b0;
    end else begin
      carrier_valid_1 <= fold_valid;
      carrier_valid_2 <= carrier_valid_1;
      carrier_valid_3 <= carrier_valid_2;
      carrier_valid_4 <= carrier_valid_3;
      carrier_valid_5 <= carrier_valid_4;
    end
  end

  // The metric stays between the smallest and largest closeness, so the sum
  // needs no saturation
  assign lock_next = LOCK_METRIC_W'(GAP_W'(lock_metric[carrier_slot_3]) + lock_step_3);

  always_ff @(posedge clk) begin
    carrier_slot_1  <= fold_slot;
    carrier_eight_1 <= fold_eight;
    carrier_hold_1  <= fold_hold;
    closeness_1     <= folded[ANGLE_W-1] ? GAP_W'(ON_POINT) + GAP_W'(folded) :
                                           GAP_W'(ON_POINT) - GAP_W'(folded);

    carrier_slot_2  <= carrier_slot_1;
    carrier_eight_2 <= carrier_eight_1;
    carrier_hold_2  <= carrier_hold_1;
    lock_gap_2      <= closeness_1 - GAP_W'(lock_metric[carrier_slot_1]);

    carrier_slot_3  <= carrier_slot_2;
    carrier_eight_3 <= carrier_eight_2;
    carrier_hold_3  <= carrier_hold_2;
    lock_step_3     <= GAP_W'(((GAP_W + 1)'(lock_gap_2) + LOCK_HALF) >>> LOCK_METRIC_SHIFT);

    carrier_slot_4  <= carrier_slot_3;
    carrier_eight_4 <= carrier_eight_3;
    carrier_hold_4  <= carrier_hold_3;
    lock_next_4     <= lock_next;

    carrier_slot_5  <= carrier_slot_4;
    carrier_hold_5  <= carrier_hold_4;
    above_5         <= LEVEL_W'(lock_next_4) >= (carrier_eight_4 ? eight_set : four_set);
    below_5         <= LEVEL_W'(lock_next_4) < (carrier_eight_4 ? eight_clear : four_clear);
    near_5          <= LEVEL_W'(lock_next_4) >= four_near;
  end

  // ===========================================================================
  // State writes
  // ===========================================================================

  // A record with an interpolant part of twice the AGC output level or more,
  // four times for BPSK, leaves the timing metric, dwell and flag alone,
  // which keeps an AGC that is still settling on a burst from setting the flag
  always_ff @(posedge clk) begin
    if (timing_valid_5 && in_range_5) begin
      timing_metric[timing_slot_5] <= timing_next;
    end
    if (carrier_valid_3) begin
      lock_metric[carrier_slot_3] <= lock_next;
    end
    if (load_valid) begin
      timing_metric[load_slot] <= load_timing_metric;
      lock_metric[load_slot]   <= load_lock_metric;
    end
  end

  // The carrier flag changes after LOCK_DWELL successive records on the other
  // side of its level. A held record never counts.
  logic counts_5;

  assign counts_5 = !carrier_hold_5 && (carrier_flag[carrier_slot_5] ? below_5 : above_5);

  always_ff @(posedge clk) begin
    if (carrier_valid_5) begin
      if (!carrier_enable || !counts_5 || (dwell[carrier_slot_5] == DWELL_LAST)) begin
        dwell[carrier_slot_5] <= '0;
      end else begin
        dwell[carrier_slot_5] <= dwell[carrier_slot_5] + 1'b1;
      end
    end
    if (load_valid) begin
      dwell[load_slot] <= load_dwell;
    end
  end

  // A dwell under way and a metric at a quarter of the set level, kept apart
  // for the gear of the slot's next record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting  <= '0;
      near_flag <= '0;
    end else begin
      if (carrier_valid_5) begin
        counting[carrier_slot_5]  <= carrier_enable && counts_5 &&
                                     (dwell[carrier_slot_5] != DWELL_LAST);
        near_flag[carrier_slot_5] <= near_5;
      end
      if (load_valid) begin
        counting[load_slot]  <= (load_dwell != '0);
        near_flag[load_slot] <= LEVEL_W'(load_lock_metric) >= four_near;
      end
    end
  end

  // The timing flag sets on the first record at its level and clears after
  // LOCK_DWELL successive records below its clear level
  logic timing_above_6;
  logic timing_counts_6;
  logic timing_last_6;

  assign timing_above_6  = THRESHOLD_W'(timing_next_6) >= timing_set;
  assign timing_counts_6 = timing_flag[timing_slot_6] && (THRESHOLD_W'(timing_next_6) < timing_clear);
  assign timing_last_6   = timing_dwell[timing_slot_6] == DWELL_LAST;

  always_ff @(posedge clk) begin
    if (timing_valid_6 && (!timing_enable || in_range_6)) begin
      if (!timing_enable || !timing_counts_6 || timing_last_6) begin
        timing_dwell[timing_slot_6] <= '0;
      end else begin
        timing_dwell[timing_slot_6] <= timing_dwell[timing_slot_6] + 1'b1;
      end
    end
    if (load_valid) begin
      timing_dwell[load_slot] <= load_timing_dwell;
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
        end else if (!in_range_6) begin
          timing_flag[timing_slot_6] <= timing_flag[timing_slot_6];
        end else if (!timing_flag[timing_slot_6]) begin
          timing_flag[timing_slot_6] <= timing_above_6;
        end else if (timing_counts_6 && timing_last_6) begin
          timing_flag[timing_slot_6] <= 1'b0;
        end
      end
      if (carrier_valid_5) begin
        if (!carrier_enable) begin
          carrier_flag[carrier_slot_5] <= 1'b0;
        end else if (counts_5 && (dwell[carrier_slot_5] == DWELL_LAST)) begin
          carrier_flag[carrier_slot_5] <= !carrier_flag[carrier_slot_5];
        end
      end
      if (load_valid) begin
        timing_flag[load_slot]  <= load_timing_lock;
        carrier_flag[load_slot] <= load_carrier_lock;
      end
    end
  end

endmodule
