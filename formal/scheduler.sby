# =============================================================================
# scheduler.sby : scheduler proofs and their cover traces
# =============================================================================

[tasks]
bmc free
bmc_cover free scripted
flight
admitted frames
admitted_cover frames scripted
scenario scenario_group
scenario_cover scenario_group scripted
restart scenario_group
restart_cover scenario_group scripted
admitted_deep deep
admitted_deep_cover deep scripted
progress progress_group
progress_cover progress_group scripted

[options]
bmc: mode bmc
bmc_cover: mode bmc
scripted: expect fail
free: depth 72
flight: mode prove
flight: depth 8
admitted: mode bmc
admitted_cover: mode bmc
frames: depth 182
scenario: mode bmc
scenario_cover: mode bmc
restart: mode bmc
restart_cover: mode bmc
scenario_group: depth 280
admitted_deep: mode bmc
admitted_deep_cover: mode bmc
deep: depth 226
progress: mode bmc
progress_cover: mode bmc
progress_group: depth 380

[engines]
bmc: abc bmc3
flight: smtbmc bitwuzla
admitted: smtbmc yices
scripted: abc bmc3
scenario: abc bmc3
restart: abc bmc3
admitted_deep: smtbmc yices
progress: abc bmc3

[script]
bmc: read_slang -D GDC_FORMAL --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
flight: read_slang -D GDC_FORMAL --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
bmc_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
admitted: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
admitted_deep: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
admitted_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
progress: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
restart: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
scenario_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_REACH -D GDC_FORMAL_SCENARIO_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
progress_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_REACH -D GDC_FORMAL_SCENARIO_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
restart_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_REACH -D GDC_FORMAL_SCENARIO_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
admitted_deep_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_ADMITTED -D GDC_FORMAL_SCRIPT -D GDC_FORMAL_REACH --top gdc_formal_scheduler gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_ctx_if.sv gdc_access_if.sv gdc_event_if.sv gdc_ram_sp.sv gdc_subband_timer.sv gdc_scheduler_shadow.sv gdc_scheduler_builder.sv gdc_scheduler_admit.sv gdc_scheduler_plans.sv gdc_scheduler_commit.sv gdc_scheduler_marks.sv gdc_scheduler_events.sv gdc_scheduler_issue.sv gdc_scheduler_context.sv gdc_scheduler.sv gdc_formal_pool.sv gdc_formal_scheduler.sv
prep -top gdc_formal_scheduler
memory_map
opt -fast
bmc: chformal -assert -remove gdc_formal_scheduler/*a_inv_*
scenario: chformal -assert -remove gdc_formal_scheduler/*a_inv_* gdc_formal_scheduler/*a_restart_* gdc_formal_scheduler/*a_owed_served gdc_formal_scheduler/a_forward_issue gdc_formal_scheduler/a_commit_progress
restart: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/a_restart_* %d
admitted: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/a_no_overrun %d
admitted_deep: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/a_no_overrun %d
progress: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/*a_owed_served gdc_formal_scheduler/a_forward_issue gdc_formal_scheduler/a_commit_progress %u %u %d
scripted: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/a_reach_covers %d
flight: chformal -assert -remove gdc_formal_scheduler/* gdc_formal_scheduler/a_one_in_flight gdc_formal_scheduler/*a_inv_* %u %d

[files]
rtl/gdc_pkg.sv
rtl/if/gdc_slot_if.sv
rtl/if/gdc_spectrum_if.sv
rtl/if/gdc_job_if.sv
rtl/if/gdc_credit_if.sv
rtl/if/gdc_ctx_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/subband/gdc_subband_timer.sv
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
formal/gdc_formal_pool.sv
formal/gdc_formal_scheduler.sv
