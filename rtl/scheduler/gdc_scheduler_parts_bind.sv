// =============================================================================
// gdc_scheduler_parts_bind.sv : binds the shared scheduler part checkers
// =============================================================================

bind gdc_scheduler_commit gdc_scheduler_commit_checker #(
  .RECHECK (RECHECK)
) u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .running         (running),
  .commit_request  (commit_request),
  .commit_pending  (commit_pending),
  .commit_applied  (commit_applied),
  .commit_rejected (commit_rejected),
  .build_start     (build_start),
  .build_done      (build_done),
  .build_rejected  (build_rejected),
  .build_requested (build_requested),
  .built_valid     (built_valid),
  .boundary        (boundary),
  .immediate       (immediate),
  .activate        (activate),
  .recheck         (recheck),
  .idle_checked    (idle_checked),
  .active_valid    (active_valid),
  .active_buffer   (active_buffer),
  .old_valid       (old_valid),
  .plan_busy       (plan_busy)
);

bind gdc_scheduler_marks gdc_scheduler_marks_checker u_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .activate       (activate),
  .changed        (changed),
  .restart_all    (restart_all),
  .active_enabled (active_enabled),
  .issue_load     (issue_load),
  .issue_channel  (issue_channel),
  .issue_active   (issue_active),
  .restart_old    (restart_old),
  .restart_new    (restart_new),
  .status_blank   (status_blank),
  .status_armed   (status_armed)
);

bind gdc_scheduler_events gdc_scheduler_events_checker #(
  .APPLIED_KIND  (APPLIED_KIND),
  .REJECTED_KIND (REJECTED_KIND),
  .OVERRUN_KIND  (OVERRUN_KIND)
) u_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .activation_immediate (activation_immediate),
  .activation_frame     (activation_frame),
  .applied_waiting      (applied_waiting),
  .rejected_waiting     (rejected_waiting),
  .overrun_waiting      (overrun_waiting),
  .event_valid          (events.valid),
  .event_entry          (events.entry)
);
