// =============================================================================
// gdc_fold_lane_bound.sv : MAC lane sum bound by its product count
// =============================================================================

module gdc_fold_lane_bound
  import gdc_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         valid,
  input logic                         first,
  input logic signed [IN_W-1:0]       sample_re,
  input logic signed [IN_W-1:0]       sample_im,
  input logic signed [PFB_COEF_W-1:0] coef
);

  localparam int                        BOUND_W     = PFB_ACC_W + 2;
  localparam logic signed [BOUND_W-1:0] PRODUCT_MAX = BOUND_W'(1) <<< (IN_W + PFB_COEF_W - 2);

  logic                        started;
  logic                        term_valid;
  logic                        term_first;
  logic [3:0]                  recent_terms;
  logic [3:0]                  previous_terms;
  logic signed [PFB_ACC_W-1:0] recent_re;
  logic signed [PFB_ACC_W-1:0] recent_im;
  logic signed [PFB_ACC_W-1:0] previous_re;
  logic signed [PFB_ACC_W-1:0] previous_im;

  gdc_pfb_lane u_lane (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (valid),
    .first       (first),
    .sample_re   (sample_re),
    .sample_im   (sample_im),
    .coef        (coef),
    .recent_re   (recent_re),
    .recent_im   (recent_im),
    .previous_re (previous_re),
    .previous_im (previous_im)
  );

  gdc_fold_terms u_terms (
    .clk            (clk),
    .rst_n          (rst_n),
    .valid          (valid),
    .first          (first),
    .term_valid     (term_valid),
    .term_first     (term_first),
    .recent_terms   (recent_terms),
    .previous_terms (previous_terms)
  );

  function automatic logic bounded(input logic signed [PFB_ACC_W-1:0] sum, input logic [3:0] terms);
    logic signed [BOUND_W-1:0] limit;
    limit = PRODUCT_MAX * $signed({1'b0, terms});
    return (BOUND_W'(sum) <= limit) && (BOUND_W'(sum) >= -limit);
  endfunction

  function automatic logic narrow(input logic signed [PFB_ACC_W-1:0] sum);
    return sum[PFB_ACC_W-1] == sum[PFB_ACC_W-2];
  endfunction

  // ===========================================================================
  // Environment
  // ===========================================================================

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // The front end adds a product only to a sum of one to eleven products.
  // The fold task of the same set-up proves this of gdc_pfb.
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (term_valid && !term_first) begin
      assume (previous_terms != '0 && previous_terms <= 4'd11);
    end
  end

  // ===========================================================================
  // Bound
  // ===========================================================================

  always_comb begin
    if (started && recent_terms != '0) begin
      assert (recent_terms <= 4'd12);
      assert (bounded(recent_re, recent_terms));
      assert (bounded(recent_im, recent_terms));
      assert (narrow(recent_re));
      assert (narrow(recent_im));
    end
    if (started && previous_terms != '0) begin
      assert (previous_terms <= 4'd12);
      assert (bounded(previous_re, previous_terms));
      assert (bounded(previous_im, previous_terms));
      assert (narrow(previous_re));
      assert (narrow(previous_im));
    end
  end

endmodule
