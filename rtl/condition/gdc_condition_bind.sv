// =============================================================================
// gdc_condition_bind.sv : binds the conditioning checker
// =============================================================================

bind gdc_condition gdc_condition_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .mf_valid      (mf.valid),
  .mf_index      (mf.index),
  .mf_first      (mf.first),
  .mf_last       (mf.last),
  .load_req      (ctx.load_req),
  .load_valid    (ctx.load_valid),
  .load_index    (ctx.load_index),
  .store_valid   (ctx.store_valid),
  .store_ready   (ctx.store_ready),
  .store_index   (ctx.store_index),
  .store_channel (ctx.store_channel),
  .store_data    (ctx.store_data),
  .job_end       (job_end),
  .store_pending (store_pending),
  .job_start     (job_start),
  .pipeline_busy (product_valid || sum_valid || mix_valid || stage1_valid || stage2_valid),
  .out_valid     (out.valid),
  .out_index     (out.index),
  .out_first     (out.first)
);
