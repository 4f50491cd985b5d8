rtl/gdc_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_ctx_if.sv
rtl/condition/gdc_halfband_pkg.sv
rtl/condition/gdc_requantize.sv
rtl/condition/gdc_sine_table.sv
rtl/condition/gdc_sincos.sv
rtl/condition/gdc_halfband.sv
rtl/condition/gdc_condition.sv
rtl/condition/gdc_condition_checker.sv
rtl/condition/gdc_condition_bind.sv
dv/condition/tb_condition.sv
