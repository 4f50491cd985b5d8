# =============================================================================
# M51.eqy : slot queue of the job issue against mutant M51
# =============================================================================

# The job issue is instantiated with its default queue depths in every build.
# The extra pass of the reset loop writes one entry past the slot queue, whose
# depth does not change between builds. The build size changes the channel
# and sub-band widths, the per-channel marks and the job pacing, none of which
# the dropped write reaches, so the proof runs at the formal size and stands
# for the reduced and full builds.

# The two copies differ only in the reset of the slot queue, and the rest of
# the job issue reads the queue only through its registers. Both designs are
# therefore cut to the queue: every register of it becomes an output, the pop
# becomes a free input, and the other ports are dropped with the logic that
# only they read.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_tx_scheduler_issue rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/tx/if/gdc_tx_job_if.sv rtl/tx/if/gdc_tx_inverse_if.sv rtl/tx/if/gdc_tx_done_if.sv rtl/tx/scheduler/gdc_tx_scheduler_issue.sv dv/mutants/equivalence/gdc_eqy_tx_scheduler_issue.sv
prep -top gdc_eqy_tx_scheduler_issue
flatten
delete -port o:*
expose -input w:u_issue.slot_pop
expose w:u_issue.slot_queue w:u_issue.slot_head w:u_issue.slot_tail w:u_issue.slot_count w:u_issue.queued_plan
opt_clean

[gate]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_tx_scheduler_issue rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/tx/if/gdc_tx_job_if.sv rtl/tx/if/gdc_tx_inverse_if.sv rtl/tx/if/gdc_tx_done_if.sv build/mutants/M51/rtl/tx/scheduler/gdc_tx_scheduler_issue.sv dv/mutants/equivalence/gdc_eqy_tx_scheduler_issue.sv
prep -top gdc_eqy_tx_scheduler_issue
flatten
delete -port o:*
expose -input w:u_issue.slot_pop
expose w:u_issue.slot_queue w:u_issue.slot_head w:u_issue.slot_tail w:u_issue.slot_count w:u_issue.queued_plan
opt_clean

# Every bit of the queue is written through the same tail decode, which each
# bit's partition would repeat
[partition gdc_eqy_tx_scheduler_issue]
merge u_issue.slot_queue*

[strategy sat]
use sat
depth 1
