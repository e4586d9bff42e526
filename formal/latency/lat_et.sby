# =============================================================================
# lat_et.sby : terminal schedule unchanged by early termination, N_MAX = 32
# =============================================================================

# Two terminal sequencers at N_MAX = 32 and ITER_MAX = 8 take the same block
# starts, ends, aborts, configurations, commit waits and output idle flags.
# Copy A has its check result input tied low. Copy B takes check results of
# any entry, iteration and outcome in any cycle, and its own termination
# enable and ET_MIN with every configuration. Every schedule output of the
# two copies, all but the bypass bit of the engine context and the ports of
# early termination, must be equal in every cycle, with I from 1 to 8 free.
# The induction invariant is that every register of the schedule agrees,
# the configuration registers apart from their two termination fields. The
# script gathers those registers into one wire, in six groups whose widths
# hold at this size only, and a wrong width stops the script.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_seq_delay.sv pz_term_seq.sv --top pz_term_seq -G N_MAX=32 -G ITER_MAX=8
cd pz_term_seq
rename u_go_delay.valid_q go_delay_valid
rename u_go_delay.data_q go_delay_data
rename u_read_delay.valid_q read_delay_valid
rename u_read_delay.data_q read_delay_data
add -wire state_start 130
connect -set state_start started_q,start_seq_q,start_tag_q,start_time_q,due_valid_q,due_q,start_index_q
add -wire state_run 204
connect -set state_run run_q,run_index_q,slot_kt_q,end_off_q,rd_phase_q,row_info_q,col_info_q,info_bits_q,frame_m1_q,span_q
add -wire state_entry 567
connect -set state_entry entry_q,free_q,input_entry_q,input_busy_q,abort_q,input_end_q,finish_live_q,finish_end_q
add -wire state_grid 150
connect -set state_grid phase_q,occ_q,owner_q,open_q
add -wire state_frame 379
connect -set state_frame go_delay_valid,go_delay_data,eng_abort_q,eng_abort_seq_q,frame_q,beat_q,line_q
add -wire state_out 295
connect -set state_out hold_q,hold_turn_q,wr_sob_q,wr_seq_q,tp_wr_bw_m1,tp_wr_rb_m1,out_to_stage,read_delay_valid,read_delay_data,tp_rd_start,tp_rd_w0,tp_rd_bw_m1,tp_rd_rb_m1,desc_valid,hand_q,release_wait_q,release_end_q
add -wire sched_state 1725
connect -set sched_state state_start,state_run,state_entry,state_grid,state_frame,state_out
cd ..
expose pz_term_seq/w:sched_state pz_term_seq/w:run_cfg_q pz_term_seq/w:start_cfg_q
read_slang pz_pkg.sv fv_lat_et.sv --top fv_lat_et -G N_MAX=32 -G ITER_MAX=8 -G STATE_W=1725
prep -top fv_lat_et
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_seq_delay.sv
../../rtl/pz_term_seq.sv
fv_lat_et.sv
