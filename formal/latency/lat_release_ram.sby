# =============================================================================
# lat_release_ram.sby : frame release through the RAM queues
# =============================================================================

# The release buffer and block queue are built with 32 beats and 16 blocks
# and a macro threshold of 512 bits, so both queues run through pz_ram_sp and
# the 64x256 macro model, as in the builds. Frames of up to 22 beats are due
# at least 32 cycles apart and queued 8 to 448 cycles ahead. The packer
# gives beat j of every frame no later than due + j - 2, and each beat
# carries its frame and beat number. The sink's full and pop are free.
# Status and tag are tied to zero. The bound of 21 cycles holds the first
# frame's start at due - 1 (cycle 8 at the earliest) and its first 13
# beats. The block queue stores pairs in its RAM from cycle 12 and the beat
# buffer reads a pair back from its RAM from cycle 17.

[options]
mode bmc
depth 21
timeout 900

[engines]
abc bmc3

[script]
read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv fakeram7_64x256.sv pz_fifo.sv pz_out_release.sv --top pz_out_release -G BEATS=32 -G BLOCKS=16 -G MACRO_BITS=512 -G SOFT=0
cd pz_out_release
rename u_buffer.g_ram.ram_store buffer_store
rename u_buffer.g_ram.ram_load buffer_load
rename u_blocks.g_ram.ram_store queue_store
rename u_blocks.g_ram.ram_load queue_load
cd ..
expose pz_out_release/w:start pz_out_release/w:state pz_out_release/w:buffer_full pz_out_release/w:queue_full pz_out_release/w:buffer_store pz_out_release/w:buffer_load pz_out_release/w:queue_store pz_out_release/w:queue_load
read_slang pz_pkg.sv fv_lat_release_ram.sv --top fv_lat_release_ram
prep -top fv_lat_release_ram
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/pz_fifo.sv
../../rtl/pz_out_release.sv
fv_lat_release_ram.sv
