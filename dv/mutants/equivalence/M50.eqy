# =============================================================================
# M50.eqy : modulator against mutant M50, advance shift
# =============================================================================

# The shifted value is WHOLE_W bits wide and the cast keeps ADVANCE_W bits,
# and neither width changes between builds, so the full size stands for the
# reduced and formal builds.

[options]
splitnets on

[gold]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_tx_modulator rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_stream_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_access_if.sv rtl/tx/if/gdc_tx_fetch_if.sv rtl/tx/if/gdc_tx_retire_if.sv rtl/ram/gdc_ram_sp.sv rtl/ram/gdc_ram_1r1w.sv rtl/condition/gdc_sine_table.sv rtl/tx/modulator/gdc_tx_mod_sincos.sv rtl/tx/modulator/gdc_tx_mod_pulse.sv rtl/tx/modulator/gdc_tx_mod_shaper.sv rtl/tx/modulator/gdc_tx_modulator.sv dv/mutants/equivalence/gdc_eqy_tx_modulator.sv
blackbox gdc_ram_sp* gdc_ram_1r1w* gdc_tx_mod_pulse* gdc_tx_mod_shaper*
prep -top gdc_eqy_tx_modulator
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_tx_modulator rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_stream_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_access_if.sv rtl/tx/if/gdc_tx_fetch_if.sv rtl/tx/if/gdc_tx_retire_if.sv rtl/ram/gdc_ram_sp.sv rtl/ram/gdc_ram_1r1w.sv rtl/condition/gdc_sine_table.sv rtl/tx/modulator/gdc_tx_mod_sincos.sv rtl/tx/modulator/gdc_tx_mod_pulse.sv rtl/tx/modulator/gdc_tx_mod_shaper.sv build/mutants/M50/rtl/tx/modulator/gdc_tx_modulator.sv dv/mutants/equivalence/gdc_eqy_tx_modulator.sv
blackbox gdc_ram_sp* gdc_ram_1r1w* gdc_tx_mod_pulse* gdc_tx_mod_shaper*
prep -top gdc_eqy_tx_modulator
opt_clean

# Most partitions close in one step. The three registers of the job's front
# timing are loaded without reset, and induction does not close on them, so
# they fall through to pdr.
[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr

# Each bit of the symbol codes is its own partition by default, and each of
# them repeats the walk of four slots, which takes sat seconds. Merged, the
# codes share that logic and close in one partition.
[partition gdc_eqy_tx_modulator.u_modulator]
merge *codes*
