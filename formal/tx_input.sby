# =============================================================================
# tx_input.sby : symbol input proofs and their cover traces
# =============================================================================

[tasks]
prove_four unbounded
prove_four_cover reach
prove unbounded
prove_cover reach

[options]
unbounded: mode prove
unbounded: depth 8
reach: mode bmc
reach: depth 90
reach: expect fail

[engines]
unbounded: smtbmc yices
reach: abc bmc3

[script]
prove: read_slang -D GDC_FORMAL --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
prove_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
prove_four: read_slang -D GDC_FORMAL -G GHOSTS=4 --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
prove_four_cover: read_slang -D GDC_FORMAL -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH -G GHOSTS=4 --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
prep -top gdc_formal_tx_input
memory_map
opt -fast
reach: chformal -assert -remove gdc_formal_tx_input/* gdc_formal_tx_input/a_reach_covers %d

[files]
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_job_if.sv
rtl/tx/if/gdc_tx_fetch_if.sv
rtl/tx/if/gdc_tx_retire_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/ram/gdc_stream_fifo.sv
rtl/tx/input/gdc_tx_input_arbiter.sv
rtl/tx/input/gdc_tx_input_retire_buffer.sv
rtl/tx/input/gdc_tx_input_poster.sv
rtl/tx/input/gdc_tx_input_late_queue.sv
rtl/tx/input/gdc_tx_input.sv
formal/gdc_formal_tx_input.sv
