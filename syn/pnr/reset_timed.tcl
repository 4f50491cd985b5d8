# =============================================================================
# reset_timed.tcl : time the reset input again after the floorplan
# =============================================================================

unset_path_exceptions -from [get_ports rst_n]
