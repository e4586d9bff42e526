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
# rejected.
#
# Every register of the locator loads from the stage before in every cycle
# and none feeds back, so its output is a function of the request LOC_LAT
# cycles back. The harness keeps that request in a delay line of its own
# and checks from cycle LOC_LAT + 1 on. The base case therefore checks
# nothing, and the induction closes at depth 7, where both pipelines have
# been refilled from free requests. The locator starts from a free state,
# so the outputs checked are every output it can give, and a fault shows as
# an induction counterexample (status UNKNOWN), which is a real run. The
# field tables become logic (memory_map), so the induction reads the tables
# that the base case reads.
#
# Rejection at t = 2 rests on one fact of the field, proved by the lemma
# task of each m on its own: three distinct positions never have
# S3 = S1^3, because (a+b+c)^3 + a^3 + b^3 + c^3 = (a+b)(b+c)(c+a). The
# reject task assumes it for its free error, so the solver meets the
# locator only on syndromes with S3 != S1^3. The lemma reads no register,
# so one step of bounded model checking covers every input. Both tasks take
# the error's positions in increasing order, which loses no error, because
# its syndromes do not depend on the order. The lemma at m = 8 takes over
# five minutes and runs in make formal-long.

[tasks]
m5 m5_reject: pipeline
m5_lemma: lemma
m6 m6_reject: pipeline
m6_lemma: lemma
m7 m7_reject: pipeline
m7_lemma: lemma
m8 m8_reject: pipeline
m8_lemma: lemma

[options]
pipeline: mode prove
pipeline: depth 7
lemma: mode bmc
lemma: depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
m5: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=0 -G REJECT=0
m5_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=0 -G SOUND=0 -G LOCATE=0
m5_lemma: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=0 -G SOUND=0 -G LOCATE=0 -G REJECT=0 -G LEMMA=1
m6: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=1 -G REJECT=0
m6_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=1 -G SOUND=0 -G LOCATE=0
m6_lemma: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=1 -G SOUND=0 -G LOCATE=0 -G REJECT=0 -G LEMMA=1
m7: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=2 -G REJECT=0
m7_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=2 -G SOUND=0 -G LOCATE=0
m7_lemma: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=2 -G SOUND=0 -G LOCATE=0 -G REJECT=0 -G LEMMA=1
m8: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=3 -G REJECT=0
m8_reject: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=3 -G SOUND=0 -G LOCATE=0
m8_lemma: read_slang -DSYNTHESIS pz_pkg.sv pz_eng_pkg.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locate_rom.sv pz_tpd_locator.sv fv_tpd_locator.sv --top fv_tpd_locator -G N_MAX=256 -G CODE=3 -G SOUND=0 -G LOCATE=0 -G REJECT=0 -G LEMMA=1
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
