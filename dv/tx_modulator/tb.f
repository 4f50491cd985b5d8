rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_event_if.sv
rtl/if/gdc_access_if.sv
rtl/tx/if/gdc_tx_fetch_if.sv
rtl/tx/if/gdc_tx_retire_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/condition/gdc_sine_table.sv
rtl/tx/modulator/gdc_tx_mod_sincos.sv
rtl/tx/modulator/gdc_tx_mod_pulse.sv
rtl/tx/modulator/gdc_tx_mod_shaper.sv
rtl/tx/modulator/gdc_tx_modulator.sv
rtl/tx/modulator/gdc_tx_modulator_checker.sv
rtl/tx/modulator/gdc_tx_modulator_bind.sv
dv/tx_modulator/tb_tx_modulator.sv
