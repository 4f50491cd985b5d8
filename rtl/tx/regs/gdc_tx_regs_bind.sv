// =============================================================================
// gdc_tx_regs_bind.sv : binds the transmit register file checker
// =============================================================================

bind gdc_tx_regs gdc_tx_regs_checker #(
  .IRQ_BITS (IRQ_BITS),
  .COUNTERS (COUNTERS)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .irq         (irq),
  .irq_status  (irq_status),
  .irq_enable  (irq_enable),
  .count_clear (count_clear),
  .counter     (counter),
  .coef_target (coef_access.req),
  .run         (run),
  .coef_index  (12'(coef_index))
);
