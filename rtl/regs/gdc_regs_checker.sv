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

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_irq_follows : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    irq == $past(|(irq_status & irq_enable)));

endmodule
