# =============================================================================
# tpd_locator.sby : pattern locator against the field, every m and t
# =============================================================================

# The locator at N_MAX = 256, one task a code size, with t, the shortening,
# S1, S3 and the parity free in every cycle. The harness builds each field
# from its polynomial and tabulates h1 and h3 of every position at
# elaboration, with no table or function of the design. Six cycles after a request the locator must either
# reject it or return at most t distinct unshortened positions whose flip
# gives exactly the S1, S3 (at t = 2) and parity asked, and for a free error
# of weight 0 to t it must return exactly that error, and reject one of
# weight t + 1.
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

[options]
mode prove
depth 7
timeout 1800

[engines]
smtbmc bitwuzla

[script]
m5: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=0
m6: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=1
m7: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=2
m8: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=3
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
