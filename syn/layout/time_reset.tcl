# =============================================================================
# time_reset.tcl : time the reset once its tree is built
# =============================================================================

# Placement has buffered the reset net by now. Taking back the cut of
# cut_reset.tcl lets the repairs after the clock tree see recovery, removal
# and the reset term of the outputs, as the constraints give them.
unset_path_exceptions -from [get_ports rst_n]
