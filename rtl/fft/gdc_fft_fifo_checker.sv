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

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  no_overflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    store && !from_memory |-> (count < COUNT_W'(DEPTH)));

  no_underflow: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    pop |-> head_valid);

endmodule
