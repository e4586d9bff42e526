# =============================================================================
# enc.sby : encoder issues each block's grid rows in order, 32 by 32 codes
# =============================================================================

# Settings, shortenings, input gaps, start markers, discards, information
# bits and sink stalls are free, with rst_n low in the first cycle only. The
# grid sequencer takes its control from the block shape and the word count
# only, so the rows issued to the parity datapath are checked with the
# datapath left free. Each block's shape is checked against the setting
# offered at its start. The harness states the sequencer's own invariants,
# which makes the proof unbounded. Induction closes at 2 steps, and a run at
# depth 1 fails it, so the depth of 6 leaves 4 steps spare.

[options]
mode prove
depth 6
timeout 600

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions -DFORMAL -G N_MAX=32 pz_pkg.sv pz_bch2_pkg.sv pz_fifo.sv pz_ram_sp.sv pz_enc_path.sv pz_enc.sv --top pz_enc
cd pz_enc
rename u_path.in_valid u_path_in_valid
rename u_path.in_kind u_path_in_kind
rename u_path.in_lo u_path_in_lo
rename u_path.in_hi u_path_in_hi
rename u_path.in_row_first u_path_in_row_first
rename u_path.in_row_last u_path_in_row_last
rename u_path.in_col_first u_path_in_col_first
rename u_path.in_beat u_path_in_beat
rename u_path.in_sob u_path_in_sob
rename u_path.in_eob u_path_in_eob
rename u_path.in_row_code u_path_in_row_code
rename u_path.in_row_t_m1 u_path_in_row_t_m1
rename u_path.in_col_code u_path_in_col_code
rename u_path.in_col_t_m1 u_path_in_col_t_m1
rename u_path.in_offset u_path_in_offset
cd ..
expose pz_enc/w:u_path_in_* pz_enc/w:active_q pz_enc/w:row_q pz_enc/w:beat_q pz_enc/w:this_q pz_enc/w:shape_q pz_enc/w:word_shape_q pz_enc/w:word_sob_q pz_enc/w:head_q pz_enc/w:count_q pz_enc/w:tail_q pz_enc/w:load
read_slang -DFORMAL pz_pkg.sv fv_enc.sv --top fv_enc
prep -top fv_enc
flatten

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_bch2_pkg.sv
../../rtl/pz_fifo.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_enc_path.sv
../../rtl/pz_enc.sv
fv_enc.sv
