rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/tx/if/gdc_tx_job_if.sv
rtl/tx/if/gdc_tx_inverse_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/scheduler/gdc_scheduler_shadow.sv
rtl/scheduler/gdc_scheduler_builder.sv
rtl/scheduler/gdc_scheduler_plans.sv
rtl/scheduler/gdc_scheduler_commit.sv
rtl/scheduler/gdc_scheduler_marks.sv
rtl/scheduler/gdc_scheduler_events.sv
rtl/tx/scheduler/gdc_tx_scheduler_admit.sv
rtl/tx/scheduler/gdc_tx_scheduler_issue.sv
rtl/tx/scheduler/gdc_tx_scheduler_status.sv
rtl/tx/scheduler/gdc_tx_scheduler.sv
rtl/tx/scheduler/gdc_tx_scheduler_checker.sv
rtl/tx/scheduler/gdc_tx_scheduler_bind.sv
rtl/scheduler/gdc_scheduler_commit_checker.sv
rtl/scheduler/gdc_scheduler_marks_checker.sv
rtl/scheduler/gdc_scheduler_events_checker.sv
rtl/scheduler/gdc_scheduler_parts_bind.sv
dv/tx_scheduler/tb_tx_scheduler.sv
