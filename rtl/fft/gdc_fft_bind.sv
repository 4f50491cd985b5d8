// =============================================================================
// gdc_fft_bind.sv : binds the FFT checkers into the engine
// =============================================================================

bind gdc_fft gdc_fft_checker #(
  .POINTS        (POINTS),
  .NATURAL_ORDER (NATURAL_ORDER),
  .LATENCY       (LATENCY),
  .TAG_DEPTH     (TAG_DEPTH)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .in_valid    (in.valid),
  .in_first    (in.first),
  .in_last     (in.last),
  .input_valid (input_valid),
  .in_position (in_position),
  .out_valid   (out.valid),
  .final_valid (final_valid),
  .out_first   (out.first),
  .out_last    (out.last),
  .out_index   (out.index[$clog2(POINTS)-1:0]),
  .tag_count   (tag_count)
);

bind gdc_fft_stage gdc_fft_stage_checker #(
  .SPAN (SPAN)
) u_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .do_butterfly (do_butterfly),
  .do_drain     (do_drain),
  .head_valid   (head_valid),
  .drain_count  (drain_count)
);

bind gdc_fft_fifo gdc_fft_fifo_checker #(
  .DEPTH   (DEPTH),
  .COUNT_W (COUNT_W)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .pop         (pop),
  .head_valid  (head_valid),
  .store       (store),
  .from_memory (from_memory),
  .count       (count)
);

bind gdc_fft_ram_fifo gdc_fft_ram_fifo_checker #(
  .WORDS        (WORDS),
  .WORD_COUNT_W (WORD_COUNT_W)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .push          (push),
  .pop           (pop),
  .head_valid    (head_valid),
  .half_valid    (half_valid),
  .pending_valid (pending_valid),
  .do_write      (do_write),
  .do_read       (do_read),
  .ram_words     (ram_words)
);

bind gdc_fft_reorder gdc_fft_reorder_checker #(
  .POINTS (POINTS)
) u_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .write_last  (write_last),
  .read_active (read_active),
  .read_count  (read_count),
  .bank_write  (bank_write),
  .bank_read   (bank_read)
);
