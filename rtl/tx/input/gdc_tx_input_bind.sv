// =============================================================================
// gdc_tx_input_bind.sv : binds the symbol input checker
// =============================================================================

bind gdc_tx_input gdc_tx_input_checker #(
  .RETIRE_ENTRIES (RETIRE_ENTRIES),
  .POST_TASKS     (POST_TASKS)
) u_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .s_axis_tready      (s_axis_tready),
  .m_req_tvalid       (m_req_tvalid),
  .m_req_tready       (m_req_tready),
  .m_req_tdata        (m_req_tdata),
  .job_valid          (job.valid),
  .job_ready          (job.ready),
  .fetch_valid        (fetch.valid),
  .fetch_ready        (fetch.ready),
  .fetch_desc         (fetch.desc),
  .fetch_base         (fetch.base_sequence),
  .fetch_present      (fetch.present),
  .fetch_blocks       (fetch.blocks),
  .retire_valid       (retire.valid),
  .retire_advance     (retire.advance),
  .done_valid         (done.valid),
  .done_level         (done.status.level),
  .retire_count       (retire_count),
  .retire_take        (retire_take),
  .tasks_held         (tasks_held),
  .fifo_held          (fifo_held),
  .fifo_committed     (fifo_committed),
  .request_valid      (request_valid),
  .request_channel    (request.channel),
  .request_sequence   (request.sequence_number),
  .record_fire        (record_fire),
  .update_record      (update_kind == OP_RECORD),
  .drop_pulse         (drop_pulse),
  .event_valid        (events.valid),
  .update_valid       (update_in_state),
  .record_accept      (record_accept),
  .record_enabled     (update_enabled),
  .record_generation  (update.generation),
  .record_offset      (record_offset),
  .state_generation   (current.generation),
  .state_ahead        (current.ahead)
);
