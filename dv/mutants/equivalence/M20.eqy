# =============================================================================
# M20.eqy : coefficient banks against mutant M20, reset value of error
# =============================================================================

# The module has no build-dependent parameter, so the receive instance and the
# synthesis bank instance of the shell cover the full, reduced and formal
# builds of both tops. The register files read error only in a clock with
# done, and the shell presents it so. The error and done registers stay out
# of the matched cut points, so that the induction sees them together.

[options]
splitnets on

[gold]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_pfb_coef rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_access_if.sv rtl/ram/gdc_ram_sp.sv rtl/pfb/gdc_pfb_coef.sv dv/mutants/equivalence/gdc_eqy_pfb_coef.sv
blackbox gdc_ram_sp*
prep -top gdc_eqy_pfb_coef
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_pfb_coef rtl/gdc_pkg.sv rtl/tx/gdc_tx_pkg.sv rtl/if/gdc_access_if.sv rtl/ram/gdc_ram_sp.sv build/mutants/M20/rtl/pfb/gdc_pfb_coef.sv dv/mutants/equivalence/gdc_eqy_pfb_coef.sv
blackbox gdc_ram_sp*
prep -top gdc_eqy_pfb_coef
opt_clean

[match *]
gold-nomatch *access.error*
gate-nomatch *access.error*
gold-nomatch *access.done*
gate-nomatch *access.done*

[strategy sat]
use sat
depth 5
