# =============================================================================
# corner_reports.tcl : setup, hold and open nets of the final layout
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
