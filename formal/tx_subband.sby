# =============================================================================
# tx_subband.sby : overlap-add half-block proofs and their cover trace
# =============================================================================

[tasks]
prove
prove_cover
pdr
tail

[options]
prove: mode prove
prove: depth 2
prove_cover: mode bmc
prove_cover: depth 6290
prove_cover: expect fail
prove_cover: vcd_sim on
pdr: mode prove
tail: mode bmc
tail: depth 4460
tail: vcd_sim on

[engines]
prove: smtbmc bitwuzla
prove_cover: abc bmc3
pdr: abc pdr
tail: abc bmc3

[script]
prove: read_slang -D GDC_FORMAL --top gdc_formal_tx_subband gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_tx_subband.sv gdc_formal_tx_subband.sv
pdr: read_slang -D GDC_FORMAL --top gdc_formal_tx_subband gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_tx_subband.sv gdc_formal_tx_subband.sv
tail: read_slang -D GDC_FORMAL -D GDC_FORMAL_TAIL --top gdc_formal_tx_subband gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_tx_subband.sv gdc_formal_tx_subband.sv
prove_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_subband gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_tx_subband.sv gdc_formal_tx_subband.sv
prep -top gdc_formal_tx_subband
memory_map
opt -fast
prove_cover: chformal -assert -remove gdc_formal_tx_subband/* gdc_formal_tx_subband/a_reach_covers %d

[files]
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/tx/subband/gdc_tx_subband.sv
formal/gdc_formal_tx_subband.sv
