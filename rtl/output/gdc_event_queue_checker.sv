// =============================================================================
// gdc_event_queue_checker.sv : event queue occupancy and lost flag assertions
// =============================================================================

module gdc_event_queue_checker #(
  parameter int SOURCES = 4,
  parameter int DEPTH   = 64
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic [SOURCES-1:0]             post_valid,
  input logic [SOURCES-1:0]             accept,
  input logic [$clog2(DEPTH)-1:0]       head,
  input logic [$clog2(DEPTH + 1)-1:0]   count,
  input logic                           lost,
  input logic                           lost_pulse
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic full;

  assign full = count == COUNT_W'(DEPTH);

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  a_count_bound : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(count) <= DEPTH);

  a_accept_room : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    32'(count) + $countones(accept) <= DEPTH);

  a_accept_posted : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (accept & ~post_valid) == '0);

  a_no_pop_when_empty : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    count == '0 |=> $stable(head));

  // ===========================================================================
  // Lost flag
  // ===========================================================================

  a_full_loses : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (post_valid != '0) && full |-> lost_pulse);

  a_lost_set : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    lost_pulse |=> lost);

  c_event_queue_full : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    (post_valid != '0) && full);

endmodule
