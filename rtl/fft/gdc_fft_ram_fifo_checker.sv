// =============================================================================
// gdc_fft_ram_fifo_checker.sv : port schedule assertions of the RAM FIFO
// =============================================================================

module gdc_fft_ram_fifo_checker #(
  parameter int WORDS        = 256,
  parameter int WORD_COUNT_W = 9
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic                    push,
  input logic                    pop,
  input logic                    head_valid,
  input logic                    half_valid,
  input logic                    pending_valid,
  input logic                    do_write,
  input logic                    do_read,
  input logic [WORD_COUNT_W-1:0] ram_words
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  pending_not_lost: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    push && half_valid && pending_valid |-> do_write);

  ram_no_overflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    do_write && !do_read |-> (ram_words < WORD_COUNT_W'(WORDS)));

  no_underflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pop |-> head_valid);

endmodule
