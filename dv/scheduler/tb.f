+define+GDC_FORMAL
+define+GDC_CREDIT_HOLD_CLOCKS=(16*gdc_pkg::SLOTS*gdc_pkg::SLOT_CLOCKS)
rtl/gdc_pkg.sv
rtl/if/gdc_slot_if.sv
rtl/if/gdc_spectrum_if.sv
rtl/if/gdc_job_if.sv
rtl/if/gdc_credit_if.sv
rtl/if/gdc_ctx_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/ram/gdc_ram_sp.sv
-f rtl/scheduler.f
rtl/scheduler/gdc_scheduler_checker.sv
rtl/scheduler/gdc_scheduler_admit_checker.sv
rtl/scheduler/gdc_scheduler_bind.sv
rtl/scheduler/gdc_scheduler_commit_checker.sv
rtl/scheduler/gdc_scheduler_marks_checker.sv
rtl/scheduler/gdc_scheduler_events_checker.sv
rtl/scheduler/gdc_scheduler_parts_bind.sv
dv/scheduler/tb_scheduler.sv
