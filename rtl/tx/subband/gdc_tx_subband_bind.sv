// =============================================================================
// gdc_tx_subband_bind.sv : binds the overlap-add buffer checker
// =============================================================================

bind gdc_tx_subband gdc_tx_subband_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .restart       (restart),
  .in_valid      (in_valid),
  .in_first      (in_first),
  .in_last       (in_last),
  .in_index      (in_index),
  .taking        (taking),
  .block_begin   (block_begin),
  .begin_subband (in_tag.subband),
  .begin_half    (in_tag.frame[0]),
  .block_end     (block_end),
  .in_time       (in_time),
  .end_subband   (done_subband),
  .end_frame     (done_frame),
  .read_issue    (read_issue),
  .read_subband  (read_subband),
  .read_half     (read_half),
  .read_index    (read_index),
  .read_block    (pick_block),
  .done_valid    (done_valid),
  .tick          (tick),
  .walk_active   (walk_active),
  .pick_valid    (pick_valid),
  .credit        (credit),
  .fifo_push     (fifo_push),
  .fifo_count    (fifo_count),
  .out_valid     (samples_out.valid),
  .out_last      (samples_out.last)
);
