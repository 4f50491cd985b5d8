# =============================================================================
# gdc_top.sdc : clock and port timing of the receiver
# =============================================================================

# Core clock, 384 MHz, in picoseconds
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold compares launch and capture on the same edge, so jitter cancels and
# only a skew margin is kept. A 50 ps hold margin put a hold buffer on nearly
# every register to register path of the datapath units.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
set inputs  [all_inputs -no_clocks]
set outputs [all_outputs]

set_input_delay  -clock clk -max 1040 $inputs
set_input_delay  -clock clk -min 50   $inputs
set_output_delay -clock clk -max 1040 $outputs
set_output_delay -clock clk -min 50   $outputs

# rst_n reaches s_axis_tready, pready and m_axis_tvalid through one gate each,
# because a registered ready would take a transfer in the first reset clock or
# refuse one in the first clock after reset. The reset source must arrive early
# to leave these paths 900 ps, which also eases the reset tree.
set_input_delay  -clock clk -max 600 [get_ports rst_n]

set_load 2 $outputs
