# =============================================================================
# tx_scheduler.sby : transmit scheduler proofs and their cover traces
# =============================================================================

[tasks]
flight
checker
scenario scripted_timing scenario_depth
scenario_cover scripted_timing scenario_depth reach
timed timed_depth cut
timed_cover scripted_timing timed_depth reach cut cut_cover
driven driven_depth cut
driven_cover scripted_timing driven_depth reach cut cut_cover
free free_depth cut
free_cover scripted_timing free_depth reach cut cut_cover

[options]
flight: mode prove
flight: depth 8
checker: mode prove
checker: depth 2
scenario: mode bmc
timed: mode bmc
driven: mode bmc
free: mode bmc
reach: mode bmc
reach: expect fail
scenario_depth: depth 424
timed_depth: depth 228
driven_depth: depth 228
free_depth: depth 228

[engines]
# Signal correspondence merges equivalent registers before the timed run's
# unrolling, which takes about a third of the time per clock. Its failure
# trace would belong to the merged model, so a failure is run again without
# the merge for its trace.
flight: smtbmc bitwuzla
checker: smtbmc bitwuzla
scenario: abc bmc3
timed: abc &get; &scorr; &put; bmc3
driven: abc bmc3
free: abc bmc3
reach: abc bmc3

[script]
flight: read_slang -D GDC_FORMAL --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
checker: read_slang -D GDC_FORMAL --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
free: read_slang -D GDC_FORMAL -D GDC_FORMAL_PACED -D GDC_FORMAL_CUT --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
driven: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_PACED -D GDC_FORMAL_CUT --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
timed: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_PACED -D GDC_FORMAL_TICKS -D GDC_FORMAL_CUT --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_PACED -D GDC_FORMAL_SCENARIO --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_tx_scheduler_checker.sv gdc_tx_scheduler_bind.sv gdc_formal_tx_scheduler.sv
scenario_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_PACED -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
cut_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_PACED -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH -D GDC_FORMAL_CUT --top gdc_formal_tx_scheduler gdc_pkg.sv gdc_tx_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_done_if.sv gdc_tx_inverse_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_tx_scheduler_admit.sv gdc_tx_scheduler_issue.sv gdc_tx_scheduler_status.sv gdc_tx_scheduler.sv gdc_formal_tx_scheduler.sv
prep -top gdc_formal_tx_scheduler
memory_map
opt -fast
scenario: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
flight: chformal -assert -remove gdc_formal_tx_scheduler/* gdc_formal_tx_scheduler/a_one_in_flight gdc_formal_tx_scheduler/*a_inv_* gdc_formal_tx_scheduler/u_scheduler.u_checker.a_no_two_in_flight gdc_formal_tx_scheduler/u_scheduler.u_checker.a_done_of_in_flight %u %u %u %d
checker: chformal -assert -remove gdc_formal_tx_scheduler/* gdc_formal_tx_scheduler/a_inv_slot_queue gdc_formal_tx_scheduler/u_scheduler.u_checker.a_pace_range gdc_formal_tx_scheduler/u_scheduler.u_checker.a_pace_step gdc_formal_tx_scheduler/u_scheduler.u_checker.a_claim_free gdc_formal_tx_scheduler/u_scheduler.u_checker.a_activation_boundary gdc_formal_tx_scheduler/u_scheduler.u_checker.a_inverse_after_jobs gdc_formal_tx_scheduler/u_scheduler.u_checker.a_job_under_run gdc_formal_tx_scheduler/u_scheduler.u_checker.a_enabled_stable gdc_formal_tx_scheduler/u_scheduler.u_checker.a_job_stable gdc_formal_tx_scheduler/u_scheduler.u_checker.a_inverse_stable gdc_formal_tx_scheduler/u_scheduler.u_checker.a_retry_after_rest %u %u %u %u %u %u %u %u %u %u %d
timed: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
driven: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
free: chformal -assert -remove gdc_formal_tx_scheduler/*a_inv_*
reach: chformal -assert -remove gdc_formal_tx_scheduler/* gdc_formal_tx_scheduler/a_reach_covers %d
cut: cutpoint gdc_formal_tx_scheduler/u_scheduler.u_admit.done gdc_formal_tx_scheduler/u_scheduler.u_admit.rejected gdc_formal_tx_scheduler/u_scheduler.u_builder.admit_offending
cut: opt_clean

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
rtl/tx/scheduler/gdc_tx_scheduler_checker.sv
rtl/tx/scheduler/gdc_tx_scheduler_bind.sv
formal/gdc_formal_tx_scheduler.sv
