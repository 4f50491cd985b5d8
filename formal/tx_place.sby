# =============================================================================
# tx_place.sby : spectrum pool proofs and their cover trace
# =============================================================================

[tasks]
prove
prove_cover

[options]
prove: mode prove
prove: depth 12
prove_cover: mode bmc
prove_cover: depth 1320
prove_cover: expect fail

[engines]
prove: smtbmc yices
prove_cover: abc bmc3

[script]
prove: read_slang -D GDC_FORMAL --top gdc_formal_tx_place gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_tx_inverse_if.sv gdc_ram_sp.sv gdc_profile_port.sv gdc_requantize.sv gdc_tx_place.sv gdc_formal_tx_place.sv
prove_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_place gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_tx_inverse_if.sv gdc_ram_sp.sv gdc_profile_port.sv gdc_requantize.sv gdc_tx_place.sv gdc_formal_tx_place.sv
prep -top gdc_formal_tx_place
memory_map
opt -fast
prove_cover: chformal -assert -remove gdc_formal_tx_place/* gdc_formal_tx_place/a_reach_covers %d

[files]
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_access_if.sv
rtl/tx/if/gdc_tx_inverse_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/spectrum/gdc_profile_port.sv
rtl/condition/gdc_requantize.sv
rtl/tx/place/gdc_tx_place.sv
formal/gdc_formal_tx_place.sv
