// =============================================================================
// gdc_fft_saturate.sv : shift and saturate of a rounded value
// =============================================================================

module gdc_fft_saturate #(
  parameter int IN_W  = 27,
  parameter int SHIFT = 0,
  parameter int OUT_W = 25
) (
  input  logic signed [IN_W-1:0]  value,
  output logic signed [OUT_W-1:0] result
);

  localparam int SHIFTED_W = IN_W - SHIFT;

  logic signed [SHIFTED_W-1:0] shifted;

  assign shifted = value[IN_W-1:SHIFT];

  // Bits below the shift, already rounded in
  if (SHIFT > 0) begin : g_dropped
    logic [SHIFT-1:0] unused_low_bits;

    assign unused_low_bits = value[SHIFT-1:0];
  end

  if (SHIFTED_W <= OUT_W) begin : g_extend
    assign result = OUT_W'(shifted);

  end else begin : g_clamp
    logic above;
    logic below;

    assign above = !shifted[SHIFTED_W-1] && (|shifted[SHIFTED_W-2:OUT_W-1]);
    assign below = shifted[SHIFTED_W-1] && !(&shifted[SHIFTED_W-2:OUT_W-1]);

    always_comb begin
      if (above) begin
        result = {1'b0, {(OUT_W - 1) {1'b1}}};
      end else if (below) begin
        result = {1'b1, {(OUT_W - 1) {1'b0}}};
      end else begin
        result = shifted[OUT_W-1:0];
      end
    end
  end

endmodule
