# =============================================================================
# tx_scheduler.sby : transmit scheduler proofs and their cover traces
# =============================================================================

[tasks]
flight
scenario scripted_timing trace_depth
scenario_cover scripted_timing trace_depth reach
driven trace_depth
driven_cover scripted_timing trace_depth reach
timed trace_depth
timed_cover scripted_timing trace_depth reach
free free_depth
free_cover scripted_timing free_depth reach

[options]
flight: mode prove
flight: depth 8
scenario: mode bmc
driven: mode bmc
timed: mode bmc
free: mode bmc
reach: mode bmc
reach: expect fail
trace_depth: depth 372
free_depth: depth 372

[engines]
flight: smtbmc bitwuzla
scenario: abc bmc3
driven: abc bmc3
timed: abc bmc3
free: abc bmc3
reach: abc bmc3

[script]
flight: read_slang -D GDC_FORMAL --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
free: read_slang -D GDC_FORMAL --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
driven: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
timed: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_TICKS --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_SCENARIO --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
reach: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
prep -top gdc_formal_tx_scheduler
memory_map
opt -fast
flight: chformal -assert -remove gdc_formal_tx_scheduler/* gdc_formal_tx_scheduler/a_one_in_flight gdc_formal_tx_scheduler/*a_inv_* %u %d
scenario: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
driven: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
timed: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
free: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
reach: chformal -assert -remove gdc_formal_tx_scheduler/* gdc_formal_tx_scheduler/a_reach_covers %d

[files]
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_job_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/tx/if/gdc_tx_inverse_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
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
formal/gdc_formal_tx_scheduler.sv
