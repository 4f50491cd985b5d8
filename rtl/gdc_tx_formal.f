+define+GDC_FORMAL
-f rtl/gdc_tx_full.f
