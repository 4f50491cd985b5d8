# =============================================================================
# M07.eqy : record FIFO against mutant M07
# =============================================================================

# The output unit sizes the FIFO by build. The pair logic does not depend on
# DEPTH, OUT_DEPTH or WIDTH beyond the pointer widths, so a small FIFO stands
# for every build.

# The lone half, its valid flag and the flush decision stay out of the matched
# cut points, so that the proof sees low_data only where low_valid lets it be
# read.

[options]
splitnets on

[gold]
read_slang --no-implicit-memories --top gdc_record_fifo -G DEPTH=8 -G OUT_DEPTH=4 -G WIDTH=4 rtl/gdc_pkg.sv rtl/ram/gdc_ram_sp.sv rtl/output/gdc_record_fifo.sv
prep -top gdc_record_fifo
memory_map
opt_clean

[gate]
read_slang --no-implicit-memories --top gdc_record_fifo -G DEPTH=8 -G OUT_DEPTH=4 -G WIDTH=4 rtl/gdc_pkg.sv rtl/ram/gdc_ram_sp.sv build/mutants/M07/rtl/output/gdc_record_fifo.sv
prep -top gdc_record_fifo
memory_map
opt_clean

[match gdc_record_fifo]
gold-nomatch *low_data*
gate-nomatch *low_data*
gold-nomatch *low_valid*
gate-nomatch *low_valid*
gold-nomatch flush
gate-nomatch flush

[strategy pdr]
use sby
engine abc pdr
