# =============================================================================
# lat_release.sby : frames released at the due cycle and offsets, or cut
# =============================================================================

# The release buffer and block queue are built with 8 and 2 entries in flops,
# where the builds place them in RAM behind the FIFO's flop ends. Frames of
# up to 22 beats (the longest at 32-by-32 codes) are due at least 32 cycles
# apart and queued 8 to 2,048 cycles ahead. The sink's full and pop are free
# in every cycle, so every stall and cut is taken. The packer is not part
# of the proof. Its lead is taken as a contract at the buffer: each beat
# is there when the release needs it. The block queue's entries and
# pointers are renamed and exposed, so that the harness invariants can name
# them. The invariants state every queue entry and pointer, so induction
# closes at 3 steps and a depth of 8 suffices.

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions pz_pkg.sv pz_fifo.sv pz_out_release.sv --top pz_out_release -G BEATS=8 -G BLOCKS=2
proc
memory_map
cd pz_out_release
rename u_blocks.g_flops.entries[0] queue_entry0
rename u_blocks.g_flops.entries[1] queue_entry1
rename u_blocks.g_flops.read_ptr queue_read
rename u_blocks.g_flops.write_ptr queue_write
rename u_blocks.count queue_count
cd ..
expose pz_out_release/w:queue_entry0 pz_out_release/w:queue_entry1 pz_out_release/w:queue_read pz_out_release/w:queue_write pz_out_release/w:queue_count
expose pz_out_release/w:start pz_out_release/w:state pz_out_release/w:blk_head_valid pz_out_release/w:blk_head pz_out_release/w:buffer_valid pz_out_release/w:buffer_head pz_out_release/w:buffer_pop pz_out_release/w:buffer_full pz_out_release/w:queue_full pz_out_release/w:due_q pz_out_release/w:now_ahead
read_slang pz_pkg.sv fv_lat_release.sv --top fv_lat_release
prep -top fv_lat_release
flatten
memory_map
opt_clean
splitcells
splitnets -driver
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_fifo.sv
../../rtl/pz_out_release.sv
fv_lat_release.sv
