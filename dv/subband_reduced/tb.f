+define+GDC_REDUCED
-f dv/subband/tb.f
dv/subband_reduced/tb_subband_reduced.sv
