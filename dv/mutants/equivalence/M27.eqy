# =============================================================================
# M27.eqy : plan builders against mutant M27, fill tag reset bound
# =============================================================================

# The shell holds the builder of both schedulers, with the parameters that
# each scheduler gives it. The proof runs at the formal size, where the
# scheduler tests run. The extra pass of the loop writes one stage past the
# read tag pipeline, whose length PLAN_READ_LATENCY is the same in every
# build, and the build size changes only the width of each tag, so the
# formal size stands for the reduced and full builds.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_scheduler_builder rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/scheduler/gdc_scheduler_builder.sv dv/mutants/equivalence/gdc_eqy_scheduler_builder.sv
prep -top gdc_eqy_scheduler_builder
opt_clean

[gate]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_eqy_scheduler_builder rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv build/mutants/M27/rtl/scheduler/gdc_scheduler_builder.sv dv/mutants/equivalence/gdc_eqy_scheduler_builder.sv
prep -top gdc_eqy_scheduler_builder
opt_clean

[strategy sat]
use sat
depth 5
