rtl/gdc_pkg.sv
rtl/condition/gdc_halfband_pkg.sv
rtl/symbol/gdc_symbol_pkg.sv
rtl/if/gdc_stream_if.sv
rtl/if/gdc_job_if.sv
rtl/if/gdc_slot_if.sv
rtl/if/gdc_spectrum_if.sv
rtl/if/gdc_credit_if.sv
rtl/if/gdc_record_if.sv
rtl/if/gdc_ctx_if.sv
rtl/if/gdc_access_if.sv
rtl/if/gdc_event_if.sv
rtl/ram/gdc_ram_sp.sv
rtl/ram/gdc_ram_1r1w.sv
rtl/pfb/gdc_pfb_lane.sv
rtl/pfb/gdc_pfb_coef.sv
rtl/pfb/gdc_pfb_overload.sv
rtl/pfb/gdc_run_control.sv
rtl/pfb/gdc_pfb.sv
rtl/subband/gdc_subband_timer.sv
rtl/subband/gdc_subband_buffer.sv
rtl/fft/gdc_fft_twiddle_rom.sv
rtl/fft/gdc_fft_saturate.sv
rtl/fft/gdc_fft_fifo.sv
rtl/fft/gdc_fft_ram_fifo.sv
rtl/fft/gdc_fft_stage.sv
rtl/fft/gdc_fft_twiddle.sv
rtl/fft/gdc_fft_reorder.sv
rtl/fft/gdc_fft.sv
rtl/condition/gdc_requantize.sv
rtl/spectrum/gdc_profile_port.sv
rtl/spectrum/gdc_spectrum_select.sv
rtl/condition/gdc_sine_table.sv
rtl/condition/gdc_sincos.sv
rtl/condition/gdc_halfband.sv
rtl/condition/gdc_condition.sv
rtl/scheduler/gdc_scheduler_shadow.sv
rtl/scheduler/gdc_scheduler_builder.sv
rtl/scheduler/gdc_scheduler_admit.sv
rtl/scheduler/gdc_scheduler_plans.sv
rtl/scheduler/gdc_scheduler_commit.sv
rtl/scheduler/gdc_scheduler_marks.sv
rtl/scheduler/gdc_scheduler_events.sv
rtl/scheduler/gdc_scheduler_issue.sv
rtl/scheduler/gdc_scheduler_context.sv
rtl/scheduler/gdc_scheduler.sv
rtl/symbol/gdc_agc.sv
rtl/symbol/gdc_farrow.sv
rtl/symbol/gdc_timing.sv
rtl/symbol/gdc_phase_detector.sv
rtl/symbol/gdc_lock.sv
rtl/symbol/gdc_carrier.sv
rtl/symbol/gdc_symbol_engine.sv
rtl/output/gdc_record_fifo.sv
rtl/output/gdc_event_queue.sv
rtl/output/gdc_output.sv
rtl/regs/gdc_reg_access.sv
rtl/regs/gdc_regs.sv
rtl/gdc_top.sv
