rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_access_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/output/gdc_event_queue.sv
rtl/regs/gdc_reg_access.sv
rtl/tx/regs/gdc_tx_regs.sv
rtl/tx/regs/gdc_tx_regs_checker.sv
rtl/tx/regs/gdc_tx_regs_bind.sv
rtl/regs/gdc_reg_access_checker.sv
rtl/regs/gdc_reg_access_bind.sv
dv/tx_regs/tb_tx_regs_unit.sv
dv/tx_regs/tb_tx_regs.sv
