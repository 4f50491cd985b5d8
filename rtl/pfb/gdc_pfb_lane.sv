// =============================================================================
// gdc_pfb_lane.sv : complex-by-real MAC lane of a polyphase bank
// =============================================================================

module gdc_pfb_lane
  import gdc_pkg::*;
#(
  parameter int SAMPLE_W = IN_W,
  parameter int COEF_W   = PFB_COEF_W,
  parameter int ACC_W    = PFB_ACC_W
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic                       valid,
  input  logic                       first,
  input  logic signed [SAMPLE_W-1:0] sample_re,
  input  logic signed [SAMPLE_W-1:0] sample_im,
  input  logic signed [COEF_W-1:0]   coef,
  output logic signed [ACC_W-1:0]    recent_re,
  output logic signed [ACC_W-1:0]    recent_im,
  output logic signed [ACC_W-1:0]    previous_re,
  output logic signed [ACC_W-1:0]    previous_im
);

  localparam int PRODUCT_W = SAMPLE_W + COEF_W;

  logic                         operand_valid;
  logic                         operand_first;
  logic signed [SAMPLE_W-1:0]   operand_re;
  logic signed [SAMPLE_W-1:0]   operand_im;
  logic signed [COEF_W-1:0]     operand_coef;
  logic                         product_valid;
  logic                         product_first;
  logic signed [PRODUCT_W-1:0]  product_re;
  logic signed [PRODUCT_W-1:0]  product_im;
  logic signed [ACC_W-1:0]      sum_re;
  logic signed [ACC_W-1:0]      sum_im;

  // Operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_first <= 1'b0;
    end else begin
      operand_valid <= valid;
      operand_first <= first;
    end
  end

  always_ff @(posedge clk) begin
    operand_re   <= sample_re;
    operand_im   <= sample_im;
    operand_coef <= coef;
  end

  // Products
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_first <= 1'b0;
    end else begin
      product_valid <= operand_valid;
      product_first <= operand_first;
    end
  end

  always_ff @(posedge clk) begin
    product_re <= operand_re * operand_coef;
    product_im <= operand_im * operand_coef;
  end

  // Two interleaved branches share one adder. The newest sum lands in recent
  // and moves to previous, so each branch closes its loop every second clock.
  always_comb begin
    sum_re = ACC_W'(product_re);
    sum_im = ACC_W'(product_im);
    if (!product_first) begin
      sum_re = previous_re + ACC_W'(product_re);
      sum_im = previous_im + ACC_W'(product_im);
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid) begin
      recent_re   <= sum_re;
      recent_im   <= sum_im;
      previous_re <= recent_re;
      previous_im <= recent_im;
    end
  end

endmodule
