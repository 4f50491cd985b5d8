// =============================================================================
// gdc_regs_bind.sv : binds the register file checker
// =============================================================================

bind gdc_regs gdc_regs_checker #(
  .IRQ_BITS (IRQ_BITS)
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .psel      (psel),
  .penable   (penable),
  .pready    (pready),
  .pslverr   (pslverr),
  .unit_req  ({event_access.req, coef_access.req, profile_access.req, status_access.req,
               chan_access.req}),
  .unit_done ({event_access.done, coef_access.done, profile_access.done, status_access.done,
               chan_access.done}),
  .irq          (irq),
  .irq_status   (irq_status),
  .irq_enable   (irq_enable)
);
