# =============================================================================
# units.mk : receiver and transmitter units built alone
# =============================================================================

# Each unit is built behind its flat-port wrapper in syn/wrappers
SYN_RX_UNITS = fft256 \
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

# The transmitter's FFTs differ from the receiver's in direction and word
# lengths, so each is laid out as a unit of its own
SYN_TX_UNITS = tx_regs \
               tx_input \
               tx_scheduler \
               tx_place \
               tx_subband \
               tx_modulator \
               tx_pfb \
               tx_fft128 \
               tx_fft1024

SYN_UNITS = $(SYN_RX_UNITS) $(SYN_TX_UNITS)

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

SYN_TOP_tx_regs      = gdc_syn_tx_regs
SYN_TOP_tx_input     = gdc_syn_tx_input
SYN_TOP_tx_scheduler = gdc_syn_tx_scheduler
SYN_TOP_tx_place     = gdc_syn_tx_place
SYN_TOP_tx_subband   = gdc_syn_tx_subband
SYN_TOP_tx_modulator = gdc_syn_tx_modulator
SYN_TOP_tx_pfb       = gdc_syn_tx_pfb
SYN_TOP_tx_fft128    = gdc_syn_tx_fft
SYN_TOP_tx_fft1024   = gdc_syn_tx_fft

# Top parameters, as NAME=VALUE
SYN_PARAMS_fft256     = POINTS=256
SYN_PARAMS_fft1024    = POINTS=1024
SYN_PARAMS_fft128     = POINTS=128
SYN_PARAMS_tx_fft128  = POINTS=128
SYN_PARAMS_tx_fft1024 = POINTS=1024

# =============================================================================
# Sources of each block
# =============================================================================

# Block of a unit, rx or tx
syn_block = $(if $(filter $(SYN_TX_UNITS),$(1)),tx,rx)

SYN_FULL_rx     = rtl/gdc_full.f
SYN_FULL_tx     = rtl/gdc_tx_full.f
SYN_REDUCED_rx  = rtl/gdc_reduced.f
SYN_REDUCED_tx  = rtl/gdc_tx_reduced.f
SYN_SDC_rx      = syn/gdc_top.sdc
SYN_SDC_tx      = syn/gdc_tx_top.sdc
SYN_WRAPPERS_rx = syn/wrappers/gdc_syn_*.sv
SYN_WRAPPERS_tx = syn/wrappers/tx/gdc_syn_tx_*.sv
