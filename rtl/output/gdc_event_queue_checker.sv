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

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic full;

  assign full = count == COUNT_W'(DEPTH);

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  a_count_bound : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    32'(count) <= DEPTH);

  a_accept_room : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    32'(count) + $countones(accept) <= DEPTH);

  a_accept_posted : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    (accept & ~post_valid) == '0);

  a_no_pop_when_empty : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    count == '0 |=> $stable(head));

  // ===========================================================================
  // Lost flag
  // ===========================================================================

  a_full_loses : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    (post_valid != '0) && full |-> lost_pulse);

  a_lost_set : assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    lost_pulse |=> lost);

  c_event_queue_full : cover property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    (post_valid != '0) && full);

endmodule
