# =============================================================================
# lat_due.sby : terminal due cycle equals the latency formula
# =============================================================================

# The latency controller of the terminal build, at its own N_MAX, P_MAX and
# output lead, against the formula of the terminal natural latency computed
# in the harness. Every code, shortening and iteration count that a commit
# accepts is free, and so are the delay mode and total. Starts are at least
# 8 cycles apart, the unit's own rule. L_ENG, L_TP and L_OUT_T come from the
# package. The due cycle leaves 7 cycles after its start, and induction
# closes at 8 steps, one past that pipeline, so a depth of 10 suffices.

[options]
mode prove
depth 10
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_lat_ctrl.sv --top pz_lat_ctrl -G BUILD=2 -G N_MAX=pz_pkg::TERM_N_MAX -G P_MAX=pz_pkg::TERM_P_MAX -G OUT_LAT_T=pz_pkg::TERM_OUT_LAT
read_slang pz_pkg.sv fv_lat_due.sv --top fv_lat_due
prep -top fv_lat_due
flatten
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_lat_ctrl.sv
fv_lat_due.sv
