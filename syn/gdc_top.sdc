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

set_load 2 $outputs
