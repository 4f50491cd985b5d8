# =============================================================================
# gdc_tx_top.sdc : clock and port timing of the transmitter
# =============================================================================

# Core clock, 384 MHz, in picoseconds
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold keeps the receiver's skew margin
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay  -clock clk -max 1040 $inputs
set_input_delay  -clock clk -min 50   $inputs
set_output_delay -clock clk -max 1040 $outputs
set_output_delay -clock clk -min 50   $outputs

# rst_n reaches s_axis_tready, m_req_tvalid, m_axis_tvalid and pready through
# one gate each, for the reason the receiver gives, so the reset source must
# arrive early enough to leave these paths 900 ps.
set_input_delay  -clock clk -max 600 [get_ports rst_n]

set_load 2 $outputs
