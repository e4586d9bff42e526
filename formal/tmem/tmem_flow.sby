# =============================================================================
# tmem_flow.sby : transpose symbols neither lost nor duplicated
# =============================================================================

# The whole memory at N_MAX = 32, where every code is a grid of 32 lines of
# one beat, with 1-bit symbols and flop banks. One symbol of the probed block
# is one and every other written symbol is zero. The probe's line and
# position are free, so the read of that block must return each written
# symbol exactly once, at the place the specification's mapping gives. An
# aborted block of lead beats comes first and blocks of zeros follow, so a
# stale staging entry and later writes meet the probed block's words.
#
# The banks start at zero. That hides no fault, because a read from a wrong
# word returns zero at the probe's place for the probe that word should have
# held, and the probe's word read anywhere else shows a one there.
#
# Each task fixes the lead and the read delay, because free ones left the
# solver stuck on the read addresses. Together they take both phases of the
# block and of the read start against the write slots. DEPTH = 34 holds read
# delays 33 to 37 (section 7.1 of the specification at this size): task
# low takes the smallest, link the link build's 35 (L_TP - RD_LAT) and high
# the largest. Task term takes DEPTH = 49 and the terminal's delay
# K*T - L_ENG - RD_LAT = 66. Each depth is lead + delay + 39, one step past
# the last read beat.

[tasks]
low
link
high
term

[options]
mode bmc
low: depth 72
link: depth 77
high: depth 78
term: depth 106
timeout 3600

[engines]
abc bmc3

[script]
low: read_slang --ignore-assertions pz_pkg.sv fakeram7_256x32.sv pz_ram_sp.sv pz_tmem_wstage.sv pz_tmem_rdgen.sv pz_tmem_reorder.sv pz_tmem.sv --top pz_tmem -G N_MAX=32 -G SYM_W=1 -G DEPTH=34 -G RD_LAT=5 -G MACRO_BITS=1048576
link: read_slang --ignore-assertions pz_pkg.sv fakeram7_256x32.sv pz_ram_sp.sv pz_tmem_wstage.sv pz_tmem_rdgen.sv pz_tmem_reorder.sv pz_tmem.sv --top pz_tmem -G N_MAX=32 -G SYM_W=1 -G DEPTH=34 -G RD_LAT=5 -G MACRO_BITS=1048576
high: read_slang --ignore-assertions pz_pkg.sv fakeram7_256x32.sv pz_ram_sp.sv pz_tmem_wstage.sv pz_tmem_rdgen.sv pz_tmem_reorder.sv pz_tmem.sv --top pz_tmem -G N_MAX=32 -G SYM_W=1 -G DEPTH=34 -G RD_LAT=5 -G MACRO_BITS=1048576
term: read_slang --ignore-assertions pz_pkg.sv fakeram7_256x32.sv pz_ram_sp.sv pz_tmem_wstage.sv pz_tmem_rdgen.sv pz_tmem_reorder.sv pz_tmem.sv --top pz_tmem -G N_MAX=32 -G SYM_W=1 -G DEPTH=49 -G RD_LAT=5 -G MACRO_BITS=1048576
low: read_slang -DFORMAL pz_pkg.sv fv_tmem_flow.sv --top fv_tmem_flow -G DEPTH=34 -G RD_LAT=5 -G LEAD_MIN=0 -G LEAD_MAX=0 -G DELAY_MIN=33 -G DELAY_MAX=33
link: read_slang -DFORMAL pz_pkg.sv fv_tmem_flow.sv --top fv_tmem_flow -G DEPTH=34 -G RD_LAT=5 -G LEAD_MIN=3 -G LEAD_MAX=3 -G DELAY_MIN=35 -G DELAY_MAX=35
high: read_slang -DFORMAL pz_pkg.sv fv_tmem_flow.sv --top fv_tmem_flow -G DEPTH=34 -G RD_LAT=5 -G LEAD_MIN=2 -G LEAD_MAX=2 -G DELAY_MIN=37 -G DELAY_MAX=37
term: read_slang -DFORMAL pz_pkg.sv fv_tmem_flow.sv --top fv_tmem_flow -G DEPTH=49 -G RD_LAT=5 -G LEAD_MIN=1 -G LEAD_MAX=1 -G DELAY_MIN=66 -G DELAY_MAX=66
prep -top fv_tmem_flow
memory_map
setundef -zero -init

[files]
../../rtl/pz_pkg.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_tmem_wstage.sv
../../rtl/pz_tmem_rdgen.sv
../../rtl/pz_tmem_reorder.sv
../../rtl/pz_tmem.sv
fv_tmem_flow.sv
