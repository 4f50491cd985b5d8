// =============================================================================
// gdc_subband_bind.sv : checker binding of the sub-band frame buffer
// =============================================================================

bind gdc_subband_buffer gdc_subband_checker #(
  .ADDRESS_W  (ADDRESS_W),
  .JOB_LENGTH (JOB_LENGTH)
) u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .run                (run),
  .in_valid           (subband_in.valid),
  .in_index           (subband_in.index),
  .in_first           (subband_in.first),
  .in_last            (subband_in.last),
  .in_odd_frame       (in_tag.pfb_frame[0]),
  .start              (slot.start),
  .primed             (slot.primed),
  .issue              (slot.issue),
  .done               (slot.done),
  .job_begin          (job_begin),
  .job_active         (job_active),
  .job_subband        (job_subband),
  .job_ring           (job_ring),
  .job_count          (job_count),
  .bank_push          (bank_push),
  .bank_pop           (bank_pop),
  .bank_full          (bank_full),
  .bank_write_address (bank_write_address),
  .out_valid          (job_out.valid),
  .out_index          (job_out.index),
  .out_first          (job_out.first),
  .out_last           (job_out.last)
);
