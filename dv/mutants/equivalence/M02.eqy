# =============================================================================
# M02.eqy : scheduler against mutant M02, reset value of start_primed
# =============================================================================

# The RAM wrappers and the scheduler's nine submodules are unchanged and are
# taken as black boxes that are the same in both designs, which leaves the
# logic of gdc_scheduler itself. start_primed is read only together with start_seen,
# so both stay out of the matched cut points and the induction sees them side
# by side. Both flags and the forward push they gate are single bits whose
# logic reads no build size, so the formal build, where the scheduler tests
# run, stands for the reduced and full builds.

[gold]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_commit.sv rtl/scheduler/gdc_scheduler_marks.sv rtl/scheduler/gdc_scheduler_events.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv rtl/scheduler/gdc_scheduler.sv syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp* gdc_scheduler_shadow* gdc_scheduler_builder* gdc_scheduler_admit* gdc_scheduler_plans* gdc_scheduler_commit* gdc_scheduler_marks* gdc_scheduler_events* gdc_scheduler_issue* gdc_scheduler_context*
prep -top gdc_syn_scheduler
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_commit.sv rtl/scheduler/gdc_scheduler_marks.sv rtl/scheduler/gdc_scheduler_events.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv build/mutants/M02/rtl/scheduler/gdc_scheduler.sv syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp* gdc_scheduler_shadow* gdc_scheduler_builder* gdc_scheduler_admit* gdc_scheduler_plans* gdc_scheduler_commit* gdc_scheduler_marks* gdc_scheduler_events* gdc_scheduler_issue* gdc_scheduler_context*
prep -top gdc_syn_scheduler
opt_clean

[match gdc_syn_scheduler.u_scheduler]
gold-nomatch *start_primed*
gate-nomatch *start_primed*
gold-nomatch *start_seen*
gate-nomatch *start_seen*

[strategy sat]
use sat
depth 5
