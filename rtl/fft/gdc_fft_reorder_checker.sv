// =============================================================================
// gdc_fft_reorder_checker.sv : bank discipline of the reorder memory
// =============================================================================

module gdc_fft_reorder_checker #(
  parameter int POINTS = 256
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      write_last,
  input logic                      read_active,
  input logic [$clog2(POINTS)-1:0] read_count,
  input logic [1:0]                bank_write,
  input logic [1:0]                bank_read
);

  // Checks that look back or read unreset state skip the first clock after reset
  logic reset_done;

  always_ff @(posedge clk) reset_done <= rst_n;

  read_done_before_next: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    write_last |-> !read_active || (read_count == $clog2(POINTS)'(POINTS - 1)));

  one_access_per_bank: assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    (bank_write & bank_read) == 2'b00);

endmodule
