# =============================================================================
# lrp_stage.sby : selector stages, each against its own reference
# =============================================================================

# N_MAX = 256, so keys carry every beat index of either build. All 32 lanes
# and the exclusion flags are free. The merge task cuts the group lists and
# the accumulate task the beat list, each free under the contract that the
# stage before it proves.
#
# The group and merge registers load every cycle from the stage before and
# feed nothing back, so the lists checked in step t depend only on the
# inputs of steps t-1 (group) and t-1 and t-2 (merge). Every such input
# sequence occurs from reset within depths 2 and 3, so these bounded runs
# cover every cycle. The accumulator holds state and is proved by induction.

[tasks]
group
merge
accumulate
framing

[options]
group: mode bmc
group: depth 2
merge: mode bmc
merge: depth 3
accumulate: mode prove
accumulate: depth 3
framing: mode prove
framing: depth 6
timeout 900

# Bitwuzla takes a sixth of the time of Yices on the merge run.
[engines]
~merge: smtbmc yices
merge: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -G N_MAX=256 pz_pkg.sv pz_lrp_sel.sv --top pz_lrp_sel
group: expose pz_lrp_sel/w:s1_best pz_lrp_sel/w:s2_best pz_lrp_sel/w:s3_best pz_lrp_sel/w:line_best pz_lrp_sel/w:line_open
merge: expose -input pz_lrp_sel/w:s1_best
merge: expose pz_lrp_sel/w:s2_best pz_lrp_sel/w:s3_best pz_lrp_sel/w:line_best pz_lrp_sel/w:line_open
accumulate: expose -input pz_lrp_sel/w:s3_best pz_lrp_sel/w:s3_valid pz_lrp_sel/w:s3_sol
accumulate: expose pz_lrp_sel/w:s1_best pz_lrp_sel/w:s2_best pz_lrp_sel/w:line_best pz_lrp_sel/w:line_open
framing: expose pz_lrp_sel/w:s1_best pz_lrp_sel/w:s2_best pz_lrp_sel/w:s3_best pz_lrp_sel/w:line_best pz_lrp_sel/w:line_open pz_lrp_sel/w:s3_valid pz_lrp_sel/w:s3_sol
group: read_slang -DFORMAL -DGROUP -G N_MAX=256 pz_pkg.sv fv_lrp_stage.sv --top fv_lrp_stage
merge: read_slang -DFORMAL -DMERGE -G N_MAX=256 pz_pkg.sv fv_lrp_stage.sv --top fv_lrp_stage
accumulate: read_slang -DFORMAL -DACCUMULATE -G N_MAX=256 pz_pkg.sv fv_lrp_stage.sv --top fv_lrp_stage
framing: read_slang -DFORMAL -DFRAMING -G N_MAX=256 pz_pkg.sv fv_lrp_stage.sv --top fv_lrp_stage
prep -top fv_lrp_stage

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_lrp_sel.sv
fv_lrp_stage.sv
