// =============================================================================
// gdc_timing.sv : timing NCO, Farrow interpolator and Gardner loop
// =============================================================================

module gdc_timing
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic [7:0]               kp_shift,
  input  logic [7:0]               ki_shift,

  // Step token, one clock after the visit
  input  logic                     step_valid,
  input  logic                     step_read,
  input  slot_t                    step_slot,
  input  logic [RATE_STEP_W-1:0]   rate_step,
  output logic [ENGINE_SLOTS-1:0]  hold,

  // Scaled sample of a reading step, six clocks after the visit
  input  agc_sample_t              scaled,

  // On-time interpolant, nineteen clocks after the visit
  output logic                     symbol_valid,
  output slot_t                    symbol_slot,
  output agc_sample_t              symbol,
  output agc_sample_t              symbol_middle,
  output symbol_meta_t             symbol_meta,

  // Timing flag and metric of the interpolant's slot as they stand
  input  logic                              timing_flag,
  input  logic signed [TIMING_METRIC_W-1:0] timing_metric,

  // Slot state load and store
  input  logic                     load_valid,
  input  slot_t                    load_slot,
  input  timing_state_t            load_state,
  input  slot_t                    store_slot,
  output timing_state_t            store_state
);

  localparam int STEP_W     = ETA_W + 1;
  localparam int DIFF_W     = ETA_W + 2;
  localparam int RECIP_W    = RATE_STEP_W + 2;
  localparam int ETA_HIGH_W = ETA_W - 7;
  localparam int MU_PROD_W  = ETA_HIGH_W + RECIP_W;
  localparam int GAP_W      = AGC_W + 1;
  localparam int TED_W      = 2 * AGC_W + 2;
  localparam int LOWER_W    = 9;
  localparam int PARTIAL_W  = AGC_W + GAP_W - LOWER_W + 1;
  localparam int ERROR_W    = 24;
  localparam int TED_SHIFT  = 4;
  localparam int SHIFT_W    = 8;

  localparam logic [RECIP_W-1:0] RECIP_BASE = RECIP_W'(3 << RATE_STEP_FRAC);
  localparam logic [MU_W-1:0]    MU_MAX     = MU_W'((1 << (MU_W - 1)) - 1);
  localparam int                 ONE        = 1 << 24;

  localparam logic signed [TIMING_METRIC_W-1:0] NUDGE_LEVEL = TIMING_METRIC_W'(TIMING_NUDGE_LEVEL);
  localparam logic [NUDGE_COUNT_W-1:0]          NUDGE_FIRST = NUDGE_COUNT_W'(TIMING_NUDGES);
  localparam logic signed [TIMING_W:0]          NUDGE_UP    = (TIMING_W + 1)'(TIMING_NUDGE);
  localparam logic signed [TIMING_W:0]          NUDGE_DOWN  = -(TIMING_W + 1)'(TIMING_NUDGE);

  // Interpolant delay from the window stage
  localparam int FARROW_DEPTH = STAGE_INTERPOLANT - STAGE_WINDOW;

  function automatic logic signed [TIMING_W-1:0] saturate_timing(
    input logic signed [ERROR_W+1:0] value
  );
    if (value > (ERROR_W + 2)'((1 << (TIMING_W - 1)) - 1)) begin
      return TIMING_W'((1 << (TIMING_W - 1)) - 1);
    end else if (value < -(ERROR_W + 2)'(1 << (TIMING_W - 1))) begin
      return TIMING_W'(-(1 << (TIMING_W - 1)));
    end
    return value[TIMING_W-1:0];
  endfunction

  // Round half up after a right shift by any amount, kept one bit short
  function automatic logic signed [ERROR_W:0] half_shift(
    input logic signed [ERROR_W-1:0] value,
    input logic [SHIFT_W-1:0]        shift
  );
    if (shift == '0) begin
      return {value, 1'b0};
    end
    return (ERROR_W + 1)'(value) >>> (shift - 1'b1);
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [ETA_W-1:0]              eta [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]       parity;
  logic [SEQUENCE_W-1:0]         sequence_number [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]       restart_pending;
  logic signed [TIMING_W-1:0]    integral [ENGINE_SLOTS];
  logic signed [TIMING_W-1:0]    control [ENGINE_SLOTS];
  logic [NUDGE_COUNT_W-1:0]      nudges [ENGINE_SLOTS];
  logic [ENGINE_SLOTS-1:0]       nudge_down;
  logic [ENGINE_SLOTS-1:0]       skip_seen;
  logic [ENGINE_SLOTS-1:0]       stuff_seen;
  agc_sample_t [WINDOW_TAPS-1:0] window [ENGINE_SLOTS];
  agc_sample_t                   middle [ENGINE_SLOTS];
  agc_sample_t                   previous [ENGINE_SLOTS];

  always_comb begin
    store_state.eta             = eta[store_slot];
    store_state.hold            = hold[store_slot];
    store_state.parity          = parity[store_slot];
    store_state.sequence_number = sequence_number[store_slot];
    store_state.restart_pending = restart_pending[store_slot];
    store_state.integral        = integral[store_slot];
    store_state.control         = control[store_slot];
    store_state.nudges          = nudges[store_slot];
    store_state.nudge_down      = nudge_down[store_slot];
    store_state.skip_seen       = skip_seen[store_slot];
    store_state.stuff_seen      = stuff_seen[store_slot];
    store_state.window          = window[store_slot];
    store_state.middle          = middle[store_slot];
    store_state.previous        = previous[store_slot];
  end

  // ===========================================================================
  // NCO step size and reciprocal
  // ===========================================================================

  logic                      step_2;
  logic                      read_2;
  slot_t                     slot_2;
  logic signed [STEP_W-1:0]  step_size_2;
  logic [ETA_W-1:0]          eta_2;
  logic [RECIP_W-1:0]        reciprocal_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_2 <= 1'b0;
    end else begin
      step_2 <= step_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_2       <= step_read;
    slot_2       <= step_slot;
    step_size_2  <= $signed({2'b00, rate_step, 5'b0_0000}) + STEP_W'(control[step_slot]);
    eta_2        <= eta[step_slot];
    reciprocal_2 <= RECIP_BASE - {1'b0, rate_step, 1'b0};
  end

  // ===========================================================================
  // NCO difference and fraction product
  // ===========================================================================

  logic                        step_3;
  logic                        read_3;
  slot_t                       slot_3;
  logic [ETA_W-1:0]            eta_3;
  logic signed [DIFF_W-1:0]    difference_3;
  logic [MU_PROD_W-19:0]       mu_product_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_3 <= 1'b0;
    end else begin
      step_3 <= step_2;
    end
  end

  always_ff @(posedge clk) begin
    read_3       <= read_2;
    slot_3       <= slot_2;
    eta_3        <= eta_2;
    difference_3 <= $signed({2'b00, eta_2}) - DIFF_W'(step_size_2);
    mu_product_3 <= (MU_PROD_W - 18)'(
        (MU_PROD_W'(eta_2[ETA_W-1:7]) * MU_PROD_W'(reciprocal_2)) >> 18);
  end

  // ===========================================================================
  // NCO decision
  // ===========================================================================

  logic                     interpolate;
  logic                     stuff;
  logic                     on_time;
  logic signed [DIFF_W-1:0] next_difference;
  logic [ETA_W-1:0]         next_eta;
  logic [MU_PROD_W-19:0]    mu_rounded;
  symbol_meta_t             meta;

  assign interpolate     = difference_3 < 0;
  assign next_difference = difference_3 + DIFF_W'(ONE);
  assign stuff           = interpolate && (next_difference < 0);
  assign on_time         = interpolate && parity[slot_3];
  assign mu_rounded      = (MU_PROD_W - 18)'(mu_product_3[MU_PROD_W-19:1]) +
                           (MU_PROD_W - 18)'(mu_product_3[0]);

  always_comb begin
    if (!interpolate) begin
      next_eta = difference_3[ETA_W-1:0];
    end else if (stuff) begin
      next_eta = eta_3 + ETA_W'(ONE);
    end else begin
      next_eta = next_difference[ETA_W-1:0];
    end
  end

  always_comb begin
    meta.sequence_number = sequence_number[slot_3];
    meta.restart         = restart_pending[slot_3];
    meta.skip            = skip_seen[slot_3];
    meta.stuff           = stuff_seen[slot_3] || stuff;
  end

  // ===========================================================================
  // Control state writes
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold            <= '0;
      parity          <= '0;
      restart_pending <= '0;
      skip_seen       <= '0;
      stuff_seen      <= '0;
    end else begin
      if (step_3) begin
        hold[slot_3] <= stuff;
        if (interpolate) begin
          parity[slot_3] <= !parity[slot_3];
        end
        if (on_time) begin
          restart_pending[slot_3] <= 1'b0;
          skip_seen[slot_3]       <= 1'b0;
          stuff_seen[slot_3]      <= 1'b0;
        end else begin
          skip_seen[slot_3]  <= skip_seen[slot_3] || !interpolate;
          stuff_seen[slot_3] <= stuff_seen[slot_3] || stuff;
        end
      end
      if (load_valid) begin
        hold[load_slot]            <= load_state.hold;
        parity[load_slot]          <= load_state.parity;
        restart_pending[load_slot] <= load_state.restart_pending;
        skip_seen[load_slot]       <= load_state.skip_seen;
        stuff_seen[load_slot]      <= load_state.stuff_seen;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_3) begin
      eta[slot_3] <= next_eta;
      if (on_time) begin
        sequence_number[slot_3] <= sequence_number[slot_3] + 1'b1;
      end
    end
    if (load_valid) begin
      eta[load_slot]             <= load_state.eta;
      sequence_number[load_slot] <= load_state.sequence_number;
    end
  end

  // ===========================================================================
  // Token to the window stage
  // ===========================================================================

  logic            read_4;
  logic            read_5;
  logic            read_6;
  logic            step_4;
  logic            step_5;
  logic            step_6;
  slot_t           slot_4;
  slot_t           slot_5;
  slot_t           slot_6;
  logic            interpolate_4;
  logic            interpolate_5;
  logic            interpolate_6;
  logic            on_time_4;
  logic            on_time_5;
  logic            on_time_6;
  logic [MU_W-1:0] mu_4;
  logic [MU_W-1:0] mu_5;
  logic [MU_W-1:0] mu_6;
  symbol_meta_t    meta_4;
  symbol_meta_t    meta_5;
  symbol_meta_t    meta_6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_4 <= 1'b0;
      step_5 <= 1'b0;
      step_6 <= 1'b0;
    end else begin
      step_4 <= step_3;
      step_5 <= step_4;
      step_6 <= step_5;
    end
  end

  always_ff @(posedge clk) begin
    read_4        <= read_3;
    slot_4        <= slot_3;
    interpolate_4 <= interpolate;
    on_time_4     <= on_time;
    mu_4          <= (mu_rounded > (MU_PROD_W - 18)'(MU_MAX)) ? MU_MAX : mu_rounded[MU_W-1:0];
    meta_4        <= meta;
    read_5        <= read_4;
    slot_5        <= slot_4;
    interpolate_5 <= interpolate_4;
    on_time_5     <= on_time_4;
    mu_5          <= mu_4;
    meta_5        <= meta_4;
    read_6        <= read_5;
    slot_6        <= slot_5;
    interpolate_6 <= interpolate_5;
    on_time_6     <= on_time_5;
    mu_6          <= mu_5;
    meta_6        <= meta_5;
  end

  // ===========================================================================
  // Window and interpolator
  // ===========================================================================

  agc_sample_t [WINDOW_TAPS-1:0] window_old;
  agc_sample_t [WINDOW_TAPS-1:0] window_new;
  agc_sample_t                   interpolant;

  assign window_old = window[slot_6];
  assign window_new = read_6 ? {scaled, window_old[WINDOW_TAPS-1:1]} : window_old;

  always_ff @(posedge clk) begin
    if (step_6 && read_6) begin
      window[slot_6] <= window_new;
    end
    if (load_valid) begin
      window[load_slot] <= load_state.window;
    end
  end

  gdc_farrow u_farrow_re (
    .clk (clk),
    .a   (window_new[0].re),
    .b   (window_new[1].re),
    .c   (window_new[2].re),
    .d   (window_new[3].re),
    .mu  (mu_6),
    .q   (interpolant.re)
  );

  gdc_farrow u_farrow_im (
    .clk (clk),
    .a   (window_new[0].im),
    .b   (window_new[1].im),
    .c   (window_new[2].im),
    .d   (window_new[3].im),
    .mu  (mu_6),
    .q   (interpolant.im)
  );

  // ===========================================================================
  // Token through the interpolator
  // ===========================================================================

  logic         interpolate_line [FARROW_DEPTH];
  logic         on_time_line [FARROW_DEPTH];
  slot_t        slot_line [FARROW_DEPTH];
  symbol_meta_t meta_line [FARROW_DEPTH];
  logic         interpolate_19;
  logic         on_time_19;
  slot_t        slot_19;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < FARROW_DEPTH; stage++) begin
        interpolate_line[stage] <= 1'b0;
      end
    end else begin
      interpolate_line[0] <= step_6 && interpolate_6;
      for (int stage = 1; stage < FARROW_DEPTH; stage++) begin
        interpolate_line[stage] <= interpolate_line[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    on_time_line[0] <= on_time_6;
    slot_line[0]    <= slot_6;
    meta_line[0]    <= meta_6;
    for (int stage = 1; stage < FARROW_DEPTH; stage++) begin
      on_time_line[stage] <= on_time_line[stage-1];
      slot_line[stage]    <= slot_line[stage-1];
      meta_line[stage]    <= meta_line[stage-1];
    end
  end

  assign interpolate_19 = interpolate_line[FARROW_DEPTH-1];
  assign on_time_19     = on_time_line[FARROW_DEPTH-1];
  assign slot_19        = slot_line[FARROW_DEPTH-1];

  assign symbol_valid  = interpolate_19 && on_time_19;
  assign symbol_slot   = slot_19;
  assign symbol        = interpolant;
  assign symbol_middle = middle[slot_19];
  assign symbol_meta   = meta_line[FARROW_DEPTH-1];

  // ===========================================================================
  // Gardner detector
  // ===========================================================================

  agc_sample_t             reference;
  logic                    detect_20;
  slot_t                   slot_20;
  logic signed [GAP_W-1:0] gap_re_20;
  logic signed [GAP_W-1:0] gap_im_20;
  agc_sample_t             middle_20;

  assign reference = previous[slot_19];

  always_ff @(posedge clk) begin
    if (interpolate_19 && !on_time_19) begin
      middle[slot_19] <= interpolant;
    end
    if (symbol_valid) begin
      previous[slot_19] <= interpolant;
    end
    if (load_valid) begin
      middle[load_slot]   <= load_state.middle;
      previous[load_slot] <= load_state.previous;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_20 <= 1'b0;
    end else begin
      detect_20 <= symbol_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_20   <= slot_19;
    gap_re_20 <= GAP_W'(interpolant.re) - GAP_W'(reference.re);
    gap_im_20 <= GAP_W'(interpolant.im) - GAP_W'(reference.im);
    middle_20 <= middle[slot_19];
  end

  logic                        detect_21;
  slot_t                       slot_21;
  logic signed [PARTIAL_W-1:0] upper_re_21;
  logic signed [PARTIAL_W-1:0] lower_re_21;
  logic signed [PARTIAL_W-1:0] upper_im_21;
  logic signed [PARTIAL_W-1:0] lower_im_21;
  logic                        detect_22;
  slot_t                       slot_22;
  logic signed [TED_W-1:0]     term_re_22;
  logic signed [TED_W-1:0]     term_im_22;
  logic                        detect_23;
  slot_t                       slot_23;
  logic signed [TED_W-1:0]     detector_23;
  logic                        detect_24;
  slot_t                       slot_24;
  logic signed [ERROR_W-1:0]   error_24;
  logic signed [TED_W-1:0]     detector_rounded;

  assign detector_rounded = (detector_23 + TED_W'(1 << (TED_SHIFT - 1))) >>> TED_SHIFT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_21 <= 1'b0;
      detect_22 <= 1'b0;
      detect_23 <= 1'b0;
      detect_24 <= 1'b0;
    end else begin
      detect_21 <= detect_20;
      detect_22 <= detect_21;
      detect_23 <= detect_22;
      detect_24 <= detect_23;
    end
  end

  // The product takes two clocks, as a signed upper and an unsigned lower
  // part of the gap
  always_ff @(posedge clk) begin
    slot_21     <= slot_20;
    upper_re_21 <= PARTIAL_W'(middle_20.re) * PARTIAL_W'(gap_re_20 >>> LOWER_W);
    lower_re_21 <= PARTIAL_W'(middle_20.re) * $signed(PARTIAL_W'(gap_re_20[LOWER_W-1:0]));
    upper_im_21 <= PARTIAL_W'(middle_20.im) * PARTIAL_W'(gap_im_20 >>> LOWER_W);
    lower_im_21 <= PARTIAL_W'(middle_20.im) * $signed(PARTIAL_W'(gap_im_20[LOWER_W-1:0]));
    slot_22     <= slot_21;
    term_re_22  <= (TED_W'(upper_re_21) <<< LOWER_W) + TED_W'(lower_re_21);
    term_im_22  <= (TED_W'(upper_im_21) <<< LOWER_W) + TED_W'(lower_im_21);
    slot_23     <= slot_22;
    detector_23 <= term_re_22 + term_im_22;
    slot_24     <= slot_23;
    if (detector_rounded > TED_W'((1 << (ERROR_W - 1)) - 1)) begin
      error_24 <= ERROR_W'((1 << (ERROR_W - 1)) - 1);
    end else if (detector_rounded < -TED_W'(1 << (ERROR_W - 1))) begin
      error_24 <= ERROR_W'(-(1 << (ERROR_W - 1)));
    end else begin
      error_24 <= detector_rounded[ERROR_W-1:0];
    end
  end

  // ===========================================================================
  // Nudge
  // ===========================================================================

  logic                     wanted_20;
  logic                     wanted_21;
  logic                     wanted_22;
  logic                     wanted_23;
  logic                     wanted_24;
  logic                     nudge;
  logic                     direction;
  logic                     nudge_25;
  logic                     nudge_down_25;
  logic signed [TIMING_W:0] nudge_term_26;

  // The first nudge after a restart takes the integrator's sign, and the
  // others keep it, so that a loop near the unstable zero is pushed one way
  assign nudge     = wanted_24 && (nudges[slot_24] != '0);
  assign direction = (nudges[slot_24] == NUDGE_FIRST) ? integral[slot_24][TIMING_W-1] :
                                                       nudge_down[slot_24];

  always_ff @(posedge clk) begin
    wanted_20     <= !timing_flag && (timing_metric < NUDGE_LEVEL);
    wanted_21     <= wanted_20;
    wanted_22     <= wanted_21;
    wanted_23     <= wanted_22;
    wanted_24     <= wanted_23;
    nudge_25      <= nudge;
    nudge_down_25 <= direction;
    if (!nudge_25) begin
      nudge_term_26 <= '0;
    end else begin
      nudge_term_26 <= nudge_down_25 ? NUDGE_DOWN : NUDGE_UP;
    end
  end

  always_ff @(posedge clk) begin
    if (detect_24 && nudge) begin
      nudges[slot_24]     <= nudges[slot_24] - 1'b1;
      nudge_down[slot_24] <= direction;
    end
    if (load_valid) begin
      nudges[load_slot]     <= load_state.nudges;
      nudge_down[load_slot] <= load_state.nudge_down;
    end
  end

  // ===========================================================================
  // Proportional-integral filter
  // ===========================================================================

  logic                       detect_25;
  slot_t                      slot_25;
  logic signed [ERROR_W:0]    half_integral_25;
  logic signed [ERROR_W:0]    half_proportional_25;
  logic                       round_integral_25;
  logic                       round_proportional_25;
  logic                       detect_26;
  slot_t                      slot_26;
  logic signed [TIMING_W-1:0] integral_term_26;
  logic signed [TIMING_W-1:0] proportional_term_26;
  logic                       detect_27;
  slot_t                      slot_27;
  logic signed [TIMING_W-1:0] integral_27;
  logic signed [TIMING_W:0]   proportional_27;
  logic signed [TIMING_W-1:0] next_integral;
  logic signed [TIMING_W-1:0] next_control;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      detect_25 <= 1'b0;
      detect_26 <= 1'b0;
      detect_27 <= 1'b0;
    end else begin
      detect_25 <= detect_24;
      detect_26 <= detect_25;
      detect_27 <= detect_26;
    end
  end

  always_ff @(posedge clk) begin
    slot_25               <= slot_24;
    half_integral_25      <= half_shift(error_24, ki_shift);
    half_proportional_25  <= half_shift(error_24, kp_shift);
    round_integral_25     <= (ki_shift != '0);
    round_proportional_25 <= (kp_shift != '0);
    slot_26               <= slot_25;
    integral_term_26      <= saturate_timing((ERROR_W + 2)'(
        (half_integral_25 + $signed((ERROR_W + 1)'(round_integral_25))) >>> 1));
    proportional_term_26  <= saturate_timing((ERROR_W + 2)'(
        (half_proportional_25 + $signed((ERROR_W + 1)'(round_proportional_25))) >>> 1));
    slot_27               <= slot_26;
    integral_27           <= next_integral;
    proportional_27       <= (TIMING_W + 1)'(proportional_term_26) + nudge_term_26;
  end

  assign next_integral = saturate_timing((ERROR_W + 2)'(integral[slot_26]) +
                                         (ERROR_W + 2)'(integral_term_26));
  assign next_control  = saturate_timing((ERROR_W + 2)'(integral_27) +
                                         (ERROR_W + 2)'(proportional_27));

  // The output is written at clock 27, after the next step's NCO read at clock
  // 17 and before the one after it at clock 33, so the NCO sees it two steps
  // after its interpolant
  always_ff @(posedge clk) begin
    if (detect_26) begin
      integral[slot_26] <= next_integral;
    end
    if (detect_27) begin
      control[slot_27] <= next_control;
    end
    if (load_valid) begin
      integral[load_slot] <= load_state.integral;
      control[load_slot]  <= load_state.control;
    end
  end

endmodule
