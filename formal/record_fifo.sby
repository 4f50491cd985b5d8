# =============================================================================
# record_fifo.sby : record FIFO proof and covers
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D GDC_FORMAL --top gdc_formal_record_fifo gdc_pkg.sv gdc_ram_sp.sv gdc_record_fifo.sv gdc_formal_record_fifo.sv
prep -top gdc_formal_record_fifo
memory_map
opt -fast

[files]
rtl/gdc_pkg.sv
rtl/ram/gdc_ram_sp.sv
rtl/output/gdc_record_fifo.sv
formal/gdc_formal_record_fifo.sv
