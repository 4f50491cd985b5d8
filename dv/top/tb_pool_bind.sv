// =============================================================================
// tb_pool_bind.sv : pool checker bound into the spectrum selector
// =============================================================================

bind gdc_spectrum_select tb_pool_checker u_pool_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .enable  (tb_top_pkg::pool_check_on),
  .overrun (pool.overrun),
  .overruns(tb_top_pkg::pool_overruns)
);
