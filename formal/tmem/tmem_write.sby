# =============================================================================
# tmem_write.sby : transpose write staging, bank map and slot times, unbounded
# =============================================================================

# Every write shape Bw, Br' up to B_MAX, blocks cut by a gap, a
# start-of-block or an abort at any beat, and stray beats after a block
# that ended by its last beat or an abort. Symbols are one bit.

[tasks]
n32
n128
n256

[options]
mode prove
depth 2
timeout 1800

[engines]
smtbmc bitwuzla

[script]
n32: read_slang --ignore-assertions pz_pkg.sv pz_tmem_wstage.sv --top pz_tmem_wstage -G B_MAX=1 -G SYM_W=1
n128: read_slang --ignore-assertions pz_pkg.sv pz_tmem_wstage.sv --top pz_tmem_wstage -G B_MAX=4 -G SYM_W=1
n256: read_slang --ignore-assertions pz_pkg.sv pz_tmem_wstage.sv --top pz_tmem_wstage -G B_MAX=8 -G SYM_W=1
expose pz_tmem_wstage/w:count pz_tmem_wstage/w:head pz_tmem_wstage/w:tail pz_tmem_wstage/w:entry pz_tmem_wstage/w:active pz_tmem_wstage/w:seq pz_tmem_wstage/w:bw_m1 pz_tmem_wstage/w:rb_m1 pz_tmem_wstage/w:beat pz_tmem_wstage/w:line pz_tmem_wstage/w:target pz_tmem_wstage/w:even_line
n32: read_slang -DFORMAL pz_pkg.sv fv_tmem_write.sv --top fv_tmem_write -G B_MAX=1
n128: read_slang -DFORMAL pz_pkg.sv fv_tmem_write.sv --top fv_tmem_write -G B_MAX=4
n256: read_slang -DFORMAL pz_pkg.sv fv_tmem_write.sv --top fv_tmem_write -G B_MAX=8
prep -top fv_tmem_write

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_tmem_wstage.sv
fv_tmem_write.sv
