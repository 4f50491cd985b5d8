// =============================================================================
// gdc_fft_fifo_checker.sv : overflow and underflow of the FFT FIFOs
// =============================================================================

module gdc_fft_fifo_checker #(
  parameter int DEPTH   = 4,
  parameter int COUNT_W = 3
) (
  input logic               clk,
  input logic               rst_n,
  input logic               pop,
  input logic               head_valid,
  input logic               store,
  input logic               from_memory,
  input logic [COUNT_W-1:0] count
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  no_overflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    store && !from_memory |-> (count < COUNT_W'(DEPTH)));

  no_underflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    pop |-> head_valid);

endmodule
