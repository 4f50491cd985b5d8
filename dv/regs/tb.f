rtl/gdc_pkg.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_ctx_if.sv
rtl/regs/gdc_reg_access.sv
rtl/regs/gdc_regs.sv
rtl/regs/gdc_regs_checker.sv
rtl/regs/gdc_regs_bind.sv
rtl/regs/gdc_reg_access_checker.sv
rtl/regs/gdc_reg_access_bind.sv
dv/regs/tb_regs_unit.sv
dv/regs/tb_regs.sv
