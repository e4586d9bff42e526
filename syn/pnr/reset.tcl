# =============================================================================
# reset.tcl : time the reset once it is buffered
# =============================================================================

# Placement has buffered rst_n by now, so its recovery is timed from here on.
unset_path_exceptions -from [get_ports rst_n]

# Removal stays untimed at a unit's edge. Against an ideal-clock input delay
# every removal check misses by the clock tree's own latency, which the reset
# synchronizer at the top shares with these registers. Removal must be checked
# at the top.
set_false_path -hold -from [get_ports rst_n]
