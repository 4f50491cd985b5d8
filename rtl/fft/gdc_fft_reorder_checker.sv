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

  // Checks resume one clock after reset, because in the first clock after it
  // $past and the checker's own registers still show the state from before
  // the reset edge
  logic settled;

  always_ff @(posedge clk) begin
    settled <= rst_n;
  end

  read_done_before_next: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    write_last |-> !read_active || (read_count == $clog2(POINTS)'(POINTS - 1)));

  one_access_per_bank: assert property (@(posedge clk) disable iff (!$sampled(rst_n && settled))
    (bank_write & bank_read) == 2'b00);

endmodule
