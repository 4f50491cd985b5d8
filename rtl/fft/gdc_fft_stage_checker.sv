// =============================================================================
// gdc_fft_stage_checker.sv : butterfly stage assertions
// =============================================================================

module gdc_fft_stage_checker #(
  parameter int SPAN = 512
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       do_butterfly,
  input logic                       do_drain,
  input logic                       head_valid,
  input logic [$clog2(SPAN + 1)-1:0] drain_count
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  // The partner of every second-half point must be at the FIFO head, and the
  // previous block must have drained, or the stage would mix two blocks
  butterfly_has_partner: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    do_butterfly |-> head_valid && (drain_count == '0));

  // A difference that is due never waits for the FIFO, so the drain time is fixed
  drain_not_stalled: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (drain_count != '0) && !do_butterfly |-> do_drain);

endmodule
