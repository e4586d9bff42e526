# =============================================================================
# lat_pass.sby : terminal pass schedule, N_MAX = 32
# =============================================================================

# The terminal sequencer at N_MAX = 32, where every code gives T = 32 and
# K = 3, built with ITER_MAX = 2. Blocks start at any open slot, with
# iterations, shortenings, commit waits and the output's idle flag free, and
# a new configuration applies at a drained start. Every pass must enter the
# engine at t0 + L_FMT + L_COMB + p*K*T and every last pass's descriptor
# leave at S_(2I-1) + L_ENG, for any number of blocks. The harness asserts
# the invariants that close the induction in two steps: the slot bitmap and
# its owners against the passes still to run, the entries, the delay to the
# engine and the holders against the same schedule, and the idle tracking.
# Aborts are left out.

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions pz_pkg.sv pz_seq_delay.sv pz_term_seq.sv --top pz_term_seq -G N_MAX=32 -G ITER_MAX=2
cd pz_term_seq
rename u_go_delay.valid_q go_delay_valid
rename u_go_delay.data_q go_delay_data
cd ..
expose pz_term_seq/w:eng_go pz_term_seq/w:eng_pass pz_term_seq/w:started_q pz_term_seq/w:phase_q pz_term_seq/w:occ_q pz_term_seq/w:owner_q pz_term_seq/w:entry_q pz_term_seq/w:free_q pz_term_seq/w:free_any_q pz_term_seq/w:run_q pz_term_seq/w:run_cfg_q pz_term_seq/w:input_busy_q pz_term_seq/w:finish_live_q pz_term_seq/w:finish_end_q pz_term_seq/w:start_time_q pz_term_seq/w:hold_q pz_term_seq/w:hold_turn_q pz_term_seq/w:go_delay_valid pz_term_seq/w:go_delay_data pz_term_seq/w:start_seq_q pz_term_seq/w:start_cfg_q pz_term_seq/w:end_off_q pz_term_seq/w:span_q pz_term_seq/w:input_end_q pz_term_seq/w:open_q
read_slang pz_pkg.sv fv_lat_pass.sv --top fv_lat_pass -G ITER_MAX=2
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
