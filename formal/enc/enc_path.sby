# =============================================================================
# enc_path.sby : parity datapath gives zero-syndrome blocks, 32 by 32 codes
# =============================================================================

# Back-to-back blocks of free shortenings with gaps, one information bit per
# block at a row and lane held for the run (the datapath is linear). Beat 0
# enters in cycle 1 and leaves in cycle 5. The rows task (depth 33) checks
# every information row and the first column parity row of a block. The
# block task (depth 37) reaches its last beat and so every column.
# The shortened-position check is left to simulation, where it runs on every
# block, because it alone took the solver ten times as long.

[tasks]
rows
block

[options]
mode bmc
rows: depth 33
block: depth 37
timeout 2400

[engines]
abc bmc3

[script]
read_slang -DFORMAL -G N_MAX=32 pz_pkg.sv pz_enc_path.sv pz_enc_syndrome_chk.sv fv_enc_path.sv --top fv_enc_path
prep -top fv_enc_path
flatten
chformal -assert -remove fv_enc_path/c:u_check.f_shortened_clear

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_enc_path.sv
../../dv/checkers/pz_enc_syndrome_chk.sv
fv_enc_path.sv
