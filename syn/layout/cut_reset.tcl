# =============================================================================
# cut_reset.tcl : leave the reset untimed until its tree is built
# =============================================================================

# The constraints time every path from rst_n, but the reset net is
# unbuffered until placement has built its tree. This hook runs when the
# flow first reads the constraints, so floorplan and placement cut those
# paths, and time_reset.tcl takes the cut back before the clock tree.
set_false_path -from [get_ports rst_n]
