// =============================================================================
// gdc_agc.sv : log-domain AGC of the symbol engine
// =============================================================================

module gdc_agc
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic [LOG_W-1:0]          reference,
  input  logic [7:0]                shift,

  // Sample read from the buffer, three clocks after the visit
  input  logic                      sample_valid,
  input  slot_t                     sample_slot,
  input  cond_sample_t              sample,

  // Scaled sample, six clocks after the visit
  output agc_sample_t               scaled,

  // Slot state load and store
  input  logic                      load_valid,
  input  slot_t                     load_slot,
  input  logic signed [GAIN_W-1:0]  load_gain,
  input  slot_t                     store_slot,
  output logic signed [GAIN_W-1:0]  store_gain
);

  localparam int GAIN_FRAC    = 16;
  localparam int MANTISSA_W   = GAIN_FRAC + 1;
  localparam int PRODUCT_W    = COND_W + MANTISSA_W + 1;
  localparam int PRESHIFT_W   = PRODUCT_W + 16;
  localparam int SQUARE_W     = 2 * COND_W - 1;
  localparam int POWER_W      = 2 * COND_W;
  localparam int LEADING_W    = $clog2(POWER_W);
  localparam int LOG_FRAC     = 10;
  localparam int TOTAL_W      = GAIN_W - 4;
  localparam int ERROR_W      = 14;
  localparam int STEP_W       = ERROR_W + 5;
  localparam int SHIFT_W      = 8;

  localparam logic signed [ERROR_W-1:0] ERROR_MAX = ERROR_W'(8191);
  localparam logic signed [ERROR_W-1:0] ERROR_MIN = -ERROR_W'(8192);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic signed [AGC_W-1:0] saturate_sample(
    input logic signed [PRESHIFT_W-1:0] value
  );
    if (value > PRESHIFT_W'((1 << (AGC_W - 1)) - 1)) begin
      return AGC_W'((1 << (AGC_W - 1)) - 1);
    end else if (value < -PRESHIFT_W'(1 << (AGC_W - 1))) begin
      return AGC_W'(-(1 << (AGC_W - 1)));
    end
    return value[AGC_W-1:0];
  endfunction

  // Twice the left-shifted product, or the product shifted right one short
  function automatic logic signed [PRESHIFT_W-1:0] preshift(
    input logic signed [PRODUCT_W-1:0] product,
    input logic signed [SHIFT_W-1:0]   amount
  );
    if (amount >= 1) begin
      return PRESHIFT_W'(product) >>> (amount - 1);
    end
    return PRESHIFT_W'(product) <<< (1 - amount);
  endfunction

  function automatic logic [LEADING_W-1:0] leading_one(input logic [POWER_W-1:0] value);
    logic [LEADING_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) begin
        position = LEADING_W'(bit_index);
      end
    end
    return position;
  endfunction

  // ===========================================================================
  // Gain per slot
  // ===========================================================================

  logic signed [GAIN_W-1:0] gain [ENGINE_SLOTS];
  logic                     update_valid;
  slot_t                    update_slot;
  logic signed [GAIN_W-1:0] update_gain;

  always_ff @(posedge clk) begin
    if (update_valid) begin
      gain[update_slot] <= update_gain;
    end
    if (load_valid) begin
      gain[load_slot] <= load_gain;
    end
  end

  assign store_gain = gain[store_slot];

  // ===========================================================================
  // Antilog mantissa, products and squares
  // ===========================================================================

  logic signed [GAIN_W-1:0]    sample_gain;
  logic [MANTISSA_W-1:0]       mantissa;
  logic                        valid_1;
  slot_t                       slot_1;
  logic signed [PRODUCT_W-1:0] product_re_1;
  logic signed [PRODUCT_W-1:0] product_im_1;
  logic signed [SHIFT_W-1:0]   shift_1;
  logic [SQUARE_W-1:0]         square_re_1;
  logic [SQUARE_W-1:0]         square_im_1;

  assign sample_gain = gain[sample_slot];
  assign mantissa    = {1'b1, sample_gain[GAIN_FRAC-1:0]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= sample_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_1       <= sample_slot;
    product_re_1 <= PRODUCT_W'(sample.re) * $signed({1'b0, mantissa});
    product_im_1 <= PRODUCT_W'(sample.im) * $signed({1'b0, mantissa});
    shift_1      <= SHIFT_W'(GAIN_FRAC) - SHIFT_W'(sample_gain >>> GAIN_FRAC);
    square_re_1  <= SQUARE_W'($signed(SQUARE_W'(sample.re)) * $signed(SQUARE_W'(sample.re)));
    square_im_1  <= SQUARE_W'($signed(SQUARE_W'(sample.im)) * $signed(SQUARE_W'(sample.im)));
  end

  // ===========================================================================
  // Power and scaling shift
  // ===========================================================================

  logic                         valid_2;
  slot_t                        slot_2;
  logic [POWER_W-1:0]           power_2;
  logic signed [PRESHIFT_W-1:0] preshift_re_2;
  logic signed [PRESHIFT_W-1:0] preshift_im_2;
  logic                         round_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    slot_2        <= slot_1;
    power_2       <= POWER_W'(square_re_1) + POWER_W'(square_im_1);
    preshift_re_2 <= preshift(product_re_1, shift_1);
    preshift_im_2 <= preshift(product_im_1, shift_1);
    round_2       <= (shift_1 >= 1);
  end

  // ===========================================================================
  // Scaled sample and leading one
  // ===========================================================================

  logic                 valid_3;
  slot_t                slot_3;
  logic [POWER_W-1:0]   power_3;
  logic [LEADING_W-1:0] leading_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    slot_3    <= slot_2;
    power_3   <= power_2;
    leading_3 <= leading_one(power_2);
    scaled.re <= saturate_sample((preshift_re_2 + $signed(PRESHIFT_W'(round_2))) >>> 1);
    scaled.im <= saturate_sample((preshift_im_2 + $signed(PRESHIFT_W'(round_2))) >>> 1);
  end

  // ===========================================================================
  // Mitchell logarithm
  // ===========================================================================

  logic               valid_4;
  slot_t              slot_4;
  logic [LOG_W-1:0]    log_power_4;
  logic [LOG_FRAC-1:0] fraction;

  // The ten bits below the leading one
  assign fraction = LOG_FRAC'((power_3 << (LEADING_W'(POWER_W - 1) - leading_3))
                              >> (POWER_W - 1 - LOG_FRAC));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_4 <= 1'b0;
    end else begin
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    slot_4 <= slot_3;
    if (power_3 == '0) begin
      log_power_4 <= '0;
    end else begin
      log_power_4 <= (LOG_W'(leading_3) << LOG_FRAC) | LOG_W'(fraction);
    end
  end

  // ===========================================================================
  // Error against the reference
  // ===========================================================================

  logic                      valid_5;
  slot_t                     slot_5;
  logic signed [TOTAL_W-1:0] total_5;
  logic                      valid_6;
  slot_t                     slot_6;
  logic signed [ERROR_W-1:0] error_6;
  logic signed [TOTAL_W-1:0] difference;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_5 <= 1'b0;
      valid_6 <= 1'b0;
    end else begin
      valid_5 <= valid_4;
      valid_6 <= valid_5;
    end
  end

  assign difference = $signed({2'b00, reference}) - total_5;

  always_ff @(posedge clk) begin
    slot_5  <= slot_4;
    total_5 <= $signed({2'b00, log_power_4}) + TOTAL_W'(gain[slot_4] >>> 5);
    slot_6  <= slot_5;
    if (difference > TOTAL_W'(ERROR_MAX)) begin
      error_6 <= ERROR_MAX;
    end else if (difference < TOTAL_W'(ERROR_MIN)) begin
      error_6 <= ERROR_MIN;
    end else begin
      error_6 <= difference[ERROR_W-1:0];
    end
  end

  // ===========================================================================
  // Loop gain and gain update
  // ===========================================================================

  logic                     valid_7;
  slot_t                    slot_7;
  logic signed [STEP_W:0]   half_step_7;
  logic                     round_7;
  logic                     valid_8;
  slot_t                    slot_8;
  logic signed [STEP_W:0]   step_8;
  logic signed [STEP_W-1:0] scaled_error;
  logic signed [GAIN_W:0]   gain_sum;

  assign scaled_error = {error_6, 5'b0_0000};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_7 <= 1'b0;
      valid_8 <= 1'b0;
    end else begin
      valid_7 <= valid_6;
      valid_8 <= valid_7;
    end
  end

  always_ff @(posedge clk) begin
    slot_7 <= slot_6;
    if (shift == '0) begin
      half_step_7 <= {scaled_error, 1'b0};
      round_7     <= 1'b0;
    end else begin
      half_step_7 <= (STEP_W + 1)'(scaled_error) >>> (shift - 1'b1);
      round_7     <= 1'b1;
    end
    slot_8 <= slot_7;
    step_8 <= (half_step_7 + $signed((STEP_W + 1)'(round_7))) >>> 1;
  end

  assign gain_sum = (GAIN_W + 1)'(gain[slot_8]) + (GAIN_W + 1)'(step_8);

  always_comb begin
    update_valid = valid_8;
    update_slot  = slot_8;
    if (gain_sum > (GAIN_W + 1)'((1 << (GAIN_W - 1)) - 1)) begin
      update_gain = GAIN_W'((1 << (GAIN_W - 1)) - 1);
    end else if (gain_sum < -(GAIN_W + 1)'(1 << (GAIN_W - 1))) begin
      update_gain = GAIN_W'(-(1 << (GAIN_W - 1)));
    end else begin
      update_gain = gain_sum[GAIN_W-1:0];
    end
  end

endmodule
