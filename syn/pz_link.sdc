# =============================================================================
# pz_link.sdc : link build timing constraints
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

# The logic outside each port is given 30 % of the period. Every input
# assumes that its driver holds it for 100 ps after the edge, and every
# output holds as long.
set data_inputs [delete_from_list [all_inputs] [get_ports [list $clock_port rst_n]]]

set_input_delay  -clock clk -max 625 $data_inputs
set_input_delay  -clock clk -min 100 $data_inputs
set_output_delay -clock clk -max 625 [all_outputs]
set_output_delay -clock clk -min -100 [all_outputs]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------

# The integrator synchronizes the release of rst_n to clk. Its fanout stays
# unbuffered until placement, so it is left untimed here to keep synthesis
# from sizing for a net it will buffer later. Recovery and removal must be
# checked after the clock tree is built.
set_input_delay -clock clk -max 625 [get_ports rst_n]
set_input_delay -clock clk -min 100 [get_ports rst_n]
set_false_path -from [get_ports rst_n]
