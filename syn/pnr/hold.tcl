# =============================================================================
# hold.tcl : hold repair past the default buffer limit
# =============================================================================

# The stock repair after the clock tree and after global route stops once its
# buffers reach 20 % of the instances, with hold still missed at the fast
# corner. This pass runs after each of them and may add as many buffers as
# HOLD_BUFFER_PERCENT allows.
set routed [grt::have_routes]

repair_timing -hold \
  -hold_margin        $::env(HOLD_SLACK_MARGIN) \
  -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
  -verbose

# Legalize the new buffers
if {$routed} {
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental
  estimate_parasitics -global_routing
  write_guides $::env(RESULTS_DIR)/route.guide
} else {
  detailed_placement
  estimate_parasitics -placement
}
check_placement -verbose
