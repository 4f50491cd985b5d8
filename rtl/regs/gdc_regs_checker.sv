// =============================================================================
// gdc_regs_checker.sv : register file interrupt assertions
// =============================================================================

module gdc_regs_checker #(
  parameter int IRQ_BITS = 9
) (
  input logic                clk,
  input logic                rst_n,
  input logic                irq,
  input logic [IRQ_BITS-1:0] irq_status,
  input logic [IRQ_BITS-1:0] irq_enable
);

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  a_irq_follows : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    irq == $past(|(irq_status & irq_enable)));

endmodule
