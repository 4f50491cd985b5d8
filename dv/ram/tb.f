+define+GDC_MACROS
rtl/gdc_pkg.sv
rtl/ram/gdc_ram_sp.sv
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeram7_256x32.sv
dv/ram/tb_ram.sv
