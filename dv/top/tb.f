--timescale 1ns/1ps
+incdir+dv/top
-f rtl/gdc_full.f
-f dv/top/tb_checkers.f
dv/top/tb_top_pkg.sv
dv/top/tb_stream_monitor.sv
dv/top/tb_pool_checker.sv
dv/top/tb_monitor_bind.sv
dv/top/tb_pool_bind.sv
dv/top/tb_event_monitor.sv
dv/top/tb_event_bind.sv
dv/top/tb_regs_dpi.c
dv/top/tb_top.sv
