# =============================================================================
# tx_pfb.sby : synthesis bank history proofs and their cover trace
# =============================================================================

[tasks]
prove
prove_numbers
prove_cover
wrap
wrap_cover

[options]
prove: mode prove
prove: depth 2
prove_numbers: mode prove
prove_numbers: depth 2
prove_cover: mode bmc
prove_cover: depth 2800
prove_cover: expect fail
wrap: mode bmc
wrap: depth 20600
wrap_cover: mode bmc
wrap_cover: depth 20600
wrap_cover: expect fail

[engines]
prove: smtbmc bitwuzla
prove_numbers: smtbmc bitwuzla
prove_cover: abc bmc3
wrap: abc bmc3
wrap_cover: abc bmc3

[script]
prove: read_slang -D GDC_FORMAL --top gdc_formal_tx_pfb gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_run_control.sv gdc_pfb_coef.sv gdc_formal_fft.sv gdc_tx_pfb_lane.sv gdc_tx_pfb_history.sv gdc_tx_pfb.sv gdc_formal_tx_pfb.sv
prove_numbers: read_slang -D GDC_FORMAL --top gdc_formal_tx_pfb gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_run_control.sv gdc_pfb_coef.sv gdc_formal_fft.sv gdc_tx_pfb_lane.sv gdc_tx_pfb_history.sv gdc_tx_pfb.sv gdc_formal_tx_pfb.sv
prove_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_pfb gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_run_control.sv gdc_pfb_coef.sv gdc_formal_fft.sv gdc_tx_pfb_lane.sv gdc_tx_pfb_history.sv gdc_tx_pfb.sv gdc_formal_tx_pfb.sv
wrap: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_WRAP --top gdc_formal_tx_pfb gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_run_control.sv gdc_pfb_coef.sv gdc_formal_fft.sv gdc_tx_pfb_lane.sv gdc_tx_pfb_history.sv gdc_tx_pfb.sv gdc_formal_tx_pfb.sv
wrap_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_WRAP -D GDC_FORMAL_REACH --top gdc_formal_tx_pfb gdc_pkg.sv gdc_tx_pkg.sv gdc_stream_if.sv gdc_access_if.sv gdc_event_if.sv gdc_tx_timeline_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_run_control.sv gdc_pfb_coef.sv gdc_formal_fft.sv gdc_tx_pfb_lane.sv gdc_tx_pfb_history.sv gdc_tx_pfb.sv gdc_formal_tx_pfb.sv
setattr -unset keep
prep -top gdc_formal_tx_pfb
memory_map
opt -fast
# The proof is split in two tasks, the transform numbers and everything
# else, and each task assumes the other's assertions one clock late. Together
# they prove every assertion by induction over time. A single query over
# every assertion gave no result within minutes.
prove: async2sync
prove_numbers: async2sync
prove: chformal -assert -delay 1 c:*a_inv_number* c:*a_history_number* %u
prove: chformal -assert2assume c:*a_inv_number* c:*a_history_number* %u
prove_numbers: chformal -assert -delay 1 c:* c:*a_inv_number* c:*a_history_number* %u %d
prove_numbers: chformal -assert2assume c:* c:*a_inv_number* c:*a_history_number* %u %d
prove_cover: chformal -assert -remove gdc_formal_tx_pfb/* gdc_formal_tx_pfb/a_reach_covers %d
wrap_cover: chformal -assert -remove gdc_formal_tx_pfb/* gdc_formal_tx_pfb/a_reach_covers %d

[files]
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/ram/gdc_stream_fifo.sv
rtl/pfb/gdc_run_control.sv
rtl/pfb/gdc_pfb_coef.sv
formal/gdc_formal_fft.sv
rtl/tx/pfb/gdc_tx_pfb_lane.sv
rtl/tx/pfb/gdc_tx_pfb_history.sv
rtl/tx/pfb/gdc_tx_pfb.sv
formal/gdc_formal_tx_pfb.sv
