# =============================================================================
# tpd_locator.sby : pattern locator against the field, every m and t
# =============================================================================

# The locator at N_MAX = 256, with t, the shortening, S1, S3 and the parity
# free in every cycle. The harness builds each field from its polynomial
# and tabulates h1 and h3 of every position at elaboration, with no table
# or function of the design. Six cycles after a request, the tasks m5 to m8
# check that the locator either rejects it or returns at most t distinct
# unshortened positions whose flip gives exactly the S1, S3 (at t = 2) and
# parity asked, and that it returns exactly every free error of weight 0
# to t. The reject tasks check that every error of weight t + 1 is
# rejected. They are separate because the solver takes most of its time on
# them, whose free error has three positions.
#
# Every register of the locator loads from the stage before in every cycle
# and none feeds back, so its output is a function of the request LOC_LAT
# cycles back. The harness keeps that request in a delay line of its own.
# The induction therefore closes at depth LOC_LAT + 1 = 7, where both
# pipelines have been refilled from free requests, and the proof holds for
# every cycle of every run. The field tables become logic (memory_map), so
# the induction reads the tables that the base case reads.

[tasks]
m5
m6
m7
m8
m5_reject
m6_reject
m7_reject
m8_reject

[options]
mode prove
depth 7
timeout 1800

[engines]
smtbmc bitwuzla

[script]
m5: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G REJECT=0 -G CODE=0
m6: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G REJECT=0 -G CODE=1
m7: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G REJECT=0 -G CODE=2
m8: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G REJECT=0 -G CODE=3
m5_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G SOUND=0 -G LOCATE=0 -G CODE=0
m6_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G SOUND=0 -G LOCATE=0 -G CODE=1
m7_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G SOUND=0 -G LOCATE=0 -G CODE=2
m8_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G SOUND=0 -G LOCATE=0 -G CODE=3
prep -top fv_tpd_locator
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_eng_pkg.sv
../../rtl/pz_tpd_invcube_rom.sv
../../rtl/pz_tpd_root_rom.sv
../../rtl/pz_tpd_locate_rom.sv
../../rtl/pz_tpd_locator.sv
fv_tpd_locator.sv
