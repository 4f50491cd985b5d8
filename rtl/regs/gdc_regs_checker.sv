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

  a_irq_follows : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    irq == $past(|(irq_status & irq_enable)));

endmodule
