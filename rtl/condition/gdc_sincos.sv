// =============================================================================
// gdc_sincos.sv : sine and cosine of a 24-bit phase
// =============================================================================

module gdc_sincos
  import gdc_pkg::*;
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

  // ===========================================================================
  // Phase fields
  // ===========================================================================

  logic [1:0]                 quadrant_1;
  logic [1:0]                 quadrant_2;
  logic [1:0]                 quadrant_3;
  logic [1:0]                 quadrant_4;
  logic [1:0]                 quadrant_5;
  logic [INDEX_W-1:0]         index_1;
  logic signed [OFFSET_W-1:0] offset_1;

  // The quadrant is reset and taken only from a valid phase, since an idle
  // phase input can be unknown and the decode below runs in every clock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quadrant_1 <= '0;
      quadrant_2 <= '0;
      quadrant_3 <= '0;
      quadrant_4 <= '0;
      quadrant_5 <= '0;
    end else begin
      quadrant_1 <= valid ? phase[NCO_PHASE_W-1 -: 2] : 2'd0;
      quadrant_2 <= quadrant_1;
      quadrant_3 <= quadrant_2;
      quadrant_4 <= quadrant_3;
      quadrant_5 <= quadrant_4;
    end
  end

  always_ff @(posedge clk) begin
    index_1    <= phase[FRACTION_W +: INDEX_W];
    offset_1   <= $signed({1'b0, phase[FRACTION_W-1:0]}) - $signed(OFFSET_W'(1 << (FRACTION_W - 1)));
  end

  // ===========================================================================
  // Table and scaled offset
  // ===========================================================================

  logic [VALUE_W-1:0]         sine_lookup;
  logic [VALUE_W-1:0]         cosine_lookup;
  logic [VALUE_W-1:0]         sine_2;
  logic [VALUE_W-1:0]         cosine_2;
  logic signed [SCALED_W-1:0] scaled_2;

  gdc_sine_table u_sine (
    .index (index_1),
    .value (sine_lookup)
  );

  gdc_sine_table u_cosine (
    .index (~index_1),
    .value (cosine_lookup)
  );

  always_ff @(posedge clk) begin
    sine_2     <= sine_lookup;
    cosine_2   <= cosine_lookup;
    scaled_2   <= SCALED_W'(offset_1) * $signed(SCALED_W'(SLOPE));
  end

  // ===========================================================================
  // Slope products
  // ===========================================================================

  logic [VALUE_W-1:0]          sine_3;
  logic [VALUE_W-1:0]          cosine_3;
  logic signed [PRODUCT_W-1:0] sine_slope_3;
  logic signed [PRODUCT_W-1:0] cosine_slope_3;

  always_ff @(posedge clk) begin
    sine_3         <= sine_2;
    cosine_3       <= cosine_2;
    sine_slope_3   <= PRODUCT_W'(scaled_2) * $signed({1'b0, cosine_2});
    cosine_slope_3 <= PRODUCT_W'(scaled_2) * $signed({1'b0, sine_2});
  end

  // ===========================================================================
  // Rounded corrections
  // ===========================================================================

  localparam logic signed [PRODUCT_W-1:0] HALF = PRODUCT_W'(1) <<< (SLOPE_SHIFT - 1);

  logic [VALUE_W-1:0]             sine_4;
  logic [VALUE_W-1:0]             cosine_4;
  logic signed [CORRECTION_W-1:0] sine_correction_4;
  logic signed [CORRECTION_W-1:0] cosine_correction_4;

  always_ff @(posedge clk) begin
    sine_4              <= sine_3;
    cosine_4            <= cosine_3;
    sine_correction_4   <= CORRECTION_W'((sine_slope_3 + HALF) >>> SLOPE_SHIFT);
    cosine_correction_4 <= CORRECTION_W'((cosine_slope_3 + HALF) >>> SLOPE_SHIFT);
  end

  // ===========================================================================
  // First-quadrant values
  // ===========================================================================

  logic signed [SINCOS_W-1:0]  sine_5;
  logic signed [SINCOS_W-1:0]  cosine_5;

  always_ff @(posedge clk) begin
    sine_5     <= $signed({1'b0, sine_4}) + SINCOS_W'(sine_correction_4);
    cosine_5   <= $signed({1'b0, cosine_4}) - SINCOS_W'(cosine_correction_4);
  end

  // ===========================================================================
  // Quadrant
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sin <= '0;
      cos <= '0;
    end else begin
      unique case (quadrant_5)
        2'd0: begin
          sin <= sine_5;
          cos <= cosine_5;
        end
        2'd1: begin
          sin <= cosine_5;
          cos <= -sine_5;
        end
        2'd2: begin
          sin <= -sine_5;
          cos <= -cosine_5;
        end
        2'd3: begin
          sin <= -cosine_5;
          cos <= sine_5;
        end
      endcase
    end
  end

endmodule
