// =============================================================================
// tb_scheduler_pool.sv : scheduler testbench with a one-buffer admission pool
// =============================================================================

// The formal build never holds four buffers, so the load check gets a pool of
// one and a larger margin to reach rejections
module tb_scheduler_pool;

  tb_scheduler #(
      .ADMIT_POOL  (1),
      .ADMIT_MARGIN(30)
  ) u_bench ();

endmodule
