# =============================================================================
# enc_path.sby : parity datapath gives zero-syndrome blocks, 32 by 32 codes
# =============================================================================

# Back-to-back blocks with input gaps and free row and column codes ((32,26)
# or (32,21)) and shortenings per block, and one information bit per block at
# a row and lane held for the run (the datapath is linear). The harness states
# the grid row held in every datapath stage and the value of every column
# state and checker sum, so the proof is an induction over one cycle: the
# assertions are clocked and compare the values before each edge, which makes
# depth 2 a one-cycle step. With yices the step did not finish in 600 s, and
# bitwuzla closes it in about 160 s of processor time. On a shared core that
# took 490 s elapsed, and a run under a limit of 600 s ran out, so the limit
# is 900 s, as for the long latency runs.

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -G N_MAX=32 pz_pkg.sv pz_bch2_pkg.sv pz_enc_path.sv --top pz_enc_path
read_slang -DFORMAL -G N_MAX=32 pz_pkg.sv pz_enc_syndrome_chk.sv --top pz_enc_syndrome_chk
expose pz_enc_path/w:col_state_q pz_enc_path/w:col_parity_q pz_enc_path/w:place_*_q pz_enc_path/w:term_*_q pz_enc_path/w:term_q pz_enc_path/w:row_*_q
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
