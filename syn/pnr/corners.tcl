# =============================================================================
# corners.tcl : worst slack per corner and unrouted nets
# =============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# -----------------------------------------------------------------------------
# Slack
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
  puts $report [format "corner %-3s setup %10.2f hold %10.2f" $corner \
    [sta::worst_slack -max -scene $corner] \
    [sta::worst_slack -min -scene $corner]]
}

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------

# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

close $report
