# =============================================================================
# synth.tcl : gatesyn script, synthesis and timing of one top
# =============================================================================

set option [dict create {*}$argv]
set out    [dict get $option -out]

# -----------------------------------------------------------------------------
# Libraries and wires
# -----------------------------------------------------------------------------

read_liberty -dont_use [dict get $option -dont_use] [dict get $option -libs]
read_lef -tech [lindex [dict get $option -lefs] 0]
read_lef -library [lrange [dict get $option -lefs] 1 end]
flow_source [dict get $option -rc]

set_thread_count [dict get $option -threads]
set_design_rules -same_polarity
set_reset_inputs [dict get $option -reset]
set_memory_limit [dict get $option -memory_bits]

# -----------------------------------------------------------------------------
# Design and constraints
# -----------------------------------------------------------------------------

# Parameter overrides of the top, as name=value words
set parameters {}
if {[dict exists $option -params]} {
  foreach word [dict get $option -params] {
    lappend parameters -parameter $word
  }
}

read_rtl -top [dict get $option -top] -ignore_assertions {*}$parameters [dict get $option -files]
read_sdc [dict get $option -sdc]

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

# The stage files guide a later equivalence check of this netlist.
if {[dict exists $option -stages]} {
  synthesize -stages [dict get $option -stages]
} else {
  synthesize
}

write_netlist $out/[dict get $option -top].v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

report_results                                           > $out/results.rpt
report_cell_usage                                        > $out/cells.rpt
report_memories                                          > $out/memories.rpt
report_checks -path_count 10 -format end                 > $out/paths.rpt
report_checks -path_count 50000 -slack_max 0 -format end > $out/failing.rpt
report_checks -path_count 1                              > $out/worst_path.rpt
report_estimate -path_count 10                           > $out/estimate.rpt

set macros [llength [get_cells -filter "is_macro == true" *]]
set period [get_property [lindex [all_clocks] 0] period]

set results [open $out/results.rpt r]
set figures {}
foreach line [split [read $results] \n] {
  if {[regexp {^(cells|registers|area|worst slack|total negative slack) } $line]} {
    lappend figures $line
  }
}
close $results

# A summary without every figure is not written, so the make check fails.
if {[llength $figures] != 5} {
  error "results.rpt holds [llength $figures] of the 5 figures"
}

set summary [open $out/summary.rpt w]
puts $summary [join $figures \n]
puts $summary "macros $macros"
puts $summary "clock period $period"
close $summary
