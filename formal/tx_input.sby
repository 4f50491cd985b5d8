# =============================================================================
# tx_input.sby : symbol input proofs, queued blocks and one marked record
# =============================================================================

[tasks]
free
scenario
scenario_cover reach_scenario
records
records_cover reach_records

[options]
mode bmc
free: depth 20
scenario: depth 72
reach_scenario: depth 72
records: depth 36
reach_records: depth 36
reach_scenario: expect fail
reach_records: expect fail

[engines]
abc bmc3

[script]
free: read_slang -D GDC_FORMAL --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_JOBS -D GDC_FORMAL_SCENARIO --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
reach_scenario: read_slang -D GDC_FORMAL -D GDC_FORMAL_JOBS -D GDC_FORMAL_SCENARIO -D GDC_FORMAL_REACH --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
records: read_slang -D GDC_FORMAL -D GDC_FORMAL_JOBS --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
reach_records: read_slang -D GDC_FORMAL -D GDC_FORMAL_JOBS -D GDC_FORMAL_REACH --top gdc_formal_tx_input gdc_pkg.sv gdc_tx_pkg.sv gdc_event_if.sv gdc_tx_job_if.sv gdc_tx_fetch_if.sv gdc_tx_retire_if.sv gdc_tx_done_if.sv gdc_ram_sp.sv gdc_ram_1r1w.sv gdc_stream_fifo.sv gdc_tx_input_arbiter.sv gdc_tx_input_retire_buffer.sv gdc_tx_input_poster.sv gdc_tx_input_late_queue.sv gdc_tx_input.sv gdc_formal_tx_input.sv
prep -top gdc_formal_tx_input
memory_map
opt -fast
reach_scenario: chformal -assert -remove gdc_formal_tx_input/* gdc_formal_tx_input/a_reach_covers %d
reach_records: chformal -assert -remove gdc_formal_tx_input/* gdc_formal_tx_input/a_reach_covers %d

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
