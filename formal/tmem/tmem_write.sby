# =============================================================================
# tmem_write.sby : transpose write bank map
# =============================================================================

# Symbols are one bit wide, zero except at a free probe, and aborts are held
# off. Depth 40 reaches the write of pair-beat 15 of a block that starts
# right after reset, which covers every pair p mod 16 at Bw = 1, p up to 7 at
# Bw = 2, p up to 4 at Bw = 3 and p up to 3 at Bw = 4, at every beat.

[options]
mode bmc
depth 40
timeout 300

[engines]
abc bmc3

[script]
read_slang --ignore-assertions pz_pkg.sv pz_tmem_wstage.sv --top pz_tmem_wstage -G B_MAX=4 -G SYM_W=1
read_slang -DFORMAL pz_pkg.sv fv_tmem_write.sv --top fv_tmem_write
prep -top fv_tmem_write

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_tmem_wstage.sv
fv_tmem_write.sv
