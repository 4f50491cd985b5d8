// =============================================================================
// gdc_fold_bind.sv : fold count checker in the front end
// =============================================================================

bind gdc_pfb gdc_fold_check u_fold_check (
  .clk     (clk),
  .rst_n   (rst_n),
  .valid   (data_ctrl.valid),
  .first   (data_ctrl.first),
  .capture (capture_ctrl.capture)
);
