+incdir+dv/symbol
rtl/gdc_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_ctx_if.sv
rtl/if/gdc_credit_if.sv
rtl/if/gdc_record_if.sv
rtl/if/gdc_event_if.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/condition/gdc_sine_table.sv
rtl/condition/gdc_sincos.sv
-f rtl/symbol.f
rtl/symbol/gdc_symbol_checker.sv
rtl/symbol/gdc_symbol_bind.sv
dv/symbol/tb_symbol.sv
