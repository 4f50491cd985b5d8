rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/ram/gdc_ram_sp.sv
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
dv/fft/tb_fft_harness.sv
dv/fft/tb_fft.sv
