// =============================================================================
// gdc_reg_access_bind.sv : binds the APB access checker
// =============================================================================

bind gdc_reg_access gdc_reg_access_checker #(
  .TARGETS  (TARGETS),
  .TARGET_W (TARGET_W)
) u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .psel         (psel),
  .penable      (penable),
  .pready       (pready),
  .pslverr      (pslverr),
  .waiting      (state == APB_WAIT),
  .target       (target),
  .direct_write (direct_write),
  .unit_req     (unit_req),
  .unit_done    (unit_done)
);
