// =============================================================================
// gdc_fold_check.sv : product count of every captured fold sum
// =============================================================================

module gdc_fold_check (
  input logic clk,
  input logic rst_n,
  input logic valid,
  input logic first,
  input logic capture
);

  logic       started;
  logic       term_valid;
  logic       term_first;
  logic [3:0] recent_terms;
  logic [3:0] previous_terms;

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

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Every lane is driven by the same valid and first, so one count serves all
  always_comb begin
    if (started && term_valid && !term_first) begin
      assert (previous_terms != '0 && previous_terms <= 4'd11);
    end
    if (started && capture) begin
      assert (recent_terms == 4'd12);
      assert (previous_terms == 4'd12);
    end
  end

endmodule
