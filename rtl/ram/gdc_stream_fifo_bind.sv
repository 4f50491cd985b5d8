// =============================================================================
// gdc_stream_fifo_bind.sv : binds the stream FIFO checker
// =============================================================================

bind gdc_stream_fifo gdc_stream_fifo_checker #(
  .DEPTH     (DEPTH),
  .OUT_DEPTH (OUT_DEPTH),
  .WIDTH     (WIDTH)
) u_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_valid  (in_valid),
  .out_valid (out_valid),
  .out_ready (out_ready),
  .out_data  (out_data),
  .held      (32'(held)),
  .ram_count (32'(ram_count)),
  .in_flight (32'(in_flight)),
  .buf_count (32'(buf_count)),
  .valid_q   (valid_q)
);
