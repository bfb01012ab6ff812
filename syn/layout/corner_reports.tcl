# =============================================================================
# corner_reports.tcl : setup, hold, reset and open nets of the layout
# =============================================================================

set report_dir $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
# The worst paths give the worst slack and its start and end points, and the
# list of failing ends gives the total negative slack.
foreach corner $::env(CORNERS) {
  foreach {side delay} {setup max hold min} {
    report_checks -corner $corner -path_delay $delay \
      -group_path_count 5 -endpoint_path_count 1 \
      -fields {slew cap fanout} -digits 3 \
      > $report_dir/dmg_${corner}_${side}_paths.rpt
    report_checks -corner $corner -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0 \
      -format end -digits 3 \
      > $report_dir/dmg_${corner}_${side}_failing.rpt
  }
}

# -----------------------------------------------------------------------------
# Reset timing per corner
# -----------------------------------------------------------------------------
# Recovery and removal checks form the path group asynchronous. The paths
# from rst_n to the outputs are listed by end point, one path each.
foreach corner $::env(CORNERS) {
  foreach {side delay} {recovery max removal min} {
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -group_path_count 5 -endpoint_path_count 1 \
      -fields {slew cap fanout} -digits 3 \
      > $report_dir/dmg_${corner}_${side}_paths.rpt
  }
  foreach {side delay} {setup max hold min} {
    report_checks -corner $corner -path_delay $delay \
      -from [get_ports rst_n] -to [all_outputs] \
      -group_path_count 1000 -endpoint_path_count 1 \
      -format end -digits 3 \
      > $report_dir/dmg_${corner}_reset_output_${side}.rpt
  }
}

# -----------------------------------------------------------------------------
# Nets without wires
# -----------------------------------------------------------------------------
set open_nets 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}

set summary [open $report_dir/dmg_nets.rpt w]
puts $summary "signal nets $signal_nets"
puts $summary "nets without wires $open_nets"
close $summary
