# =============================================================================
# lat_pass.sby : terminal pass schedule, N_MAX = 32
# =============================================================================

# The terminal sequencer at N_MAX = 32, where every code gives T = 32 and
# K = 3, with ITER_MAX = 8 as built. Blocks start at any open slot, and
# iterations, shortenings, commit waits and the output's idle flag are free.
# A new configuration applies at a drained start. Every pass must enter the
# engine at t0 + L_FMT + L_COMB + p*K*T and every last pass's descriptor
# leave at S_(2I-1) + L_ENG, for any number of blocks. The harness asserts
# the invariants that close the induction: the slot bitmap and its owners
# against the passes still to run, and the entries, the delay to the engine,
# the holders and the idle tracking against the same schedule. Aborts are
# left out, and the tag, due cycle and combining fields are zero. L_COMB,
# L_ENG and T come from the package. With the invariants the induction
# closes at 3 steps, the depth of the run.

# The shape register is read through its low 68 bits only (run_low), whose
# fields keep their place whatever the width of the grid field above them.

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_seq_delay.sv pz_term_seq.sv --top pz_term_seq -G N_MAX=32 -G ITER_MAX=8
cd pz_term_seq
add -wire run_low 68
connect -set run_low run_q[67:0]
rename u_go_delay.valid_q go_delay_valid
rename u_go_delay.data_q go_delay_data
cd ..
expose pz_term_seq/w:eng_go pz_term_seq/w:eng_pass pz_term_seq/w:started_q pz_term_seq/w:phase_q
expose pz_term_seq/w:occ_q pz_term_seq/w:owner_q pz_term_seq/w:entry_q pz_term_seq/w:free_q
expose pz_term_seq/w:free_any_q pz_term_seq/w:run_low pz_term_seq/w:run_cfg_q pz_term_seq/w:input_busy_q
expose pz_term_seq/w:finish_live_q pz_term_seq/w:finish_end_q pz_term_seq/w:start_time_q pz_term_seq/w:hold_q
expose pz_term_seq/w:hold_turn_q pz_term_seq/w:go_delay_valid pz_term_seq/w:go_delay_data pz_term_seq/w:start_seq_q
expose pz_term_seq/w:start_cfg_q pz_term_seq/w:end_off_q pz_term_seq/w:slot_kt_q pz_term_seq/w:input_end_q
expose pz_term_seq/w:open_q
read_slang pz_pkg.sv fv_lat_pass.sv --top fv_lat_pass -G ITER_MAX=8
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
