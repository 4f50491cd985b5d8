// =============================================================================
// gdc_tx_modulator_bind.sv : binds the transmit modulator checker
// =============================================================================

bind gdc_tx_modulator gdc_tx_modulator_checker u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .fetch_valid      (fetch.valid),
  .fetch_ready      (fetch.ready),
  .fetch_desc       (fetch.desc),
  .out_valid        (out.valid),
  .out_index        (out.index),
  .out_first        (out.first),
  .out_last         (out.last),
  .out_re           (out.re),
  .out_im           (out.im),
  .retire_valid     (retire.valid),
  .retire_advance   (retire.advance),
  .event_valid      (event_out.valid),
  .event_entry      (event_out.entry),
  .underrun_valid   (underrun_valid),
  .underrun_symbols (underrun_symbols),
  .pulse_req        (pulse.req),
  .pulse_done       (pulse.done),
  .pulse_error      (pulse.error),
  .accept           (accept),
  .context_write    (context_write),
  .shaper_start     (shaper_start),
  .shaper_ready     (shaper_ready)
);
