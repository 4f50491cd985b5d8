# =============================================================================
# reset_untimed.tcl : drop the reset input from floorplan timing
# =============================================================================

set_false_path -from [get_ports rst_n]
