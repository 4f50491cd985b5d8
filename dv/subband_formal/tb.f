+define+GDC_FORMAL
+incdir+dv/subband
rtl/gdc_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_slot_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/subband/gdc_subband_timer.sv
rtl/subband/gdc_subband_buffer.sv
rtl/subband/gdc_subband_checker.sv
rtl/subband/gdc_subband_bind.sv
dv/subband_formal/tb_subband_formal.sv
