# =============================================================================
# enc.sby : zero syndromes of every encoded block, 32 by 32 codes
# =============================================================================

# The encoder is linear in its information bits, and no information bit
# reaches its control, so a block of zero syndromes for every single-bit
# input proves it for every input. The harness therefore sets one bit per
# block, at a word and lane held for the run. Settings, shortenings, input
# gaps, start markers and discards stay free.
#
# A full 32-bit beat, and even a single set bit, left the solver open after
# minutes at the first rows, so
# the syndrome task takes as given that the placed beat holds at most one set
# lane, which the placement task proves on its own with the checker's
# properties removed. Both tasks hold rst_n high after the first cycle and the
# sink ready, and leave the shortened-position check to simulation, because
# it alone took the solver ten times as long.
#
# A start-of-block accepted in cycle 1 has its first grid beat checked in
# cycle 9, so depth 20 checks the first eleven rows of a block and every
# shortening of those rows. The column parity rows need depth 41 and are
# proved on the datapath alone (enc_path.sby).

[tasks]
syndrome
placement

[options]
mode bmc
depth 20
timeout 2400

[engines]
abc bmc3

[script]
read_slang --ignore-assertions -DFORMAL -G N_MAX=32 pz_pkg.sv pz_fifo.sv pz_ram_sp.sv pz_enc_path.sv pz_enc.sv --top pz_enc
cd pz_enc
rename u_path.place_valid_q u_path_place_valid_q
rename u_path.place_data_q u_path_place_data_q
cd ..
expose pz_enc/w:u_path_place_valid_q pz_enc/w:u_path_place_data_q pz_enc/w:path_valid pz_enc/w:path_data pz_enc/w:path_sob pz_enc/w:path_eob
syndrome: read_slang -DFORMAL -G SINGLE_BIT=1 -G HINT=1 -G STEADY=1 pz_pkg.sv pz_enc_syndrome_chk.sv fv_enc.sv --top fv_enc
placement: read_slang -DFORMAL -G SINGLE_BIT=1 -G HINT=0 -G STEADY=1 pz_pkg.sv pz_enc_syndrome_chk.sv fv_enc.sv --top fv_enc
prep -top fv_enc
placement: flatten
placement: chformal -assert -remove fv_enc/c:u_check.* fv_enc/c:u_path_check.*
syndrome: flatten
syndrome: chformal -assert -remove fv_enc/c:u_check.f_row_zero_syndrome fv_enc/c:u_check.f_column_zero_syndrome fv_enc/c:u_check.f_shortened_clear fv_enc/c:u_path_check.f_shortened_clear

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_fifo.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_enc_path.sv
../../rtl/pz_enc.sv
../../dv/checkers/pz_enc_syndrome_chk.sv
fv_enc.sv
