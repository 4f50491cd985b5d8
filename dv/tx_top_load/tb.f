--timescale 1ns/1ps
-f rtl/gdc_tx_full.f
dv/tx_top/tb_tx_top_pkg.sv
dv/tx_top_load/tb_tx_top_load_measure.c
dv/tx_top_load/tb_tx_top_load.sv
