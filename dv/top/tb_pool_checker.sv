// =============================================================================
// tb_pool_checker.sv : spectrum pool overrun check at the top level
// =============================================================================

module tb_pool_checker (
  input  logic clk,
  input  logic rst_n,
  input  logic enable,
  input  logic overrun,
  output int   overruns
);

  // Overrun pulses since the last reset
  always_ff @(posedge clk) begin
    if (!rst_n) overruns <= 0;
    else if (overrun) overruns <= overruns + 1;
  end

  // Twin of the scheduler proof a_no_overrun, for a source that keeps to the
  // rate the load check allows for and plans that the check admitted
  a_no_overrun : assert property (@(posedge clk) disable iff (!rst_n || !enable) !overrun)
  else $error("spectrum pool overrun under an admitted plan at a source rate the load check covers");

endmodule
