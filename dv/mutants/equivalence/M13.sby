# =============================================================================
# M13.sby : fold sum bound behind mutant M13
# =============================================================================

# The front end and its lanes read no constant that changes between builds,
# so one proof covers every build.

[tasks]
lane
fold

[options]
mode prove
lane: depth 6

[engines]
lane: smtbmc bitwuzla
fold: abc pdr

[script]
lane: read_slang --top gdc_fold_lane_bound gdc_pkg.sv gdc_pfb_lane.sv gdc_fold_terms.sv gdc_fold_lane_bound.sv
lane: prep -flatten -top gdc_fold_lane_bound
fold: read_slang --top gdc_eqy_pfb gdc_pkg.sv gdc_access_if.sv gdc_event_if.sv gdc_stream_if.sv gdc_ram_sp.sv gdc_pfb_lane.sv gdc_pfb_coef.sv gdc_pfb_overload.sv gdc_run_control.sv gdc_pfb.sv gdc_eqy_pfb.sv gdc_fold_terms.sv gdc_fold_check.sv gdc_fold_bind.sv
fold: prep -flatten -top gdc_eqy_pfb
fold: delete -output
fold: opt_clean
fold: memory_map
fold: opt -fast

[files]
lane: rtl/gdc_pkg.sv
lane: rtl/pfb/gdc_pfb_lane.sv
lane: dv/mutants/equivalence/gdc_fold_terms.sv
lane: dv/mutants/equivalence/gdc_fold_lane_bound.sv
fold: rtl/gdc_pkg.sv
fold: rtl/if/gdc_access_if.sv
fold: rtl/if/gdc_event_if.sv
fold: rtl/if/gdc_stream_if.sv
fold: rtl/ram/gdc_ram_sp.sv
fold: rtl/pfb/gdc_pfb_lane.sv
fold: rtl/pfb/gdc_pfb_coef.sv
fold: rtl/pfb/gdc_pfb_overload.sv
fold: rtl/pfb/gdc_run_control.sv
fold: rtl/pfb/gdc_pfb.sv
fold: dv/mutants/equivalence/gdc_eqy_pfb.sv
fold: dv/mutants/equivalence/gdc_fold_terms.sv
fold: dv/mutants/equivalence/gdc_fold_check.sv
fold: dv/mutants/equivalence/gdc_fold_bind.sv
