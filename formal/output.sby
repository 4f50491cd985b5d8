# =============================================================================
# output.sby : record path proof, engine record port to output stream
# =============================================================================

[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D GDC_FORMAL --top gdc_formal_output gdc_pkg.sv gdc_record_if.sv gdc_event_if.sv gdc_access_if.sv gdc_ram_sp.sv gdc_record_fifo.sv gdc_event_queue.sv gdc_output.sv gdc_formal_output.sv
prep -top gdc_formal_output
memory_map
opt -fast

[files]
rtl/gdc_pkg.sv
rtl/if/gdc_record_if.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_access_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/output/gdc_record_fifo.sv
rtl/output/gdc_event_queue.sv
rtl/output/gdc_output.sv
formal/gdc_formal_output.sv
