+define+GDC_REDUCED
rtl/gdc_pkg.sv
rtl/tx/gdc_tx_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/tx/if/gdc_tx_job_if.sv
rtl/tx/if/gdc_tx_fetch_if.sv
rtl/tx/if/gdc_tx_retire_if.sv
rtl/tx/if/gdc_tx_done_if.sv
rtl/tx/if/gdc_tx_inverse_if.sv
rtl/tx/if/gdc_tx_timeline_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/ram/gdc_stream_fifo.sv
rtl/fft/gdc_fft_twiddle_rom.sv
rtl/fft/gdc_fft_saturate.sv
rtl/fft/gdc_fft_fifo.sv
rtl/fft/gdc_fft_ram_fifo.sv
rtl/fft/gdc_fft_stage.sv
rtl/fft/gdc_fft_twiddle.sv
rtl/fft/gdc_fft_reorder.sv
rtl/fft/gdc_fft.sv
rtl/condition/gdc_requantize.sv
rtl/condition/gdc_sine_table.sv
rtl/scheduler/gdc_scheduler_shadow.sv
rtl/scheduler/gdc_scheduler_builder.sv
rtl/scheduler/gdc_scheduler_plans.sv
rtl/scheduler/gdc_scheduler_commit.sv
rtl/scheduler/gdc_scheduler_marks.sv
rtl/scheduler/gdc_scheduler_events.sv
rtl/output/gdc_event_queue.sv
rtl/tx/input/gdc_tx_input_arbiter.sv
rtl/tx/input/gdc_tx_input_retire_buffer.sv
rtl/tx/input/gdc_tx_input_poster.sv
rtl/tx/input/gdc_tx_input_late_queue.sv
rtl/tx/input/gdc_tx_input.sv
rtl/tx/modulator/gdc_tx_mod_sincos.sv
rtl/tx/modulator/gdc_tx_mod_pulse.sv
rtl/tx/modulator/gdc_tx_mod_shaper.sv
rtl/tx/modulator/gdc_tx_modulator.sv
rtl/spectrum/gdc_profile_port.sv
rtl/tx/place/gdc_tx_place.sv
rtl/tx/subband/gdc_tx_subband.sv
rtl/tx/pfb/gdc_tx_pfb_lane.sv
rtl/pfb/gdc_pfb_coef.sv
rtl/tx/pfb/gdc_tx_pfb_history.sv
rtl/pfb/gdc_run_control.sv
rtl/tx/pfb/gdc_tx_pfb.sv
rtl/tx/scheduler/gdc_tx_scheduler_admit.sv
rtl/tx/scheduler/gdc_tx_scheduler_issue.sv
rtl/tx/scheduler/gdc_tx_scheduler_status.sv
rtl/tx/scheduler/gdc_tx_scheduler.sv
rtl/regs/gdc_reg_access.sv
rtl/tx/regs/gdc_tx_regs.sv
rtl/tx/gdc_tx_top.sv
