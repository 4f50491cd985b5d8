rtl/scheduler/gdc_scheduler_shadow.sv
rtl/scheduler/gdc_scheduler_builder.sv
rtl/scheduler/gdc_scheduler_admit.sv
rtl/scheduler/gdc_scheduler_plans.sv
rtl/scheduler/gdc_scheduler_commit.sv
rtl/scheduler/gdc_scheduler_marks.sv
rtl/scheduler/gdc_scheduler_events.sv
rtl/scheduler/gdc_scheduler_issue.sv
rtl/scheduler/gdc_scheduler_context.sv
rtl/scheduler/gdc_scheduler.sv
