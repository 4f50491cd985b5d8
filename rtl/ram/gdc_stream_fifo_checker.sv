// =============================================================================
// gdc_stream_fifo_checker.sv : stream FIFO assertions
// =============================================================================

module gdc_stream_fifo_checker #(
  parameter int DEPTH     = 512,
  parameter int OUT_DEPTH = 8,
  parameter int WIDTH     = 32
) (
  input logic             clk,
  input logic             rst_n,
  input logic             in_valid,
  input logic             out_valid,
  input logic             out_ready,
  input logic [WIDTH-1:0] out_data,
  input logic [31:0]      held,
  input logic [31:0]      ram_count,
  input logic [31:0]      in_flight,
  input logic [31:0]      buf_count,
  input logic             valid_q
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Every word taken in and not yet given out is in exactly one stage
  a_held_sum : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    held == ram_count + in_flight + buf_count + 32'(valid_q));

  a_no_overwrite : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    in_valid |-> ram_count < DEPTH);

  a_buffer_room : assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    buf_count + in_flight <= OUT_DEPTH);

  // ===========================================================================
  // Output stream
  // ===========================================================================

  a_out_held : assert property (@(posedge clk) disable iff (!$sampled(rst_n && reset_done))
    out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_no_valid_in_reset : assert property (@(posedge clk) !rst_n |-> !out_valid);

  c_buffer_full : cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    buf_count == OUT_DEPTH);

endmodule
