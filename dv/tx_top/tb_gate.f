--timescale 1ns/1ps
+define+GDC_REDUCED
dv/tx_top/tb_tx_top_pkg.sv
dv/tx_top/tb_tx_top.sv
dv/ram/fakeram7_128x64.sv
dv/ram/fakeram7_2048x39.sv
dv/ram/fakeram7_256x256.sv
dv/ram/fakeram7_256x32.sv
dv/ram/fakeregfile_128x64.sv
dv/ram/fakeregfile_32x46.sv
dv/ram/fakeregfile_64x64.sv
