# =============================================================================
# M51.eqy : job issue against mutant M51, slot queue reset bound
# =============================================================================

# The job issue is instantiated with its default queue depths in every build.
# The extra pass of the reset loop writes one entry past the slot queue, whose
# depth does not change between builds. The build size changes the channel
# and sub-band widths, the per-channel marks and the job pacing, none of which
# the dropped write reaches, so the proof runs at the formal size and stands
# for the reduced and full builds.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_tx_scheduler_issue rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/tx/if/gdc_tx_job_if.sv rtl/tx/if/gdc_tx_inverse_if.sv rtl/tx/if/gdc_tx_done_if.sv rtl/tx/scheduler/gdc_tx_scheduler_issue.sv dv/mutants/equivalence/gdc_eqy_tx_scheduler_issue.sv
prep -top gdc_eqy_tx_scheduler_issue
opt_clean

[gate]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_tx_scheduler_issue rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/tx/if/gdc_tx_job_if.sv rtl/tx/if/gdc_tx_inverse_if.sv rtl/tx/if/gdc_tx_done_if.sv build/mutants/M51/rtl/tx/scheduler/gdc_tx_scheduler_issue.sv dv/mutants/equivalence/gdc_eqy_tx_scheduler_issue.sv
prep -top gdc_eqy_tx_scheduler_issue
opt_clean

[strategy sat]
use sat
depth 1
