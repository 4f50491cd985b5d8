// =============================================================================
// gdc_pfb_coef_bind.sv : binds the prototype access port checker
// =============================================================================

bind gdc_pfb_coef gdc_pfb_coef_checker #(
  .TAPS         (TAPS),
  .READ_LATENCY (gdc_pkg::RAM_READ_LATENCY)
) u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .run          (run),
  .stopped      (stopped),
  .idle         (state == ACCESS_IDLE),
  .req          (access.req),
  .index        (32'(access.index)),
  .served_write (access_write),
  .served_read  (access_read),
  .done         (access.done),
  .error        (access.error)
);
