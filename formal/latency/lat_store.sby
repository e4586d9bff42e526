# =============================================================================
# lat_store.sby : descriptor store passage, N_MAX = 32
# =============================================================================

# The sequencer at N_MAX = 32 with its descriptor store of 16 entries in
# flops. Block starts, ends and aborts are free as the formatter gives them,
# and every block carries its codes, shortenings, a 4-bit tag and a due
# cycle, the other fields held at zero. Each store read must give the next
# complete block with the fields written for it, before its holder fires,
# and each holder must fire for that block at its offset. The first
# complete block is written in cycle 33 at the earliest and read by all
# eight readers by cycle 42, so the bound of 44 cycles holds the write and
# every read of the first blocks, but no holder firing, which comes 66
# cycles or more after a start.

[options]
mode bmc
depth 44
timeout 900

[engines]
abc bmc3

[script]
read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv pz_seq_delay.sv pz_seq_next.sv pz_seq_stage.sv pz_seq_store.sv pz_iter_seq.sv --top pz_iter_seq -G N_MAX=32 -G DESC_DEPTH=16 -G MACRO_BITS=1048576
expose pz_iter_seq/w:go pz_iter_seq/w:next_blk pz_iter_seq/w:out_go pz_iter_seq/w:out_next pz_iter_seq/w:rd_load pz_iter_seq/w:rd_entry
read_slang pz_pkg.sv fv_lat_store.sv --top fv_lat_store
prep -top fv_lat_store
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_seq_delay.sv
../../rtl/pz_seq_next.sv
../../rtl/pz_seq_stage.sv
../../rtl/pz_seq_store.sv
../../rtl/pz_iter_seq.sv
fv_lat_store.sv
