// =============================================================================
// gdc_fold_terms.sv : product count of each MAC lane sum
// =============================================================================

module gdc_fold_terms (
  input  logic       clk,
  input  logic       rst_n,
  input  logic       valid,
  input  logic       first,
  output logic       term_valid,
  output logic       term_first,
  output logic [3:0] recent_terms,
  output logic [3:0] previous_terms
);

  logic operand_valid;
  logic operand_first;

  // Same delay and reset as the lane operand and product stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid <= 1'b0;
      operand_first <= 1'b0;
      term_valid    <= 1'b0;
      term_first    <= 1'b0;
    end else begin
      operand_valid <= valid;
      operand_first <= first;
      term_valid    <= operand_valid;
      term_first    <= operand_first;
    end
  end

  // A count of 0 marks a sum of unknown content, as after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_terms   <= '0;
      previous_terms <= '0;
    end else if (term_valid) begin
      if (term_first) begin
        recent_terms <= 4'd1;
      end else if (previous_terms == '0 || previous_terms == '1) begin
        recent_terms <= '0;
      end else begin
        recent_terms <= previous_terms + 1'b1;
      end
      previous_terms <= recent_terms;
    end
  end

endmodule
