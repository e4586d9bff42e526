# =============================================================================
# tmem_read.sby : transpose read bank map and slot separation
# =============================================================================

# Symbols are one bit wide and the write data is zero, because only the write
# slot timing meets the reads here. The read starts 512 cycles after the
# block's first write, as the sequencer gives it, and the base address is taken
# from the first access, so the proof checks every later access against it.
#
# The generator forms addresses incrementally, and the solver slows on the sums
# as the trace grows. Induction (pdr) was still open after five minutes, so the
# proof is bounded. Depth 24 holds a read start and 11 accesses, which covers
# read lines 0 to 21 at Br' = 1 and every beat of read lines 0 to 3 at
# Br' = 4, for every Bw.

[options]
mode bmc
depth 24
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions pz_pkg.sv pz_tmem_rdgen.sv --top pz_tmem_rdgen -G B_MAX=4 -G DEPTH=576
read_slang --ignore-assertions pz_pkg.sv pz_tmem_wstage.sv --top pz_tmem_wstage -G B_MAX=4 -G SYM_W=1
read_slang -DFORMAL pz_pkg.sv fv_tmem_read.sv --top fv_tmem_read
prep -top fv_tmem_read

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_tmem_rdgen.sv
../../rtl/pz_tmem_wstage.sv
fv_tmem_read.sv
