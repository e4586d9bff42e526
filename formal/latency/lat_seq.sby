# =============================================================================
# lat_seq.sby : link stage triggers at the block's offsets, N_MAX = 32
# =============================================================================

# The sequencer and the link latency controller, both at N_MAX = 32.
# Block starts, ends and aborts follow the formatter's rules, with codes of
# either t, shortenings and delay fields free and every other configuration
# field and the tag held at zero, as the schedule never reads them. Each
# stage holder, whatever block the store hands it, fires exactly at that
# block's offset, and the output holder at s_8 + L_ENG - 1. That every
# stored block reaches every holder in time is not part of this proof. The
# store is built with 8 descriptors to keep the model small, since no
# property reads its history. The offsets, L_ENG, L_COMB and the natural
# latency come from the package. Every property compares a holder, the
# descriptor or the due cycle with the block it carries. Induction closes
# at 3 steps, and a run at depth 2 fails it, so the depth of 11 leaves 8
# steps spare.

[options]
mode prove
depth 11
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv fakeram7_256x32.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_2048x39.sv pz_seq_delay.sv pz_seq_next.sv pz_seq_stage.sv pz_seq_store.sv pz_iter_seq.sv --top pz_iter_seq -G N_MAX=32 -G DESC_DEPTH=8 -G MACRO_BITS=1048576
expose pz_iter_seq/w:go pz_iter_seq/w:next_valid pz_iter_seq/w:next_time pz_iter_seq/w:next_blk pz_iter_seq/w:out_next_valid pz_iter_seq/w:out_next_time pz_iter_seq/w:out_next
read_slang --ignore-assertions pz_pkg.sv pz_lat_ctrl.sv --top pz_lat_ctrl -G N_MAX=32
read_slang pz_pkg.sv fv_lat_seq.sv --top fv_lat_seq
prep -top fv_lat_seq
flatten
memory_map
opt -fast
splitcells
splitnets -driver
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/macros/fakeram7_256x32.sv
../../rtl/macros/fakeram7_64x256.sv
../../rtl/macros/fakeram7_256x256.sv
../../rtl/macros/fakeram7_2048x39.sv
../../rtl/pz_seq_delay.sv
../../rtl/pz_seq_next.sv
../../rtl/pz_seq_stage.sv
../../rtl/pz_seq_store.sv
../../rtl/pz_iter_seq.sv
../../rtl/pz_lat_ctrl.sv
fv_lat_seq.sv
