# =============================================================================
# lat_store.sby : descriptor store passage, by induction
# =============================================================================

# The sequencer at N_MAX = 32, built with two stages and a store of three
# entries in flops. Its two store readers fill the holder of E2 and the
# output holder. Block starts, ends and aborts are free as the formatter
# gives them, and every block carries its codes, shortenings, a 4-bit tag
# and a due cycle, the other fields held at zero.
#
# One block, picked freely at its start, is followed through the store.
# Each reader must load it once, before its holder fires, with the fields
# written for it, and each holder must fire it exactly at its offset. No
# holder may fire an aborted block. The invariants that carry the induction
# are asserted beside the property, so each is proved as well. They tie the
# open entry to the open block, the store's occupancy to the blocks in
# flight (start order, a block time apart, the newest being the last
# written), each reader's position, holder and wait for the port to the
# others, and the picked block to the place where it sits. The run closes
# by k-induction at depth 2 and holds for any number of blocks.
#
# Two stages leave two readers on the store port, so the wait behind up to
# seven other readers is not covered here. The invariants are written for
# any number of stages. With three stages and five entries the run also
# closes at depth 2, in 499 s of CPU. A four-stage run with seven entries
# had not closed after 41 minutes of CPU, where it closed in about
# 1,090 s before the output holder's deadline became its own firing. The
# depth of 2 is that of the induction. The store of three entries
# covers a wrap of the pointers that is not a power of two, and the run
# proves that it never holds more than two blocks at two stages.
#
# In mode cover, c_second_out (the output holder firing a second block after
# a first one) is reached in cycle 140.

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv pz_seq_delay.sv pz_seq_next.sv pz_seq_stage.sv pz_seq_store.sv pz_iter_seq.sv fv_lat_store_pkg.sv fv_lat_store_probe.sv --top fv_lat_store_probe -G STAGES=2 -G DEPTH=3
read_slang pz_pkg.sv fv_lat_store_pkg.sv fv_lat_store.sv --top fv_lat_store -G STAGES=2 -G DEPTH=3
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
fv_lat_store_pkg.sv
fv_lat_store_probe.sv
fv_lat_store.sv
