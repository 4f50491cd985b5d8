// =============================================================================
// gdc_run_control_bind.sv : binds the bank run sequence checker
// =============================================================================

bind gdc_run_control gdc_run_control_checker u_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .run     (run),
  .drained (drained),
  .restart (restart),
  .active  (active),
  .stopped (stopped)
);
