--timescale 1ns/1ps
-f rtl/gdc_reduced.f
-f rtl/gdc_tx_reduced.f
dv/tx_loopback/tb_tx_loopback_dpi.c
dv/tx_loopback/tb_tx_loopback.sv
