# =============================================================================
# M27.eqy : plan builder against mutant M27, fill tag reset bound
# =============================================================================

[options]
splitnets on

[gold]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_scheduler_builder rtl/gdc_pkg.sv rtl/scheduler/gdc_scheduler_builder.sv
prep -top gdc_scheduler_builder
opt_clean

[gate]
read_slang --no-implicit-memories -D GDC_FORMAL --top gdc_scheduler_builder rtl/gdc_pkg.sv build/mutants/M27/rtl/scheduler/gdc_scheduler_builder.sv
prep -top gdc_scheduler_builder
opt_clean

[strategy sat]
use sat
depth 5
