// =============================================================================
// gdc_pfb_coef_checker.sv : prototype access port assertions
// =============================================================================

module gdc_pfb_coef_checker #(
  parameter int TAPS         = 3072,
  parameter int READ_LATENCY = 3
) (
  input logic        clk,
  input logic        rst_n,
  input logic        run,
  input logic        stopped,
  input logic        idle,
  input logic        req,
  input logic [31:0] index,
  input logic        served_write,
  input logic        served_read,
  input logic        done,
  input logic        error
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Service
  // ===========================================================================

  a_served_stopped : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    served_write || served_read |-> stopped && !run);

  a_served_in_range : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    served_write || served_read |-> index < TAPS);

  a_served_once : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    !(served_write && served_read));

  // ===========================================================================
  // Answers
  // ===========================================================================

  a_done_pulse : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    done |=> !done);

  a_refused : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    idle && req && (run || index >= TAPS) |=> done && error);

  a_write_answer : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    served_write |=> done && !error);

  a_read_answer : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    served_read |=> !done [*READ_LATENCY] ##1 done && !error);

  c_read : cover property (@(posedge clk) disable iff (!$sampled(rst_n)) served_read);

  c_refused : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    idle && req && run);

endmodule
