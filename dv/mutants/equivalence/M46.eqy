# =============================================================================
# M46.eqy : load check against mutant M46, excess loop bound
# =============================================================================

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
