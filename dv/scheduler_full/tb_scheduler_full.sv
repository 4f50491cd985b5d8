// =============================================================================
// tb_scheduler_full.sv : scheduler testbench in the full build
// =============================================================================

module tb_scheduler_full;

  tb_scheduler u_bench ();

endmodule
