# =============================================================================
# M16.eqy : front end against mutant M16, arithmetic or logical shift
# =============================================================================

# The front end has no parameters and reads no constant that changes between
# builds, so one proof covers every build. Its submodules are unchanged and
# are taken as black boxes that are the same in both designs, which leaves
# the control and rounding logic of gdc_pfb itself.

[options]
splitnets on

[gold]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_pfb rtl/gdc_pkg.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_sp.sv rtl/pfb/gdc_pfb_lane.sv rtl/pfb/gdc_pfb_coef.sv rtl/pfb/gdc_pfb_overload.sv rtl/pfb/gdc_run_control.sv rtl/pfb/gdc_pfb.sv dv/mutants/equivalence/gdc_eqy_pfb.sv
blackbox gdc_ram_sp* gdc_pfb_lane* gdc_pfb_coef* gdc_pfb_overload* gdc_run_control*
prep -top gdc_eqy_pfb
opt_clean

[gate]
read_slang --keep-hierarchy --no-implicit-memories --top gdc_eqy_pfb rtl/gdc_pkg.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_sp.sv rtl/pfb/gdc_pfb_lane.sv rtl/pfb/gdc_pfb_coef.sv rtl/pfb/gdc_pfb_overload.sv rtl/pfb/gdc_run_control.sv build/mutants/M16/rtl/pfb/gdc_pfb.sv dv/mutants/equivalence/gdc_eqy_pfb.sv
blackbox gdc_ram_sp* gdc_pfb_lane* gdc_pfb_coef* gdc_pfb_overload* gdc_run_control*
prep -top gdc_eqy_pfb
opt_clean

[strategy sat]
use sat
depth 1
