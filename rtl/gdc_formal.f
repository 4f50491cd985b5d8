+define+GDC_FORMAL
-f rtl/gdc_full.f
