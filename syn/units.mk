# =============================================================================
# units.mk : receiver units timed and laid out alone
# =============================================================================

# Each unit is built behind its flat-port wrapper in syn/wrappers
SYN_UNITS = fft256 \
            fft1024 \
            fft128 \
            pfb \
            subband \
            spectrum \
            condition \
            scheduler \
            symbol \
            output \
            regs

SYN_TOP_fft256    = gdc_syn_fft
SYN_TOP_fft1024   = gdc_syn_fft
SYN_TOP_fft128    = gdc_syn_fft
SYN_TOP_pfb       = gdc_syn_pfb
SYN_TOP_subband   = gdc_syn_subband
SYN_TOP_spectrum  = gdc_syn_spectrum
SYN_TOP_condition = gdc_syn_condition
SYN_TOP_scheduler = gdc_syn_scheduler
SYN_TOP_symbol    = gdc_syn_symbol
SYN_TOP_output    = gdc_syn_output
SYN_TOP_regs      = gdc_regs

# Top parameters, as NAME=VALUE
SYN_PARAMS_fft256  = POINTS=256
SYN_PARAMS_fft1024 = POINTS=1024
SYN_PARAMS_fft128  = POINTS=128
