rtl/gdc_pkg.sv
rtl/if/gdc_record_if.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_access_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/output/gdc_record_fifo.sv
rtl/output/gdc_event_queue.sv
rtl/output/gdc_output.sv
rtl/output/gdc_output_checker.sv
rtl/output/gdc_event_queue_checker.sv
rtl/output/gdc_output_bind.sv
dv/output/tb_output.sv
