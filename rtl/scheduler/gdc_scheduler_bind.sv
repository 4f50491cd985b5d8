// =============================================================================
// gdc_scheduler_bind.sv : binds the scheduler checkers
// =============================================================================

// An engine model that holds credits longer than the engine may sets its own bound
`ifndef GDC_CREDIT_HOLD_CLOCKS
`define GDC_CREDIT_HOLD_CLOCKS (gdc_pkg::ENGINE_SLOTS * gdc_pkg::CHANNEL_JOB_CLOCKS)
`endif

bind gdc_scheduler gdc_scheduler_checker #(
  .CREDIT_HOLD_CLOCKS (`GDC_CREDIT_HOLD_CLOCKS)
) u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .run                  (run),
  .slot_start           (slot.start),
  .slot_number          (slot.slot),
  .slot_issue           (slot.issue),
  .spectrum_complete    (spectrum.complete),
  .spectrum_buffer      (spectrum.buffer),
  .spectrum_subband     (spectrum.subband),
  .spectrum_frame       (spectrum.frame),
  .spectrum_overrun     (spectrum.overrun),
  .release_valid        (spectrum.release_valid),
  .release_buffer       (spectrum.release_buffer),
  .job_valid            (job.valid),
  .job_ready            (job.ready),
  .job_desc             (job.desc),
  .credit_valid         (credit.valid),
  .credit_channel       (credit.channel),
  .cond_load_req        (cond_ctx.load_req),
  .cond_load_channel    (cond_ctx.load_channel),
  .cond_store_valid     (cond_ctx.store_valid),
  .cond_store_channel   (cond_ctx.store_channel),
  .sym_load_req         (sym_ctx.load_req),
  .sym_load_channel     (sym_ctx.load_channel),
  .sym_store_valid      (sym_ctx.store_valid),
  .sym_store_channel    (sym_ctx.store_channel),
  .chan_done            (chan_access.done),
  .status_done          (status_access.done),
  .activate             (activate),
  .activate_at_boundary (activate_at_boundary),
  .run_mark             (run_mark),
  .issue_idle           (issue_idle),
  .changed              (changed),
  .active_enabled       (active_enabled),
  .active_buffer        (active_buffer),
  .old_valid            (u_commit.old_valid),
  .activation_frame     (activation_frame),
  .build_buffer         (build_buffer),
  .build_start          (build_start),
  .plan_busy            (plan_busy),
  .entry_write          (entry_write),
  .walk_entry_read      (walk_entry_read),
  .walk_entry_buffer    (walk_entry_buffer),
  .walk_list_read       (walk_list_read),
  .walk_list_buffer     (walk_list_buffer),
  .job_plan             (u_issue.job_plan),
  .retry_issue          (u_issue.retry_go),
  .forward_count        (u_issue.forward_count),
  .forward_subband      (u_issue.forward_oldest.subband),
  .forward_frame        (u_issue.forward_oldest.frame),
  .walk_count           (u_issue.walk_count)
);

bind gdc_scheduler_admit gdc_scheduler_admit_checker #(
  .POOL   (POOL),
  .TIME_W (TIME_W)
) u_admit_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .start        (start),
  .done         (done),
  .idle         (state == ADMIT_IDLE),
  .stepping     ((state == ADMIT_PRIME) || (state == ADMIT_STEP)),
  .clamping     (state == ADMIT_CLAMP),
  .release_time (release_time),
  .carried      (carried),
  .engine_free  (engine_free),
  .claim_time   (claim_time),
  .ready_time   (ready_time)
);
