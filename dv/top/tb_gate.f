--timescale 1ns/1ps
+incdir+dv/top
+define+GDC_REDUCED
rtl/gdc_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_regs_dpi.c
dv/top/tb_top.sv
dv/ram/fakeram7_128x64.sv
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeram7_256x256.sv
dv/ram/fakeram7_256x32.sv
dv/ram/fakeregfile_128x64.sv
dv/ram/fakeregfile_32x46.sv
dv/ram/fakeregfile_64x64.sv
