// =============================================================================
// tb_subband_reduced.sv : sub-band testbench in the reduced build
// =============================================================================

module tb_subband_reduced;

  tb_subband u_bench ();

endmodule
