# =============================================================================
# comb_unit.sby : combining buffer states, outcomes and combiner, N_MAX = 32
# =============================================================================

# The unit at N_MAX = 32 with two buffers and the store cut out, so that the
# store's read data is free. Starts, ends and aborts follow the formatter's
# rules, the final check and the report come in order as the output stage
# gives them, and releases are free. Buffer states, outcomes, COMB_HELD, the
# event pulses, the store read request and every beat's R are checked
# against a reference of the specification's buffer rules. One lane carries
# data. The bound of 20 cycles holds a block taken, checked, reported and
# combined, with its first beats combined, and any release or abort between.

[options]
mode bmc
depth 20
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions --blackboxed-module pz_comb_store pz_pkg.sv pz_ram_sp.sv pz_comb_store.sv pz_comb.sv --top pz_comb -G N_MAX=32 -G NB=2 -G MACRO_BITS=1073741824
cutpoint -blackbox
expose pz_comb/w:state_q pz_comb/w:header_row_q pz_comb/w:header_col_q pz_comb/w:checked_q pz_comb/w:release_q pz_comb/w:reading_q pz_comb/w:read_buf_q pz_comb/w:read_go_q pz_comb/w:read_go_buf_q pz_comb/w:read_br_m1_q pz_comb/w:read_bc_m1_q pz_comb/w:read_cancel_q pz_comb/w:stored_r
read_slang pz_pkg.sv fv_comb_unit.sv --top fv_comb_unit -G N_MAX=32 -G NB=2
prep -top fv_comb_unit
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_comb_store.sv
../../rtl/pz_comb.sv
fv_comb_unit.sv
