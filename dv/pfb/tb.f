rtl/gdc_pkg.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_stream_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/pfb/gdc_pfb_lane.sv
rtl/pfb/gdc_pfb_coef.sv
rtl/pfb/gdc_pfb_overload.sv
rtl/pfb/gdc_run_control.sv
rtl/pfb/gdc_pfb.sv
rtl/pfb/gdc_pfb_checker.sv
rtl/pfb/gdc_pfb_bind.sv
rtl/pfb/gdc_pfb_coef_checker.sv
rtl/pfb/gdc_pfb_coef_bind.sv
rtl/pfb/gdc_run_control_checker.sv
rtl/pfb/gdc_run_control_bind.sv
dv/pfb/tb_pfb.sv
