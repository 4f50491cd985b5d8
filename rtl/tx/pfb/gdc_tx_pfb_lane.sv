// =============================================================================
// gdc_tx_pfb_lane.sv : complex-by-real MAC lane of the synthesis bank
// =============================================================================

module gdc_tx_pfb_lane
  import gdc_tx_pkg::*;
#(
  parameter int SAMPLE_W = TX_HIST_W,
  parameter int COEF_W   = TX_PFB_COEF_W,
  parameter int ACC_W    = TX_BANK_ACC_W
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
  localparam int LOW_W     = SAMPLE_W / 2;
  localparam int PART_W    = SAMPLE_W - LOW_W + COEF_W + 1;

  // The control flags are held once for the real and once for the imaginary
  // half, index 0 for the real one, and the coefficient once for each partial
  // product, with the upper and the lower half of the real sample, then of
  // the imaginary one. The copies must stay apart in synthesis, because
  // shared registers missed the clock on their fan-out.
  (* keep *) logic                     operand_valid [2];
  (* keep *) logic                     operand_first [2];
  (* keep *) logic signed [COEF_W-1:0] operand_coef  [4];
  (* keep *) logic                     part_valid    [2];
  (* keep *) logic                     part_first    [2];
  (* keep *) logic                     product_valid [2];
  (* keep *) logic                     product_first [2];

  logic signed [SAMPLE_W-1:0]    operand_re;
  logic signed [SAMPLE_W-1:0]    operand_im;
  logic signed [PART_W-1:0]      high_re;
  logic signed [PART_W-1:0]      high_im;
  logic signed [PART_W-1:0]      low_re;
  logic signed [PART_W-1:0]      low_im;
  logic signed [PRODUCT_W-1:0]   product_re;
  logic signed [PRODUCT_W-1:0]   product_im;
  logic signed [ACC_W-1:0]       sum_re;
  logic signed [ACC_W-1:0]       sum_im;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= '{default: 1'b0};
      operand_first <= '{default: 1'b0};
      part_valid    <= '{default: 1'b0};
      part_first    <= '{default: 1'b0};
      product_valid <= '{default: 1'b0};
      product_first <= '{default: 1'b0};
    end else begin
      operand_valid <= '{default: valid};
      operand_first <= '{default: first};
      part_valid    <= operand_valid;
      part_first    <= operand_first;
      product_valid <= part_valid;
      product_first <= part_first;
    end
  end

  // Operands
  always_ff @(posedge clk) begin
    operand_re   <= sample_re;
    operand_im   <= sample_im;
    operand_coef <= '{default: coef};
  end

  // Products, as the products of the coefficient with the two halves of the
  // sample, joined a clock later. A product in one clock missed the clock in
  // synthesis.
  always_ff @(posedge clk) begin
    high_re    <= PART_W'($signed(operand_re[SAMPLE_W-1:LOW_W])) * PART_W'(operand_coef[0]);
    low_re     <= PART_W'($signed({1'b0, operand_re[LOW_W-1:0]})) * PART_W'(operand_coef[1]);
    high_im    <= PART_W'($signed(operand_im[SAMPLE_W-1:LOW_W])) * PART_W'(operand_coef[2]);
    low_im     <= PART_W'($signed({1'b0, operand_im[LOW_W-1:0]})) * PART_W'(operand_coef[3]);
    product_re <= (PRODUCT_W'(high_re) <<< LOW_W) + PRODUCT_W'(low_re);
    product_im <= (PRODUCT_W'(high_im) <<< LOW_W) + PRODUCT_W'(low_im);
  end

  // Two interleaved branches share one adder. The newest sum lands in recent
  // and moves to previous, so each branch closes its loop every second clock.
  always_comb begin
    sum_re = ACC_W'(product_re);
    sum_im = ACC_W'(product_im);
    if (!product_first[0]) begin
      sum_re = previous_re + ACC_W'(product_re);
    end
    if (!product_first[1]) begin
      sum_im = previous_im + ACC_W'(product_im);
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid[0]) begin
      recent_re   <= sum_re;
      previous_re <= recent_re;
    end
    if (product_valid[1]) begin
      recent_im   <= sum_im;
      previous_im <= recent_im;
    end
  end

endmodule
