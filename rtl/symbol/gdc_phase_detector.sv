// =============================================================================
// gdc_phase_detector.sv : CORDIC angle of the derotated symbol
// =============================================================================

module gdc_phase_detector
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
(
  input  logic                      clk,
  input  logic signed [AGC_W-1:0]   value_re,
  input  logic signed [AGC_W-1:0]   value_im,
  output logic [ANGLE_W-1:0]        angle
);

  // ===========================================================================
  // Fold into the right half-plane
  // ===========================================================================

  logic signed [CORDIC_W-1:0] x_at [CORDIC_STEPS];
  logic signed [CORDIC_W-1:0] y_at [CORDIC_STEPS];
  logic [ANGLE_W-1:0]         a_at [CORDIC_STEPS+1];

  always_ff @(posedge clk) begin
    if (value_re[AGC_W-1]) begin
      x_at[0] <= -CORDIC_W'(value_re);
      y_at[0] <= -CORDIC_W'(value_im);
      a_at[0] <= HALF_TURN;
    end else begin
      x_at[0] <= CORDIC_W'(value_re);
      y_at[0] <= CORDIC_W'(value_im);
      a_at[0] <= '0;
    end
  end

  // ===========================================================================
  // Vectoring steps, one per clock
  // ===========================================================================

  // The last step needs only the sign of y
  for (genvar i = 0; i < CORDIC_STEPS; i++) begin : g_step
    always_ff @(posedge clk) begin
      if (!y_at[i][CORDIC_W-1]) begin
        a_at[i+1] <= a_at[i] + CORDIC_ANGLES[i];
      end else begin
        a_at[i+1] <= a_at[i] - CORDIC_ANGLES[i];
      end
    end

    if (i < CORDIC_STEPS - 1) begin : g_vector
      always_ff @(posedge clk) begin
        if (!y_at[i][CORDIC_W-1]) begin
          x_at[i+1] <= x_at[i] + (y_at[i] >>> i);
          y_at[i+1] <= y_at[i] - (x_at[i] >>> i);
        end else begin
          x_at[i+1] <= x_at[i] - (y_at[i] >>> i);
          y_at[i+1] <= y_at[i] + (x_at[i] >>> i);
        end
      end
    end
  end

  assign angle = a_at[CORDIC_STEPS];

endmodule
