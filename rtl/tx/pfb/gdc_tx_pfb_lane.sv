// =============================================================================
// gdc_tx_pfb_lane.sv : complex-by-real MAC lane of the synthesis bank
// =============================================================================

module gdc_tx_pfb_lane
  import gdc_tx_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  logic                            valid,
  input  logic                            first,
  input  logic signed [TX_HIST_W-1:0]     sample_re,
  input  logic signed [TX_HIST_W-1:0]     sample_im,
  input  logic signed [TX_PFB_COEF_W-1:0] coef,
  output logic signed [TX_BANK_ACC_W-1:0] recent_re,
  output logic signed [TX_BANK_ACC_W-1:0] recent_im,
  output logic signed [TX_BANK_ACC_W-1:0] previous_re,
  output logic signed [TX_BANK_ACC_W-1:0] previous_im
);

  localparam int PRODUCT_W = TX_HIST_W + TX_PFB_COEF_W;

  logic                            operand_valid;
  logic                            operand_first;
  logic signed [TX_HIST_W-1:0]     operand_re;
  logic signed [TX_HIST_W-1:0]     operand_im;
  logic signed [TX_PFB_COEF_W-1:0] operand_coef;
  logic                            product_valid;
  logic                            product_first;
  logic signed [PRODUCT_W-1:0]     product_re;
  logic signed [PRODUCT_W-1:0]     product_im;
  logic signed [TX_BANK_ACC_W-1:0] sum_re;
  logic signed [TX_BANK_ACC_W-1:0] sum_im;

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

  // The two outputs of a lane alternate clock by clock. The newest sum lands
  // in recent and moves on to previous, so each output closes its loop every
  // second clock through one adder.
  always_comb begin
    sum_re = TX_BANK_ACC_W'(product_re);
    sum_im = TX_BANK_ACC_W'(product_im);
    if (!product_first) begin
      sum_re = previous_re + TX_BANK_ACC_W'(product_re);
      sum_im = previous_im + TX_BANK_ACC_W'(product_im);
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
