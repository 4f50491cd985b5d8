-f dv/scheduler/tb.f
dv/scheduler_pool/tb_scheduler_pool.sv
