// =============================================================================
// gdc_tx_regs_bind.sv : binds the transmit register file checker
// =============================================================================

bind gdc_tx_regs gdc_tx_regs_checker #(
  .IRQ_BITS (IRQ_BITS),
  .UNITS    (6),
  .COUNTERS (COUNTERS)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .psel        (psel),
  .penable     (penable),
  .pready      (pready),
  .pslverr     (pslverr),
  .unit_req    ({event_access.req, pulse_access.req, coef_access.req, profile_access.req,
                 status_access.req, chan_access.req}),
  .unit_done   ({event_access.done, pulse_access.done, coef_access.done, profile_access.done,
                 status_access.done, chan_access.done}),
  .irq         (irq),
  .irq_status  (irq_status),
  .irq_enable  (irq_enable),
  .count_clear (count_clear),
  .counter     (counter),
  .coef_target (coef_access.req),
  .run         (run),
  .coef_index  (12'(coef_index))
);
