// =============================================================================
// gdc_tx_place_bind.sv : binds the placement checker
// =============================================================================

bind gdc_tx_place gdc_tx_place_checker u_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .in_valid         (in_valid),
  .in_first         (in_first),
  .in_last          (in_last),
  .in_bin           (in_bin),
  .taking           (taking),
  .phase            (phase),
  .pick_odd         (pick_odd),
  .pick_normal      (pick_normal),
  .pick_even        (pick_even),
  .slot_valid       (slot_valid),
  .slot_bank        (slot_target[0]),
  .slot_spectrum    (slot_spectrum),
  .write_slot       (write_slot),
  .write_bank       (pipe_target[RMW_LATENCY][0]),
  .write_spectrum   (pipe_spectrum[RMW_LATENCY]),
  .reader_uses      (reader_uses),
  .reader_spectrum  (reader_spectrum),
  .reader_start     (queue_pop && !head_desc.empty),
  .start_spectrum   (head_desc.spectrum),
  .inverse_valid    (inverse.valid),
  .inverse_ready    (inverse.ready),
  .inverse_desc     (inverse.desc),
  .release_valid    (inverse.release_valid),
  .release_spectrum (inverse.release_spectrum),
  .out_valid        (spectrum_out.valid),
  .out_first        (spectrum_out.first),
  .out_last         (spectrum_out.last),
  .out_index        (spectrum_out.index),
  .profile_req      (profile.req),
  .profile_done     (profile.done)
);
