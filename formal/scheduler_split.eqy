# =============================================================================
# scheduler_split.eqy : receive scheduler before and after the shared parts
# =============================================================================

# The gold design is the receive scheduler from before its commit control,
# marks and events moved into modules of their own, and the gate design is
# the scheduler with those modules. make formal-scheduler-split fills in the
# path of the gold copy. The other submodules and the RAM wrappers are the
# same in both and are taken as black boxes. The gate's moved registers are
# renamed to their names in the gold design, and the rest of the names inside
# the new instances are hidden, so that every register is matched.
#
# The proof runs at the formal size. The moved logic is the same text with
# the same package widths, and the channel count only sets the length of the
# mark vectors, so the formal size stands for the reduced and full builds.

[gold]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv @REFERENCE@ syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp* gdc_scheduler_shadow* gdc_scheduler_builder* gdc_scheduler_admit* gdc_scheduler_plans* gdc_scheduler_issue* gdc_scheduler_context*
prep -top gdc_syn_scheduler
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories -D GDC_FORMAL --top gdc_syn_scheduler rtl/gdc_pkg.sv rtl/if/gdc_slot_if.sv rtl/if/gdc_spectrum_if.sv rtl/if/gdc_job_if.sv rtl/if/gdc_credit_if.sv rtl/if/gdc_ctx_if.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/ram/gdc_ram_sp.sv rtl/scheduler/gdc_scheduler_shadow.sv rtl/scheduler/gdc_scheduler_builder.sv rtl/scheduler/gdc_scheduler_admit.sv rtl/scheduler/gdc_scheduler_plans.sv rtl/scheduler/gdc_scheduler_commit.sv rtl/scheduler/gdc_scheduler_marks.sv rtl/scheduler/gdc_scheduler_events.sv rtl/scheduler/gdc_scheduler_issue.sv rtl/scheduler/gdc_scheduler_context.sv rtl/scheduler/gdc_scheduler.sv syn/wrappers/gdc_syn_scheduler.sv
blackbox gdc_ram_sp* gdc_scheduler_shadow* gdc_scheduler_builder* gdc_scheduler_admit* gdc_scheduler_plans* gdc_scheduler_issue* gdc_scheduler_context*
prep -top gdc_syn_scheduler
setattr -mod -set keep_hierarchy 1 gdc_scheduler$*
flatten
cd gdc_scheduler$gdc_syn_scheduler.u_scheduler
rename u_commit.build_requested build_requested
rename u_commit.built_valid built_valid
rename u_commit.old_valid old_valid
rename u_commit.release_old release_old
rename u_marks.issue_active issue_active
rename u_marks.restart_new restart_new
rename u_marks.restart_old restart_old
rename u_marks.status_armed status_armed
rename u_marks.status_wait_new status_wait_new
rename u_events.applied_waiting applied_waiting
rename u_events.overrun_info overrun_info
rename u_events.overrun_waiting overrun_waiting
rename u_events.rejected_info rejected_info
rename u_events.rejected_waiting rejected_waiting
rename -hide w:u_commit.* w:u_marks.* w:u_events.*
cd
opt_clean

[strategy sat]
use sat
depth 5
