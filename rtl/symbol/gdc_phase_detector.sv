// =============================================================================
// gdc_phase_detector.sv : decision-directed PSK phase error
// =============================================================================

module gdc_phase_detector
  import gdc_pkg::*;
  import gdc_symbol_pkg::*;
#(
  parameter int INPUT_W = AGC_W
) (
  input  logic                       clk,
  input  detector_form_e             form,
  input  logic signed [INPUT_W-1:0]  value_re,
  input  logic signed [INPUT_W-1:0]  value_im,
  output logic signed [INPUT_W+1:0]  error
);

  localparam int TERM_W      = INPUT_W + 1;
  localparam int ERROR_W     = INPUT_W + 2;
  localparam int TAN_W       = 11;
  localparam int TAN_SHIFT   = 12;
  localparam int SCALED_W    = INPUT_W + TAN_SHIFT;
  localparam logic [TAN_W-1:0] TAN_EIGHTH = TAN_W'(1697);

  // ===========================================================================
  // Magnitudes and sign products
  // ===========================================================================

  detector_form_e             form_1;
  logic [INPUT_W-1:0]         magnitude_re_1;
  logic [INPUT_W-1:0]         magnitude_im_1;
  logic signed [TERM_W-1:0]   cross_re_1;
  logic signed [TERM_W-1:0]   cross_im_1;

  always_ff @(posedge clk) begin
    form_1         <= form;
    magnitude_re_1 <= value_re[INPUT_W-1] ? INPUT_W'(-value_re) : INPUT_W'(value_re);
    magnitude_im_1 <= value_im[INPUT_W-1] ? INPUT_W'(-value_im) : INPUT_W'(value_im);
    cross_re_1     <= value_re[INPUT_W-1] ? -TERM_W'(value_im) : TERM_W'(value_im);
    cross_im_1     <= value_im[INPUT_W-1] ? -TERM_W'(value_re) : TERM_W'(value_re);
  end

  // ===========================================================================
  // Sector bounds at 22.5 degrees
  // ===========================================================================

  detector_form_e             form_2;
  logic [INPUT_W-1:0]         magnitude_re_2;
  logic [INPUT_W-1:0]         magnitude_im_2;
  logic [SCALED_W-1:0]        bound_re_2;
  logic [SCALED_W-1:0]        bound_im_2;
  logic signed [TERM_W-1:0]   axis_re_2;
  logic signed [TERM_W-1:0]   axis_im_2;
  logic signed [ERROR_W-1:0]  diagonal_2;

  always_ff @(posedge clk) begin
    form_2         <= form_1;
    magnitude_re_2 <= magnitude_re_1;
    magnitude_im_2 <= magnitude_im_1;
    bound_re_2     <= SCALED_W'(magnitude_re_1) * SCALED_W'(TAN_EIGHTH);
    bound_im_2     <= SCALED_W'(magnitude_im_1) * SCALED_W'(TAN_EIGHTH);
    axis_re_2      <= cross_re_1;
    axis_im_2      <= -cross_im_1;
    diagonal_2     <= ERROR_W'(cross_re_1) - ERROR_W'(cross_im_1);
  end

  // ===========================================================================
  // Decision
  // ===========================================================================

  logic                       near_re;
  logic                       near_im;
  logic                       axis_3;
  logic signed [TERM_W-1:0]   axis_term_3;
  logic signed [ERROR_W-1:0]  diagonal_3;

  assign near_re = ({magnitude_im_2, TAN_SHIFT'(0)} <= bound_re_2);
  assign near_im = ({magnitude_re_2, TAN_SHIFT'(0)} <= bound_im_2);

  always_ff @(posedge clk) begin
    diagonal_3 <= diagonal_2;
    case (form_2)
      FORM_AXIS: begin
        axis_3      <= 1'b1;
        axis_term_3 <= axis_re_2;
      end
      FORM_EIGHT: begin
        axis_3      <= near_re || near_im;
        axis_term_3 <= near_re ? axis_re_2 : axis_im_2;
      end
      default: begin
        axis_3      <= 1'b0;
        axis_term_3 <= axis_re_2;
      end
    endcase
  end

  // ===========================================================================
  // Axis gain of one and a half
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (axis_3) begin
      error <= ERROR_W'(axis_term_3) + ERROR_W'(axis_term_3 >>> 1);
    end else begin
      error <= diagonal_3;
    end
  end

endmodule
