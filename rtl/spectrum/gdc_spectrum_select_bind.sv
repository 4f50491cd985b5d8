// =============================================================================
// gdc_spectrum_select_bind.sv : binds the spectrum select checker
// =============================================================================

bind gdc_spectrum_select gdc_spectrum_select_checker u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .buffer_write    (buffer_write),
  .buffer_read     (buffer_read),
  .complete        (pool.complete),
  .complete_buffer (pool.buffer),
  .overrun         (pool.overrun),
  .release_valid   (pool.release_valid),
  .release_buffer  (pool.release_buffer),
  .job_valid       (job_in.valid),
  .job_ready       (job_in.ready),
  .job_desc        (job_in.desc),
  .profile_req     (profile.req),
  .profile_done    (profile.done)
);
