# =============================================================================
# lat_comb.sby : combining store read lead, N_MAX = 32
# =============================================================================

# The combining unit at N_MAX = 32 with two buffers held in flops. Block
# starts, ends and aborts are free as the formatter gives them, and so are
# the request, the codes, the rule, every R value, the write side in blocks
# of T beats, the final check, the report and the release. Every beat must
# leave with its framing and sequence number exactly L_COMB cycles after it
# came in, and every abort likewise, whatever the buffers hold. L_COMB comes
# from the package (7 cycles at N_MAX = 32). Induction closes at 8 steps, one
# past the harness delay line of L_COMB stages, so a depth of 10 suffices.

[options]
mode prove
depth 10
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --ignore-assertions pz_pkg.sv pz_ram_sp.sv pz_comb_store.sv pz_comb.sv --top pz_comb -G N_MAX=32 -G NB=2 -G MACRO_BITS=1073741824
read_slang pz_pkg.sv fv_lat_comb.sv --top fv_lat_comb -G N_MAX=32 -G NB=2
prep -top fv_lat_comb
flatten
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_comb_store.sv
../../rtl/pz_comb.sv
fv_lat_comb.sv
