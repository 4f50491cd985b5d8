// =============================================================================
// gdc_carrier.sv : derotation and decision-directed carrier loop
// =============================================================================

module gdc_carrier
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic [7:0]                kp_shift,
  input  logic [7:0]                ki_shift,

  // On-time interpolant
  input  logic                      symbol_valid,
  input  slot_t                     symbol_slot,
  input  agc_sample_t               symbol,
  input  symbol_meta_t              symbol_meta,

  // Soft symbol, ten clocks later
  output logic                      soft_valid,
  output slot_t                     soft_slot,
  output logic signed [SOFT_W-1:0]  soft_i,
  output logic signed [SOFT_W-1:0]  soft_q,
  output symbol_meta_t              soft_meta,

  // Slot state load and store
  input  logic                      load_valid,
  input  slot_t                     load_slot,
  input  carrier_state_t            load_state,
  input  slot_t                     store_slot,
  output carrier_state_t            store_state
);

  localparam int PRODUCT_W    = AGC_W + SINCOS_W;
  localparam int SUM_W        = PRODUCT_W + 1;
  localparam int DETECT_W     = AGC_W + 2;
  localparam int SCALED_W     = DETECT_W + 12;
  localparam int SHIFT_W      = 8;
  localparam int ROTATE_SHIFT = SINCOS_W - 1;
  localparam int SOFT_SHIFT   = 2;

  function automatic logic signed [AGC_W-1:0] derotated(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 << (ROTATE_SHIFT - 1))) >>> ROTATE_SHIFT;
    if (rounded > SUM_W'((1 << (AGC_W - 1)) - 1)) begin
      return AGC_W'((1 << (AGC_W - 1)) - 1);
    end else if (rounded < -SUM_W'(1 << (AGC_W - 1))) begin
      return AGC_W'(-(1 << (AGC_W - 1)));
    end
    return rounded[AGC_W-1:0];
  endfunction

  function automatic logic signed [SOFT_W-1:0] soft_value(input logic signed [AGC_W-1:0] value);
    logic signed [AGC_W:0] rounded;
    rounded = ((AGC_W + 1)'(value) + (AGC_W + 1)'(1 << (SOFT_SHIFT - 1))) >>> SOFT_SHIFT;
    if (rounded > (AGC_W + 1)'((1 << (SOFT_W - 1)) - 1)) begin
      return SOFT_W'((1 << (SOFT_W - 1)) - 1);
    end
    return rounded[SOFT_W-1:0];
  endfunction

  function automatic logic signed [SCALED_W:0] half_shift(
    input logic signed [SCALED_W-1:0] value,
    input logic [SHIFT_W-1:0]         shift
  );
    if (shift == '0) begin
      return {value, 1'b0};
    end
    return (SCALED_W + 1)'(value) >>> (shift - 1'b1);
  endfunction

  function automatic logic signed [CARRIER_W-1:0] saturate_carrier(
    input logic signed [SCALED_W+1:0] value
  );
    if (value > (SCALED_W + 2)'((1 << (CARRIER_W - 1)) - 1)) begin
      return CARRIER_W'((1 << (CARRIER_W - 1)) - 1);
    end else if (value < -(SCALED_W + 2)'(1 << (CARRIER_W - 1))) begin
      return CARRIER_W'(-(1 << (CARRIER_W - 1)));
    end
    return value[CARRIER_W-1:0];
  endfunction

  // ===========================================================================
  // Slot state
  // ===========================================================================

  logic [CARRIER_W-1:0]        phase [ENGINE_SLOTS];
  logic signed [CARRIER_W-1:0] frequency [ENGINE_SLOTS];

  assign store_state.phase     = phase[store_slot];
  assign store_state.frequency = frequency[store_slot];

  // ===========================================================================
  // Sine and cosine of the carrier phase
  // ===========================================================================

  logic signed [SINCOS_W-1:0] sine;
  logic signed [SINCOS_W-1:0] cosine;
  logic                       valid_line [SINCOS_LATENCY];
  slot_t                      slot_line [SINCOS_LATENCY];
  agc_sample_t                symbol_line [SINCOS_LATENCY];
  symbol_meta_t               meta_line [SINCOS_LATENCY];

  gdc_sincos u_sincos (
    .clk   (clk),
    .phase (phase[symbol_slot]),
    .sin   (sine),
    .cos   (cosine)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < SINCOS_LATENCY; stage++) begin
        valid_line[stage] <= 1'b0;
      end
    end else begin
      valid_line[0] <= symbol_valid;
      for (int stage = 1; stage < SINCOS_LATENCY; stage++) begin
        valid_line[stage] <= valid_line[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_line[0]   <= symbol_slot;
    symbol_line[0] <= symbol;
    meta_line[0]   <= symbol_meta;
    for (int stage = 1; stage < SINCOS_LATENCY; stage++) begin
      slot_line[stage]   <= slot_line[stage-1];
      symbol_line[stage] <= symbol_line[stage-1];
      meta_line[stage]   <= meta_line[stage-1];
    end
  end

  // ===========================================================================
  // Derotation
  // ===========================================================================

  logic                        valid_7;
  slot_t                       slot_7;
  symbol_meta_t                meta_7;
  logic signed [PRODUCT_W-1:0] re_cos_7;
  logic signed [PRODUCT_W-1:0] im_sin_7;
  logic signed [PRODUCT_W-1:0] im_cos_7;
  logic signed [PRODUCT_W-1:0] re_sin_7;
  logic                        valid_8;
  slot_t                       slot_8;
  symbol_meta_t                meta_8;
  logic signed [SUM_W-1:0]     sum_re_8;
  logic signed [SUM_W-1:0]     sum_im_8;
  logic                        valid_9;
  slot_t                       slot_9;
  symbol_meta_t                meta_9;
  agc_sample_t                 rotated_9;
  agc_sample_t                 delayed;

  assign delayed = symbol_line[SINCOS_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_7 <= 1'b0;
      valid_8 <= 1'b0;
      valid_9 <= 1'b0;
    end else begin
      valid_7 <= valid_line[SINCOS_LATENCY-1];
      valid_8 <= valid_7;
      valid_9 <= valid_8;
    end
  end

  always_ff @(posedge clk) begin
    slot_7      <= slot_line[SINCOS_LATENCY-1];
    meta_7      <= meta_line[SINCOS_LATENCY-1];
    re_cos_7    <= PRODUCT_W'(delayed.re) * PRODUCT_W'(cosine);
    im_sin_7    <= PRODUCT_W'(delayed.im) * PRODUCT_W'(sine);
    im_cos_7    <= PRODUCT_W'(delayed.im) * PRODUCT_W'(cosine);
    re_sin_7    <= PRODUCT_W'(delayed.re) * PRODUCT_W'(sine);
    slot_8      <= slot_7;
    meta_8      <= meta_7;
    sum_re_8    <= SUM_W'(re_cos_7) + SUM_W'(im_sin_7);
    sum_im_8    <= SUM_W'(im_cos_7) - SUM_W'(re_sin_7);
    slot_9      <= slot_8;
    meta_9      <= meta_8;
    rotated_9.re <= derotated(sum_re_8);
    rotated_9.im <= derotated(sum_im_8);
  end

  // ===========================================================================
  // QPSK decision and phase error
  // ===========================================================================

  logic signed [DETECT_W-1:0] cross_im_10;
  logic signed [DETECT_W-1:0] cross_re_10;
  logic                       valid_11;
  slot_t                      slot_11;
  logic signed [DETECT_W-1:0] error_11;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_valid <= 1'b0;
      valid_11   <= 1'b0;
    end else begin
      soft_valid <= valid_9;
      valid_11   <= soft_valid;
    end
  end

  always_ff @(posedge clk) begin
    soft_slot   <= slot_9;
    soft_meta   <= meta_9;
    soft_i      <= soft_value(rotated_9.re);
    soft_q      <= soft_value(rotated_9.im);
    cross_im_10 <= rotated_9.re[AGC_W-1] ? -DETECT_W'(rotated_9.im) : DETECT_W'(rotated_9.im);
    cross_re_10 <= rotated_9.im[AGC_W-1] ? -DETECT_W'(rotated_9.re) : DETECT_W'(rotated_9.re);
    slot_11     <= soft_slot;
    error_11    <= cross_im_10 - cross_re_10;
  end

  // ===========================================================================
  // Second-order loop filter
  // ===========================================================================

  logic                       valid_12;
  slot_t                      slot_12;
  logic signed [SCALED_W:0]   half_integral_12;
  logic signed [SCALED_W:0]   half_proportional_12;
  logic                       round_integral_12;
  logic                       round_proportional_12;
  logic                       valid_13;
  slot_t                      slot_13;
  logic signed [CARRIER_W-1:0] integral_term_13;
  logic signed [CARRIER_W-1:0] proportional_term_13;
  logic                       valid_14;
  slot_t                      slot_14;
  logic signed [CARRIER_W-1:0] frequency_14;
  logic signed [CARRIER_W-1:0] proportional_14;
  logic signed [SCALED_W-1:0] scaled_error;
  logic signed [CARRIER_W-1:0] next_frequency;
  logic [CARRIER_W-1:0]        next_phase;

  assign scaled_error = {error_11, 12'h000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_12 <= 1'b0;
      valid_13 <= 1'b0;
      valid_14 <= 1'b0;
    end else begin
      valid_12 <= valid_11;
      valid_13 <= valid_12;
      valid_14 <= valid_13;
    end
  end

  always_ff @(posedge clk) begin
    slot_12               <= slot_11;
    half_integral_12      <= half_shift(scaled_error, ki_shift);
    half_proportional_12  <= half_shift(scaled_error, kp_shift);
    round_integral_12     <= (ki_shift != '0);
    round_proportional_12 <= (kp_shift != '0);
    slot_13               <= slot_12;
    integral_term_13      <= saturate_carrier((SCALED_W + 2)'(
        (half_integral_12 + $signed((SCALED_W + 1)'(round_integral_12))) >>> 1));
    proportional_term_13  <= saturate_carrier((SCALED_W + 2)'(
        (half_proportional_12 + $signed((SCALED_W + 1)'(round_proportional_12))) >>> 1));
    slot_14               <= slot_13;
    frequency_14          <= next_frequency;
    proportional_14       <= proportional_term_13;
  end

  assign next_frequency = saturate_carrier((SCALED_W + 2)'(frequency[slot_13]) +
                                           (SCALED_W + 2)'(integral_term_13));
  assign next_phase     = phase[slot_14] + frequency_14 + proportional_14;

  always_ff @(posedge clk) begin
    if (valid_13) begin
      frequency[slot_13] <= next_frequency;
    end
    if (valid_14) begin
      phase[slot_14] <= next_phase;
    end
    if (load_valid) begin
      frequency[load_slot] <= load_state.frequency;
      phase[load_slot]     <= load_state.phase;
    end
  end

endmodule
