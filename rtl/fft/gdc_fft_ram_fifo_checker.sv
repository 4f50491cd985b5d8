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

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  pending_not_lost: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    push && half_valid && pending_valid |-> do_write);

  ram_no_overflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    do_write && !do_read |-> (ram_words < WORD_COUNT_W'(WORDS)));

  no_underflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    pop |-> head_valid);

endmodule
