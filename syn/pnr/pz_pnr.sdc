# =============================================================================
# pz_pnr.sdc : unit timing constraints for layout
# =============================================================================

# ASAP7 libraries count time in picoseconds.

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clock_period 2083
set clock_port   clk

create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks clk]

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------

# A unit port meets another unit's register or logic, which is given 30 % of
# the period. Every input assumes that its driver holds it for 100 ps after
# the edge, so every output must hold that long.
set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port rst_n]]]

set_input_delay  -clock clk -max 625 $data_inputs
set_input_delay  -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min -100 [all_outputs]

set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# rst_n is an asynchronous clear whose release the integrator synchronizes to
# clk. Its fan-out is unbuffered until placement, so it is left untimed through
# synthesis and placement. The layout lifts this exception before the clock
# tree, and recovery is timed from there on.
set_input_delay -clock clk -max 625 [get_ports rst_n]
set_input_delay -clock clk -min 100 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
