--timescale 1ns/1ps
-f rtl/gdc_tx_full.f
rtl/fft/gdc_fft_checker.sv
rtl/fft/gdc_fft_stage_checker.sv
rtl/fft/gdc_fft_fifo_checker.sv
rtl/fft/gdc_fft_ram_fifo_checker.sv
rtl/fft/gdc_fft_reorder_checker.sv
rtl/fft/gdc_fft_bind.sv
rtl/tx/input/gdc_tx_input_checker.sv
rtl/tx/input/gdc_tx_input_bind.sv
rtl/tx/modulator/gdc_tx_modulator_checker.sv
rtl/tx/modulator/gdc_tx_modulator_bind.sv
rtl/tx/place/gdc_tx_place_checker.sv
rtl/tx/place/gdc_tx_place_bind.sv
rtl/spectrum/gdc_profile_port_checker.sv
rtl/spectrum/gdc_profile_port_bind.sv
rtl/tx/subband/gdc_tx_subband_checker.sv
rtl/tx/subband/gdc_tx_subband_bind.sv
rtl/tx/pfb/gdc_tx_pfb_checker.sv
rtl/tx/pfb/gdc_tx_pfb_bind.sv
rtl/pfb/gdc_pfb_coef_checker.sv
rtl/pfb/gdc_pfb_coef_bind.sv
rtl/pfb/gdc_run_control_checker.sv
rtl/pfb/gdc_run_control_bind.sv
rtl/ram/gdc_stream_fifo_checker.sv
rtl/ram/gdc_stream_fifo_bind.sv
rtl/tx/scheduler/gdc_tx_scheduler_checker.sv
rtl/tx/scheduler/gdc_tx_scheduler_bind.sv
rtl/scheduler/gdc_scheduler_commit_checker.sv
rtl/scheduler/gdc_scheduler_marks_checker.sv
rtl/scheduler/gdc_scheduler_events_checker.sv
rtl/scheduler/gdc_scheduler_parts_bind.sv
rtl/tx/regs/gdc_tx_regs_checker.sv
rtl/tx/regs/gdc_tx_regs_bind.sv
rtl/regs/gdc_reg_access_checker.sv
rtl/regs/gdc_reg_access_bind.sv
rtl/tx/gdc_tx_top_checker.sv
rtl/tx/gdc_tx_top_bind.sv
dv/tx_top/tb_tx_top_pkg.sv
dv/tx_top/tb_tx_top.sv
dv/tx_top/tb_tx_top_fetch.sv
