# =============================================================================
# M46.eqy : load check against mutant M46, excess loop bound
# =============================================================================

# The load check is instantiated with its default POOL and MARGIN in every
# build. The proof runs at the full size. The extra pass writes one entry past
# the carried array, whose length CARRIED does not change between builds, and
# the build size changes only widths and time constants, so the full size
# stands for the reduced and formal builds.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories --top gdc_tx_scheduler_admit rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/tx/scheduler/gdc_tx_scheduler_admit.sv
prep -top gdc_tx_scheduler_admit
opt_clean

[gate]
read_slang --no-implicit-memories --top gdc_tx_scheduler_admit rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv build/mutants/M46/rtl/tx/scheduler/gdc_tx_scheduler_admit.sv
prep -top gdc_tx_scheduler_admit
opt_clean

[strategy sat]
use sat
depth 1
