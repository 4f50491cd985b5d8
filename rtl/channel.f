rtl/condition/gdc_requantize.sv
rtl/spectrum/gdc_spectrum_select.sv
rtl/condition/gdc_halfband_pkg.sv
rtl/condition/gdc_sine_table.sv
rtl/condition/gdc_sincos.sv
rtl/condition/gdc_halfband.sv
rtl/condition/gdc_condition.sv
