# =============================================================================
# lrp_sel.sby : four smallest positions of a line, N_MAX = 32
# =============================================================================

# A line at N_MAX = 32 is one beat. Depth 7 holds the reset cycle, a line and
# the LRP_LAT = 4 cycles to its result, with one more line behind it. The
# ties task runs one step further.
#
# A full 32-lane line was still open after minutes, even with 1-bit
# magnitudes, so each task holds some lanes excluded and the upper magnitude
# bits at zero:
#   ties  16 lanes (0, 1, 4, 5 of each group of eight), 1-bit magnitudes
#   mags   8 lanes (0, 1 of each group of eight), 2-bit magnitudes

[tasks]
ties
mags

[options]
mode bmc
ties: depth 8
mags: depth 7
timeout 300

[engines]
smtbmc yices

[script]
ties: read_slang -DFORMAL -DSYNTHESIS -G N_MAX=32 -G FREE_LANES=858993459 -G MAG_FREE_W=1 pz_pkg.sv pz_lrp_sel.sv fv_lrp_sel.sv --top fv_lrp_sel
mags: read_slang -DFORMAL -DSYNTHESIS -G N_MAX=32 -G FREE_LANES=50529027 -G MAG_FREE_W=2 pz_pkg.sv pz_lrp_sel.sv fv_lrp_sel.sv --top fv_lrp_sel
prep -top fv_lrp_sel

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_lrp_sel.sv
fv_lrp_sel.sv
