# =============================================================================
# M22.eqy : Farrow interpolator against mutant M22, coefficient line bound
# =============================================================================

# The interpolator has no parameters and reads no constant that changes
# between builds, so one proof covers both instances in every build.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories --top gdc_farrow rtl/gdc_pkg.sv rtl/symbol/gdc_symbol_pkg.sv rtl/symbol/gdc_farrow.sv
prep -top gdc_farrow
opt_clean

[gate]
read_slang --no-implicit-memories --top gdc_farrow rtl/gdc_pkg.sv rtl/symbol/gdc_symbol_pkg.sv build/mutants/M22/rtl/symbol/gdc_farrow.sv
prep -top gdc_farrow
opt_clean

[strategy sat]
use sat
depth 5
