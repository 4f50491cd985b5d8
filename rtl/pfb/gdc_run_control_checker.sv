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

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_one_phase : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    !(active && stopped) && (restart == (stopped && run)));

  a_start : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    restart |=> active);

  a_stay_stopped : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    stopped && !run |=> stopped);

  a_drain_on_fall : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    active && !run |=> !active && !stopped);

  a_stop_when_drained : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    !active && !stopped && drained |=> stopped);

  a_drain_holds : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    !active && !stopped && !drained |=> !active && !stopped);

  a_stopped_after_reset : assert property (@(posedge clk)
    !rst_n |=> stopped);

  c_drain : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    !active && !stopped && drained);

endmodule
