# =============================================================================
# enc_path.sby : parity datapath gives zero-syndrome blocks, 32 by 32 codes
# =============================================================================

# Back-to-back blocks with input gaps and free row and column shortenings per
# block, and one information bit per block at a row and lane held for the run
# (the datapath is linear). The harness states, as properties of its own, how
# the checker's column syndromes follow the datapath's column state, so the
# proof is unbounded.

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -G N_MAX=32 pz_pkg.sv pz_bch2_pkg.sv pz_enc_path.sv --top pz_enc_path
read_slang -DFORMAL -G N_MAX=32 pz_pkg.sv pz_enc_syndrome_chk.sv --top pz_enc_syndrome_chk
expose pz_enc_path/w:col_state_q pz_enc_path/w:col_parity_q
expose pz_enc_syndrome_chk/w:col_syn_q pz_enc_syndrome_chk/w:col_syn3_q pz_enc_syndrome_chk/w:col_par_q pz_enc_syndrome_chk/w:row_q pz_enc_syndrome_chk/w:in_block_q pz_enc_syndrome_chk/w:beat_q pz_enc_syndrome_chk/w:row_cfg_q pz_enc_syndrome_chk/w:col_cfg_q
read_slang -DFORMAL pz_pkg.sv pz_bch2_pkg.sv fv_enc_path.sv --top fv_enc_path
prep -top fv_enc_path
flatten

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_bch2_pkg.sv
../../rtl/pz_enc_path.sv
../../dv/checkers/pz_enc_syndrome_chk.sv
fv_enc_path.sv
