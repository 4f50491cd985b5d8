rtl/symbol/gdc_symbol_pkg.sv
rtl/symbol/gdc_agc.sv
rtl/symbol/gdc_farrow.sv
rtl/symbol/gdc_timing.sv
rtl/symbol/gdc_phase_detector.sv
rtl/symbol/gdc_lock.sv
rtl/symbol/gdc_carrier.sv
rtl/symbol/gdc_symbol_engine.sv
