# =============================================================================
# time_reset.tcl : time the reset once its tree is built
# =============================================================================

# The constraints cut rst_n until the reset tree is buffered, which placement
# has done by now. Taking the cut back here lets the repairs after the clock
# tree see recovery, removal and the reset term of the outputs.
unset_path_exceptions -from [get_ports rst_n]
