// =============================================================================
// gdc_regs_bind.sv : binds the register file checker
// =============================================================================

bind gdc_regs gdc_regs_checker #(
  .IRQ_BITS (IRQ_BITS)
) u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .irq        (irq),
  .irq_status (irq_status),
  .irq_enable (irq_enable)
);
