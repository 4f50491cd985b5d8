# =============================================================================
# M23.eqy : front end against mutant M23, capture pipe loop bound
# =============================================================================

[gold]
read_slang -D GDC_MACROS --top gdc_eqy_pfb rtl/gdc_pkg.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_sp.sv rtl/pfb/gdc_pfb_lane.sv rtl/pfb/gdc_pfb_coef.sv rtl/pfb/gdc_pfb_overload.sv rtl/pfb/gdc_run_control.sv rtl/pfb/gdc_pfb.sv dv/mutants/equivalence/gdc_eqy_macros.sv dv/mutants/equivalence/gdc_eqy_pfb.sv
prep -top gdc_eqy_pfb

[gate]
read_slang -D GDC_MACROS --top gdc_eqy_pfb rtl/gdc_pkg.sv rtl/if/gdc_access_if.sv rtl/if/gdc_event_if.sv rtl/if/gdc_stream_if.sv rtl/ram/gdc_ram_sp.sv rtl/pfb/gdc_pfb_lane.sv rtl/pfb/gdc_pfb_coef.sv rtl/pfb/gdc_pfb_overload.sv rtl/pfb/gdc_run_control.sv build/mutants/M23/rtl/pfb/gdc_pfb.sv dv/mutants/equivalence/gdc_eqy_macros.sv dv/mutants/equivalence/gdc_eqy_pfb.sv
prep -top gdc_eqy_pfb

[strategy sat]
use sat
depth 5
