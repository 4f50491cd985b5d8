# =============================================================================
# issue.sby : job issue proofs and their cover traces
# =============================================================================

[tasks]
bmc free
bmc_cover free scripted
scenario scenario_group
scenario_cover scenario_group scripted
progress progress_group
progress_cover progress_group scripted
flight

[options]
bmc: mode bmc
bmc_cover: mode bmc
scripted: expect fail
free: depth 48
scenario: mode bmc
scenario_cover: mode bmc
scenario_group: depth 150
progress: mode bmc
progress_cover: mode bmc
progress_group: depth 260
flight: mode prove
flight: depth 8

[engines]
bmc: abc bmc3
scenario: abc bmc3
progress: abc bmc3
scripted: abc bmc3
flight: smtbmc bitwuzla

[script]
bmc: read_slang -D GDC_FORMAL --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
progress: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
flight: read_slang -D GDC_FORMAL --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
bmc_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
scenario_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH -D GDC_FORMAL_SCENARIO_REACH --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
progress_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH -D GDC_FORMAL_SCENARIO_REACH --top gdc_formal_issue gdc_pkg.sv gdc_slot_if.sv gdc_spectrum_if.sv gdc_job_if.sv gdc_credit_if.sv gdc_subband_timer.sv gdc_scheduler_issue.sv gdc_formal_pool.sv gdc_formal_plans.sv gdc_formal_issue.sv
prep -top gdc_formal_issue
memory_map
opt -fast
bmc: chformal -assert -remove gdc_formal_issue/*a_inv_*
scenario: chformal -assert -remove gdc_formal_issue/*a_inv_*
progress: chformal -assert -remove gdc_formal_issue/* gdc_formal_issue/*a_owed_served gdc_formal_issue/a_plan_released_* %u %d
scripted: chformal -assert -remove gdc_formal_issue/* gdc_formal_issue/a_reach_covers %d
flight: chformal -assert -remove gdc_formal_issue/* gdc_formal_issue/a_one_in_flight gdc_formal_issue/*a_inv_* %u %d

[files]
rtl/gdc_pkg.sv
rtl/if/gdc_slot_if.sv
rtl/if/gdc_spectrum_if.sv
rtl/if/gdc_job_if.sv
rtl/if/gdc_credit_if.sv
rtl/subband/gdc_subband_timer.sv
rtl/scheduler/gdc_scheduler_issue.sv
formal/gdc_formal_pool.sv
formal/gdc_formal_plans.sv
formal/gdc_formal_issue.sv
