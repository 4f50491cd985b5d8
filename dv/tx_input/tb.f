+define+GDC_REDUCED
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_job_if.sv
rtl/tx/if/gdc_tx_fetch_if.sv
rtl/tx/if/gdc_tx_retire_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/tx/input/gdc_tx_input_arbiter.sv
rtl/tx/input/gdc_tx_input_retire_buffer.sv
rtl/tx/input/gdc_tx_input_poster.sv
rtl/tx/input/gdc_tx_input_late_queue.sv
rtl/ram/gdc_stream_fifo.sv
rtl/tx/input/gdc_tx_input.sv
rtl/tx/input/gdc_tx_input_checker.sv
rtl/tx/input/gdc_tx_input_bind.sv
rtl/ram/gdc_stream_fifo_checker.sv
rtl/ram/gdc_stream_fifo_bind.sv
dv/tx_input/tb_tx_input.sv
