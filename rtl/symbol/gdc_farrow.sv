// =============================================================================
// gdc_farrow.sv : cubic Lagrange interpolator, one part
// =============================================================================

module gdc_farrow
  import gdc_pkg::*;
(
  input  logic                     clk,

  // Window, oldest first, and the fraction between b and c
  input  logic signed [AGC_W-1:0]  a,
  input  logic signed [AGC_W-1:0]  b,
  input  logic signed [AGC_W-1:0]  c,
  input  logic signed [AGC_W-1:0]  d,
  input  logic [MU_W-1:0]          mu,

  // Thirteen clocks later
  output logic signed [AGC_W-1:0]  q
);

  localparam int PART_W    = 22;
  localparam int COEF_W    = 22;
  localparam int ROUND_W   = 24;
  localparam int SUM_W     = ROUND_W + 1;
  localparam int WIDE_W    = 48;
  localparam int MU_FRAC   = 17;
  localparam int SIXTH     = 10923;
  localparam int SIXTH_W   = 16;
  localparam int MU_DEPTH     = 8;
  localparam int CENTRE_DEPTH = 12;

  // One return at the end, since line coverage misses arms that return early
  function automatic logic signed [ROUND_W-1:0] round_saturate(
    input logic signed [WIDE_W-1:0] value,
    input int                       shift
  );
    logic signed [WIDE_W-1:0]  rounded;
    logic signed [ROUND_W-1:0] result;
    rounded = (value + (WIDE_W'(1) <<< (shift - 1))) >>> shift;
    if (rounded > WIDE_W'((1 << (ROUND_W - 1)) - 1)) begin
      result = ROUND_W'((1 << (ROUND_W - 1)) - 1);
    end else if (rounded < -WIDE_W'(1 << (ROUND_W - 1))) begin
      result = ROUND_W'(-(1 << (ROUND_W - 1)));
    end else begin
      result = rounded[ROUND_W-1:0];
    end
    return result;
  endfunction

  // ===========================================================================
  // Fraction and centre sample delay
  // ===========================================================================

  logic [MU_W-1:0]         mu_line [MU_DEPTH];
  logic signed [AGC_W-1:0] centre_line [CENTRE_DEPTH];

  always_ff @(posedge clk) begin
    mu_line[0]     <= mu;
    centre_line[0] <= b;
    for (int stage = 1; stage < MU_DEPTH; stage++) begin
      mu_line[stage] <= mu_line[stage-1];
    end
    for (int stage = 1; stage < CENTRE_DEPTH; stage++) begin
      centre_line[stage] <= centre_line[stage-1];
    end
  end

  // ===========================================================================
  // Farrow coefficients, six times the cubic's
  // ===========================================================================

  logic signed [PART_W-1:0] outer_1;
  logic signed [PART_W-1:0] inner_1;
  logic signed [PART_W-1:0] curve_1;
  logic signed [PART_W-1:0] late_1;
  logic signed [PART_W-1:0] early_1;
  logic signed [COEF_W-1:0] cubic_2;
  logic signed [COEF_W-1:0] square_2;
  logic signed [COEF_W-1:0] linear_2;
  logic signed [COEF_W-1:0] square_line [2];
  logic signed [COEF_W-1:0] linear_line [5];

  always_ff @(posedge clk) begin
    outer_1  <= PART_W'(d) - PART_W'(a);
    inner_1  <= PART_W'(b) - PART_W'(c);
    curve_1  <= PART_W'(a) + PART_W'(c) - (PART_W'(b) <<< 1);
    late_1   <= (PART_W'(c) <<< 2) + (PART_W'(c) <<< 1) - PART_W'(d);
    early_1  <= (PART_W'(a) <<< 1) + (PART_W'(b) <<< 1) + PART_W'(b);
    cubic_2  <= COEF_W'(outer_1) + (COEF_W'(inner_1) <<< 1) + COEF_W'(inner_1);
    square_2 <= (COEF_W'(curve_1) <<< 1) + COEF_W'(curve_1);
    linear_2 <= COEF_W'(late_1) - COEF_W'(early_1);
  end

  always_ff @(posedge clk) begin
    square_line[0] <= square_2;
    linear_line[0] <= linear_2;
    for (int stage = 1; stage < 2; stage++) begin
      square_line[stage] <= square_line[stage-1];
    end
    for (int stage = 1; stage < 5; stage++) begin
      linear_line[stage] <= linear_line[stage-1];
    end
  end

  // ===========================================================================
  // Horner steps
  // ===========================================================================

  logic signed [WIDE_W-1:0]  product_3;
  logic signed [ROUND_W-1:0] rounded_4;
  logic signed [SUM_W-1:0]   sum_5;
  logic signed [WIDE_W-1:0]  product_6;
  logic signed [ROUND_W-1:0] rounded_7;
  logic signed [SUM_W-1:0]   sum_8;
  logic signed [WIDE_W-1:0]  product_9;
  logic signed [ROUND_W-1:0] rounded_10;
  logic signed [WIDE_W-1:0]  product_11;
  logic signed [ROUND_W-1:0] rounded_12;
  logic signed [WIDE_W:0]    output_sum;

  always_ff @(posedge clk) begin
    product_3  <= WIDE_W'(cubic_2) * $signed({1'b0, mu_line[1]});
    rounded_4  <= round_saturate(product_3, MU_FRAC);
    sum_5      <= SUM_W'(rounded_4) + SUM_W'(square_line[1]);
    product_6  <= WIDE_W'(sum_5) * $signed({1'b0, mu_line[4]});
    rounded_7  <= round_saturate(product_6, MU_FRAC);
    sum_8      <= SUM_W'(rounded_7) + SUM_W'(linear_line[4]);
    product_9  <= WIDE_W'(sum_8) * $signed({1'b0, mu_line[7]});
    rounded_10 <= round_saturate(product_9, MU_FRAC);
    product_11 <= WIDE_W'(rounded_10) * $signed(SIXTH_W'(SIXTH));
    rounded_12 <= round_saturate(product_11, SIXTH_W);
  end

  // ===========================================================================
  // Centre sample plus the correction
  // ===========================================================================

  assign output_sum = (WIDE_W + 1)'(centre_line[CENTRE_DEPTH-1]) + (WIDE_W + 1)'(rounded_12);

  always_ff @(posedge clk) begin
    if (output_sum > (WIDE_W + 1)'((1 << (AGC_W - 1)) - 1)) begin
      q <= AGC_W'((1 << (AGC_W - 1)) - 1);
    end else if (output_sum < -(WIDE_W + 1)'(1 << (AGC_W - 1))) begin
      q <= AGC_W'(-(1 << (AGC_W - 1)));
    end else begin
      q <= output_sum[AGC_W-1:0];
    end
  end

endmodule
