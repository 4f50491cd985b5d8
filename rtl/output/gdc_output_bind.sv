// =============================================================================
// gdc_output_bind.sv : binds the output checkers
// =============================================================================

bind gdc_record_fifo gdc_output_checker #(
  .DEPTH       (DEPTH),
  .WIDTH       (WIDTH),
  .OUT_DEPTH   (OUT_DEPTH),
  .HELD_W      (HELD_W),
  .PAIR_W      (PAIR_W),
  .BUF_COUNT_W (BUF_COUNT_W),
  .FLIGHT_W    (FLIGHT_W)
) u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .in_valid   (in_valid),
  .in_data    (in_data),
  .in_drop    (in_drop),
  .accept     (accept),
  .out_valid  (out_valid),
  .out_ready  (out_ready),
  .out_data   (out_data),
  .held       (held),
  .ram_pairs  (ram_pairs),
  .buf_count  (buf_count),
  .in_flight  (in_flight),
  .low_valid  (low_valid),
  .pair_valid (pair_valid),
  .to_ram     (to_ram),
  .ram_read   (ram_read),
  .buf_pop    (buf_pop)
);

bind gdc_event_queue gdc_event_queue_checker #(
  .SOURCES (SOURCES),
  .DEPTH   (DEPTH)
) u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .post_valid (post_valid),
  .accept     (accept),
  .head       (head),
  .count      (count),
  .lost       (lost),
  .lost_pulse (lost_pulse)
);
