# =============================================================================
# lat_pass.sby : terminal pass schedule, N_MAX = 32
# =============================================================================

# The terminal sequencer at N_MAX = 32, where every code gives T = 32 and
# K = 3, built with one iteration. The first block starts in the first open
# slot after reset and later blocks at any open slot, with no abort and no
# commit. Each pass is checked against t0 + L_FMT + L_COMB + p*K*T and every
# last pass's descriptor against S_(2I-1) + L_ENG. The bound of 108 cycles
# holds pass 0 and pass 1 of the first block (pass 1 enters at cycle 107).

[options]
mode bmc
depth 108
timeout 900

[engines]
abc bmc3

[script]
read_slang --ignore-assertions pz_pkg.sv pz_seq_delay.sv pz_term_seq.sv --top pz_term_seq -G N_MAX=32 -G ITER_MAX=1
expose pz_term_seq/w:eng_go pz_term_seq/w:eng_pass
read_slang pz_pkg.sv fv_lat_pass.sv --top fv_lat_pass -G ITER_MAX=1 -G ABORTS=0
prep -top fv_lat_pass
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_seq_delay.sv
../../rtl/pz_term_seq.sv
fv_lat_pass.sv
