rtl/pfb/gdc_pfb_checker.sv
rtl/pfb/gdc_pfb_bind.sv
rtl/pfb/gdc_pfb_coef_checker.sv
rtl/pfb/gdc_pfb_coef_bind.sv
rtl/pfb/gdc_run_control_checker.sv
rtl/pfb/gdc_run_control_bind.sv
rtl/fft/gdc_fft_checker.sv
rtl/fft/gdc_fft_stage_checker.sv
rtl/fft/gdc_fft_fifo_checker.sv
rtl/fft/gdc_fft_ram_fifo_checker.sv
rtl/fft/gdc_fft_reorder_checker.sv
rtl/fft/gdc_fft_bind.sv
rtl/subband/gdc_subband_checker.sv
rtl/subband/gdc_subband_bind.sv
rtl/spectrum/gdc_spectrum_select_checker.sv
rtl/spectrum/gdc_spectrum_select_bind.sv
rtl/spectrum/gdc_profile_port_checker.sv
rtl/spectrum/gdc_profile_port_bind.sv
rtl/scheduler/gdc_scheduler_checker.sv
rtl/scheduler/gdc_scheduler_admit_checker.sv
rtl/scheduler/gdc_scheduler_bind.sv
rtl/scheduler/gdc_scheduler_commit_checker.sv
rtl/scheduler/gdc_scheduler_marks_checker.sv
rtl/scheduler/gdc_scheduler_events_checker.sv
rtl/scheduler/gdc_scheduler_parts_bind.sv
rtl/condition/gdc_condition_checker.sv
rtl/condition/gdc_condition_bind.sv
rtl/symbol/gdc_symbol_checker.sv
rtl/symbol/gdc_symbol_bind.sv
rtl/output/gdc_output_checker.sv
rtl/output/gdc_event_queue_checker.sv
rtl/output/gdc_output_bind.sv
rtl/regs/gdc_regs_checker.sv
rtl/regs/gdc_regs_bind.sv
rtl/regs/gdc_reg_access_checker.sv
rtl/regs/gdc_reg_access_bind.sv
