rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_inverse_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/condition/gdc_requantize.sv
rtl/fft/gdc_fft_twiddle_rom.sv
rtl/fft/gdc_fft_saturate.sv
rtl/fft/gdc_fft_fifo.sv
rtl/fft/gdc_fft_ram_fifo.sv
rtl/fft/gdc_fft_stage.sv
rtl/fft/gdc_fft_twiddle.sv
rtl/fft/gdc_fft_reorder.sv
rtl/fft/gdc_fft.sv
rtl/spectrum/gdc_profile_port.sv
rtl/tx/place/gdc_tx_place.sv
rtl/tx/subband/gdc_tx_subband.sv
rtl/tx/place/gdc_tx_place_checker.sv
rtl/tx/place/gdc_tx_place_bind.sv
rtl/spectrum/gdc_profile_port_checker.sv
rtl/spectrum/gdc_profile_port_bind.sv
rtl/tx/subband/gdc_tx_subband_checker.sv
rtl/tx/subband/gdc_tx_subband_bind.sv
dv/tx_place/tb_tx_place.sv
