// =============================================================================
// gdc_tx_mod_sincos.sv : carrier sine and cosine with split slopes
// =============================================================================

module gdc_tx_mod_sincos
  import gdc_pkg::*;
  import gdc_tx_pkg::TX_SINCOS_LATENCY;
(
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       valid,
  input  logic [NCO_PHASE_W-1:0]     phase,
  output logic signed [SINCOS_W-1:0] sin,
  output logic signed [SINCOS_W-1:0] cos
);

  localparam int INDEX_W    = $clog2(SINCOS_TABLE);
  localparam int FRACTION_W = NCO_PHASE_W - 2 - INDEX_W;
  localparam int VALUE_W    = SINCOS_W - 1;
  localparam int OFFSET_W   = FRACTION_W + 1;

  // Slope constant round(pi * 2^13), products scaled by 2^-36
  localparam int SLOPE        = 25736;
  localparam int SLOPE_W      = 16;
  localparam int SCALED_W     = OFFSET_W + SLOPE_W;
  localparam int PRODUCT_W    = SCALED_W + VALUE_W + 1;
  localparam int SLOPE_SHIFT  = 36;
  localparam int CORRECTION_W = PRODUCT_W - SLOPE_SHIFT;

  // Partial products of the scaled offset halves with the table value halves
  localparam int SCALED_HALF = SCALED_W / 2;
  localparam int VALUE_HALF  = VALUE_W / 2;
  localparam int PART_W      = SCALED_W - SCALED_HALF + VALUE_W - VALUE_HALF + 2;
  localparam int PAIR_W      = PART_W + VALUE_HALF + 1;

  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (SLOPE_SHIFT - 1);

  if (TX_SINCOS_LATENCY != 7) begin : g_bad_latency
    $error("gdc_tx_mod_sincos: the pipeline below has 7 stages");
  end

  // ===========================================================================
  // Phase fields
  // ===========================================================================

  logic [1:0]                 quadrant [1:6];
  logic [INDEX_W-1:0]         index_1;
  logic signed [OFFSET_W-1:0] offset_1;

  // The quadrant is reset and taken only from a valid phase, since an idle
  // phase input can be unknown and the decode below runs in every clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quadrant <= '{default: 2'd0};
    end else begin
      quadrant[1] <= valid ? phase[NCO_PHASE_W-1 -: 2] : 2'd0;
      for (int stage = 2; stage <= 6; stage++) begin
        quadrant[stage] <= quadrant[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    index_1  <= phase[FRACTION_W +: INDEX_W];
    offset_1 <= $signed({1'b0, phase[FRACTION_W-1:0]}) - $signed(OFFSET_W'(1 << (FRACTION_W - 1)));
  end

  // ===========================================================================
  // Table and scaled offset
  // ===========================================================================

  logic [VALUE_W-1:0] sine_lookup;
  logic [VALUE_W-1:0] cosine_lookup;
  logic [VALUE_W-1:0] value_sine [2:5];
  logic [VALUE_W-1:0] value_cosine [2:5];

  // Product operands, one copy for each pair of partial products that reads
  // them, indexed 2 slope + half with the sine slope and the lower half
  // first. The scaled offset is held for each half of the table value and the
  // table value for each half of the scaled offset. The copies must stay apart
  // in synthesis, because shared registers missed the clock on their fan-out.
  (* keep *) logic signed [SCALED_W-1:0] scaled_2 [4];
  (* keep *) logic [VALUE_W-1:0]         factor_2 [4];

  gdc_sine_table u_sine (
    .index (index_1),
    .value (sine_lookup)
  );

  gdc_sine_table u_cosine (
    .index (~index_1),
    .value (cosine_lookup)
  );

  always_ff @(posedge clk) begin
    value_sine[2]   <= sine_lookup;
    value_cosine[2] <= cosine_lookup;
    scaled_2        <= '{default: SCALED_W'(offset_1) * $signed(SCALED_W'(SLOPE))};
    factor_2        <= '{cosine_lookup, cosine_lookup, sine_lookup, sine_lookup};
    for (int stage = 3; stage <= 5; stage++) begin
      value_sine[stage]   <= value_sine[stage-1];
      value_cosine[stage] <= value_cosine[stage-1];
    end
  end

  // ===========================================================================
  // Slope products
  // ===========================================================================

  // The sine slope is the scaled offset times the cosine value, and the cosine
  // slope the scaled offset times the sine value. Each is formed from four
  // partial products of the halves of both operands, joined over the next two
  // clocks. Whole products, and products of the scaled offset with halves of
  // the value, missed the clock in synthesis of the full transmitter.
  logic signed [PART_W-1:0]       part_3       [2][4];
  logic signed [PAIR_W-1:0]       low_4        [2];
  logic signed [PAIR_W-1:0]       high_4       [2];
  logic signed [CORRECTION_W-1:0] correction_5 [2];

  for (genvar slope = 0; slope < 2; slope++) begin : g_slope
    localparam int SCALED_PART_W = SCALED_W - SCALED_HALF + 1;
    localparam int VALUE_PART_W  = VALUE_W - VALUE_HALF + 1;

    // Operand halves, indexed by the half of the other operand that they meet,
    // the lower ones unsigned
    logic signed [SCALED_PART_W-1:0] scaled_upper [2];
    logic signed [SCALED_PART_W-1:0] scaled_lower [2];
    logic signed [VALUE_PART_W-1:0]  value_upper  [2];
    logic signed [VALUE_PART_W-1:0]  value_lower  [2];

    for (genvar half = 0; half < 2; half++) begin : g_half
      assign scaled_upper[half] = SCALED_PART_W'($signed(scaled_2[2 * slope + half][SCALED_W-1:SCALED_HALF]));
      assign scaled_lower[half] = $signed({1'b0, scaled_2[2 * slope + half][SCALED_HALF-1:0]});
      assign value_upper[half]  = $signed({1'b0, factor_2[2 * slope + half][VALUE_W-1:VALUE_HALF]});
      assign value_lower[half]  = VALUE_PART_W'($signed({1'b0, factor_2[2 * slope + half][VALUE_HALF-1:0]}));
    end

    // Partial products, indexed 2 scaled half + value half
    always_ff @(posedge clk) begin
      part_3[slope][0] <= PART_W'(scaled_lower[0]) * PART_W'(value_lower[0]);
      part_3[slope][1] <= PART_W'(scaled_lower[1]) * PART_W'(value_upper[0]);
      part_3[slope][2] <= PART_W'(scaled_upper[0]) * PART_W'(value_lower[1]);
      part_3[slope][3] <= PART_W'(scaled_upper[1]) * PART_W'(value_upper[1]);
    end

    // Sums over the value halves, then the rounded correction
    always_ff @(posedge clk) begin
      low_4[slope]        <= (PAIR_W'(part_3[slope][1]) <<< VALUE_HALF) + PAIR_W'(part_3[slope][0]);
      high_4[slope]       <= (PAIR_W'(part_3[slope][3]) <<< VALUE_HALF) + PAIR_W'(part_3[slope][2]);
      correction_5[slope] <= CORRECTION_W'(((PRODUCT_W'(high_4[slope]) <<< SCALED_HALF)
                                            + PRODUCT_W'(low_4[slope]) + HALF) >>> SLOPE_SHIFT);
    end
  end

  // ===========================================================================
  // First-quadrant values
  // ===========================================================================

  logic signed [SINCOS_W-1:0] sine_6;
  logic signed [SINCOS_W-1:0] cosine_6;

  always_ff @(posedge clk) begin
    sine_6   <= $signed({1'b0, value_sine[5]}) + SINCOS_W'(correction_5[0]);
    cosine_6 <= $signed({1'b0, value_cosine[5]}) - SINCOS_W'(correction_5[1]);
  end

  // ===========================================================================
  // Quadrant
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sin <= '0;
      cos <= '0;
    end else begin
      unique case (quadrant[6])
        2'd0: begin
          sin <= sine_6;
          cos <= cosine_6;
        end
        2'd1: begin
          sin <= cosine_6;
          cos <= -sine_6;
        end
        2'd2: begin
          sin <= -sine_6;
          cos <= -cosine_6;
        end
        2'd3: begin
          sin <= -cosine_6;
          cos <= sine_6;
        end
      endcase
    end
  end

endmodule
