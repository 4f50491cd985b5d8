// =============================================================================
// gdc_pfb_bind.sv : checker binding of the polyphase front end
// =============================================================================

bind gdc_pfb gdc_pfb_checker u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .run            (run),
  .stopped        (stopped),
  .s_axis_tready  (s_axis_tready),
  .take           (take),
  .fifo_full      (fifo_full),
  .fifo_empty     (fifo_empty),
  .line_write     (line_write),
  .frames_ahead   (frames_ahead),
  .issuing        (issuing),
  .phase          (phase),
  .write_upper    (write_bank[2]),
  .coef_port_busy (u_coef.access_write || u_coef.access_read),
  .access_req     (coef_access.req),
  .access_write   (coef_access.write),
  .access_done    (coef_access.done),
  .access_error   (coef_access.error),
  .fold_valid     (fold_out.valid),
  .fold_index     (fold_out.index),
  .fold_first     (fold_out.first),
  .fold_last      (fold_out.last)
);
