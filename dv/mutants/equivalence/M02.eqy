# =============================================================================
# M02.eqy : scheduler against mutant M02, reset value of start_primed
# =============================================================================

# The RAM wrappers are black boxes, the same in both designs, so that the
# context and plan memories are not split bit by bit. start_primed is read
# only together with start_seen, so both stay out of the matched cut points
# and the induction sees them side by side.

[gold]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv rtl/scheduler/gdc_scheduler.sv syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp*
prep -top gdc_syn_scheduler
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv build/mutants/M02/rtl/scheduler/gdc_scheduler.sv syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp*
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
