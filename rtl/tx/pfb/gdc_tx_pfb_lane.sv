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

  localparam int PRODUCT_W  = SAMPLE_W + COEF_W;
  localparam int LOW_W      = SAMPLE_W / 2;
  localparam int PART_W     = SAMPLE_W - LOW_W + COEF_W + 1;
  localparam int SUM_LOW_W  = ACC_W / 2;
  localparam int SUM_HIGH_W = ACC_W - SUM_LOW_W;

  // The control flags are held once for the real and once for the imaginary
  // half, index 0 for the real one, and the coefficient once for each partial
  // product, with the upper and the lower half of the real sample, then of
  // the imaginary one. The first flag at the sum is held once for each half
  // of the sum, in the same order. The copies must stay apart in synthesis,
  // because shared registers missed the clock on their fan-out.
  (* keep *) logic                     operand_valid [2];
  (* keep *) logic                     operand_first [2];
  (* keep *) logic signed [COEF_W-1:0] operand_coef  [4];
  (* keep *) logic                     part_valid    [2];
  (* keep *) logic                     part_first    [2];
  (* keep *) logic                     product_valid [2];
  (* keep *) logic                     product_first [4];

  logic signed [SAMPLE_W-1:0]    operand_re;
  logic signed [SAMPLE_W-1:0]    operand_im;
  logic signed [PART_W-1:0]      high_re;
  logic signed [PART_W-1:0]      high_im;
  logic signed [PART_W-1:0]      low_re;
  logic signed [PART_W-1:0]      low_im;
  logic signed [PRODUCT_W-1:0]   product_re;
  logic signed [PRODUCT_W-1:0]   product_im;
  logic signed [ACC_W-1:0]       wide_re;
  logic signed [ACC_W-1:0]       wide_im;
  logic [SUM_LOW_W:0]            low_sum_re;
  logic [SUM_LOW_W:0]            low_sum_im;
  logic [SUM_HIGH_W-1:0]         high_sum_re;
  logic [SUM_HIGH_W-1:0]         high_sum_im;
  logic [SUM_LOW_W-1:0]          recent_low_re;
  logic [SUM_LOW_W-1:0]          recent_low_im;
  logic [SUM_HIGH_W-1:0]         recent_high_re;
  logic [SUM_HIGH_W-1:0]         recent_high_im;
  logic                          recent_carry_re;
  logic                          recent_carry_im;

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
      product_first <= '{part_first[0], part_first[0], part_first[1], part_first[1]};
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
  //
  // The sum is split in two halves with no carry between them, and the carry
  // of the lower half is added into the upper half as recent moves to
  // previous. The whole sum in one clock missed the clock in synthesis of the
  // full transmitter. Recent is read whole through the same carry add, so
  // every value on the outputs is unchanged in every clock.
  assign wide_re = ACC_W'(product_re);
  assign wide_im = ACC_W'(product_im);

  always_comb begin
    low_sum_re  = (SUM_LOW_W + 1)'(wide_re[SUM_LOW_W-1:0]);
    low_sum_im  = (SUM_LOW_W + 1)'(wide_im[SUM_LOW_W-1:0]);
    high_sum_re = wide_re[ACC_W-1:SUM_LOW_W];
    high_sum_im = wide_im[ACC_W-1:SUM_LOW_W];
    if (!product_first[0]) begin
      low_sum_re = low_sum_re + (SUM_LOW_W + 1)'(previous_re[SUM_LOW_W-1:0]);
    end
    if (!product_first[1]) begin
      high_sum_re = high_sum_re + previous_re[ACC_W-1:SUM_LOW_W];
    end
    if (!product_first[2]) begin
      low_sum_im = low_sum_im + (SUM_LOW_W + 1)'(previous_im[SUM_LOW_W-1:0]);
    end
    if (!product_first[3]) begin
      high_sum_im = high_sum_im + previous_im[ACC_W-1:SUM_LOW_W];
    end
  end

  assign recent_re = {recent_high_re + SUM_HIGH_W'(recent_carry_re), recent_low_re};
  assign recent_im = {recent_high_im + SUM_HIGH_W'(recent_carry_im), recent_low_im};

  always_ff @(posedge clk) begin
    if (product_valid[0]) begin
      recent_low_re   <= low_sum_re[SUM_LOW_W-1:0];
      recent_carry_re <= low_sum_re[SUM_LOW_W];
      recent_high_re  <= high_sum_re;
      previous_re     <= recent_re;
    end
    if (product_valid[1]) begin
      recent_low_im   <= low_sum_im[SUM_LOW_W-1:0];
      recent_carry_im <= low_sum_im[SUM_LOW_W];
      recent_high_im  <= high_sum_im;
      previous_im     <= recent_im;
    end
  end

endmodule
