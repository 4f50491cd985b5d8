// =============================================================================
// gdc_run_control_checker.sv : bank run sequence assertions
// =============================================================================

module gdc_run_control_checker (
  input logic clk,
  input logic rst_n,
  input logic run,
  input logic drained,
  input logic restart,
  input logic active,
  input logic stopped
);

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  a_one_phase : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    !(active && stopped) && (restart == (stopped && run)));

  a_start : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    restart |=> active);

  a_stay_stopped : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    stopped && !run |=> stopped);

  a_drain_on_fall : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    active && !run |=> !active && !stopped);

  a_stop_when_drained : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    !active && !stopped && drained |=> stopped);

  a_drain_holds : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    !active && !stopped && !drained |=> !active && !stopped);

  a_stopped_after_reset : assert property (@(posedge clk)
    !rst_n |=> stopped);

  c_drain : cover property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    !active && !stopped && drained);

endmodule
