// =============================================================================
// gdc_profile_port_checker.sv : profile access port assertions
// =============================================================================

module gdc_profile_port_checker #(
  parameter int READ_LATENCY = 3
) (
  input logic clk,
  input logic rst_n,
  input logic read_valid,
  input logic waiting,
  input logic start,
  input logic in_range,
  input logic write,
  input logic done,
  input logic error
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  a_reads_first : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    start |-> !read_valid);

  a_start_waiting : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    start |-> waiting);

  a_done_pulse : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    done |=> !done);

  a_write_answer : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    start && (write || !in_range) |=> done && (error == !$past(in_range)));

  a_read_answer : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    start && !write && in_range |=> !done [*READ_LATENCY] ##1 done && !error);

  c_held_off : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    waiting && read_valid);

endmodule
