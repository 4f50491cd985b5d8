rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/fft/gdc_fft_twiddle_rom.sv
rtl/fft/gdc_fft_saturate.sv
rtl/fft/gdc_fft_fifo.sv
rtl/fft/gdc_fft_ram_fifo.sv
rtl/fft/gdc_fft_stage.sv
rtl/fft/gdc_fft_twiddle.sv
rtl/fft/gdc_fft_reorder.sv
rtl/fft/gdc_fft.sv
rtl/fft/gdc_fft_checker.sv
rtl/fft/gdc_fft_stage_checker.sv
rtl/fft/gdc_fft_fifo_checker.sv
rtl/fft/gdc_fft_ram_fifo_checker.sv
rtl/fft/gdc_fft_reorder_checker.sv
rtl/fft/gdc_fft_bind.sv
rtl/tx/pfb/gdc_tx_pfb_lane.sv
rtl/pfb/gdc_pfb_coef.sv
rtl/tx/pfb/gdc_tx_pfb_history.sv
rtl/ram/gdc_stream_fifo.sv
rtl/pfb/gdc_run_control.sv
rtl/tx/pfb/gdc_tx_pfb.sv
rtl/tx/pfb/gdc_tx_pfb_checker.sv
rtl/tx/pfb/gdc_tx_pfb_bind.sv
rtl/pfb/gdc_pfb_coef_checker.sv
rtl/pfb/gdc_pfb_coef_bind.sv
rtl/pfb/gdc_run_control_checker.sv
rtl/pfb/gdc_run_control_bind.sv
rtl/ram/gdc_stream_fifo_checker.sv
rtl/ram/gdc_stream_fifo_bind.sv
dv/tx_pfb/tb_tx_pfb.sv
