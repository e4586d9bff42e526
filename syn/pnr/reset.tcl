# =============================================================================
# reset.tcl : time the reset once it is buffered
# =============================================================================

# Placement has buffered rst_n by now, so the exception of the constraints is
# lifted and the clock tree repair sees recovery and removal.
unset_path_exceptions -from [get_ports rst_n]
