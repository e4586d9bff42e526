# =============================================================================
# tmem_read.sby : transpose read addresses, bank map, timing and data
# =============================================================================

# The address tasks take the read address generator alone, for every read
# shape Bw, Br' up to B_MAX and every read delay at which each word is read
# after its write and before its overwrite, at N_MAX = 32, 128 and 256. The
# data task adds the reorder buffer at N_MAX = 32. Its depth of 8 reaches
# past the longest stay of a beat in the buffer (RD_LAT + B_MAX cycles), so
# the buffer needs no invariant of its own.

[tasks]
addr_n32 addr n32
addr_n128 addr n128
addr_n256 addr n256
data_n32 data n32

[options]
mode prove
addr: depth 3
data_n32: depth 8
timeout 1800

[engines]
smtbmc bitwuzla

[script]
n32: read_slang --ignore-assertions pz_pkg.sv pz_tmem_rdgen.sv --top pz_tmem_rdgen -G B_MAX=1 -G DEPTH=34 -G RD_LAT=5
n128: read_slang --ignore-assertions pz_pkg.sv pz_tmem_rdgen.sv --top pz_tmem_rdgen -G B_MAX=4 -G DEPTH=576 -G RD_LAT=8
n256: read_slang --ignore-assertions pz_pkg.sv pz_tmem_rdgen.sv --top pz_tmem_rdgen -G B_MAX=8 -G DEPTH=3072 -G RD_LAT=12
data_n32: read_slang --ignore-assertions pz_pkg.sv pz_tmem_reorder.sv --top pz_tmem_reorder -G B_MAX=1 -G SYM_W=1 -G RD_LAT=5
expose pz_tmem_rdgen/w:active pz_tmem_rdgen/w:x pz_tmem_rdgen/w:beat pz_tmem_rdgen/w:bw_m1 pz_tmem_rdgen/w:rb_m1 pz_tmem_rdgen/w:base pz_tmem_rdgen/w:row_addr pz_tmem_rdgen/w:pair_off pz_tmem_rdgen/w:lead
addr_n32: read_slang -DFORMAL pz_pkg.sv fv_tmem_read.sv --top fv_tmem_read -G B_MAX=1 -G DEPTH=34 -G RD_LAT=5
addr_n128: read_slang -DFORMAL pz_pkg.sv fv_tmem_read.sv --top fv_tmem_read -G B_MAX=4 -G DEPTH=576 -G RD_LAT=8
addr_n256: read_slang -DFORMAL pz_pkg.sv fv_tmem_read.sv --top fv_tmem_read -G B_MAX=8 -G DEPTH=3072 -G RD_LAT=12
data_n32: read_slang -DFORMAL -DREAD_DATA pz_pkg.sv fv_tmem_read.sv --top fv_tmem_read -G B_MAX=1 -G DEPTH=34 -G RD_LAT=5
prep -top fv_tmem_read

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_tmem_rdgen.sv
../../rtl/pz_tmem_reorder.sv
fv_tmem_read.sv
