rtl/gdc_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_spectrum_if.sv
rtl/if/gdc_job_if.sv
rtl/if/gdc_access_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/condition/gdc_requantize.sv
rtl/spectrum/gdc_profile_port.sv
rtl/spectrum/gdc_spectrum_select.sv
rtl/spectrum/gdc_spectrum_select_checker.sv
rtl/spectrum/gdc_spectrum_select_bind.sv
rtl/spectrum/gdc_profile_port_checker.sv
rtl/spectrum/gdc_profile_port_bind.sv
dv/spectrum/tb_spectrum.sv
