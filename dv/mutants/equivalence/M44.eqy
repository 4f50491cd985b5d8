# =============================================================================
# M44.eqy : pulse shaper against mutant M44, one lane past the end
# =============================================================================

# The modulator instantiates the shaper with the shaper's default parameters,
# and the lane count does not change between builds, so one proof covers
# every build.

# The RAM wrapper and the sine and cosine unit are the same in both designs
# and are taken as black boxes.

[options]
splitnets on

[gold]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_tx_mod_shaper rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_1r1w.sv rtl/condition/gdc_sine_table.sv rtl/tx/modulator/gdc_tx_mod_sincos.sv rtl/tx/modulator/gdc_tx_mod_shaper.sv dv/mutants/equivalence/gdc_eqy_tx_mod_shaper.sv
blackbox gdc_ram_1r1w* gdc_tx_mod_sincos*
prep -top gdc_eqy_tx_mod_shaper
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_tx_mod_shaper rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_1r1w.sv rtl/condition/gdc_sine_table.sv rtl/tx/modulator/gdc_tx_mod_sincos.sv build/mutants/M44/rtl/tx/modulator/gdc_tx_mod_shaper.sv dv/mutants/equivalence/gdc_eqy_tx_mod_shaper.sv
blackbox gdc_ram_1r1w* gdc_tx_mod_sincos*
prep -top gdc_eqy_tx_mod_shaper
opt_clean

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
