// =============================================================================
// gdc_requantize.sv : registered complex round half up and saturate
// =============================================================================

module gdc_requantize #(
  parameter int IN_W  = 48,
  parameter int SHIFT = 17,
  parameter int OUT_W = 24
) (
  input  logic                    clk,
  input  logic                    rst_n,
  input  logic                    in_valid,
  input  logic signed [IN_W-1:0]  in_re,
  input  logic signed [IN_W-1:0]  in_im,
  output logic                    out_valid,
  output logic signed [OUT_W-1:0] out_re,
  output logic signed [OUT_W-1:0] out_im
);

  localparam int ROUNDED_W = IN_W - SHIFT + 1;

  localparam logic signed [ROUNDED_W-1:0] TOP    = ROUNDED_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [ROUNDED_W-1:0] BOTTOM = -TOP - 1;

  // One return at the end, since line coverage misses arms that return early
  function automatic logic signed [OUT_W-1:0] saturate(logic signed [ROUNDED_W-1:0] value);
    logic signed [OUT_W-1:0] result;
    if (value > TOP) begin
      result = TOP[OUT_W-1:0];
    end else if (value < BOTTOM) begin
      result = BOTTOM[OUT_W-1:0];
    end else begin
      result = value[OUT_W-1:0];
    end
    return result;
  endfunction

  // One extra bit keeps the rounding increment from wrapping
  logic signed [ROUNDED_W-1:0] rounded_re;
  logic signed [ROUNDED_W-1:0] rounded_im;

  if (SHIFT > 0) begin : g_round
    localparam logic signed [IN_W:0] HALF = (IN_W + 1)'(1) <<< (SHIFT - 1);

    assign rounded_re = ROUNDED_W'(((IN_W + 1)'(in_re) + HALF) >>> SHIFT);
    assign rounded_im = ROUNDED_W'(((IN_W + 1)'(in_im) + HALF) >>> SHIFT);
  end else begin : g_pass
    assign rounded_re = ROUNDED_W'(in_re);
    assign rounded_im = ROUNDED_W'(in_im);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_re <= saturate(rounded_re);
    out_im <= saturate(rounded_im);
  end

endmodule
