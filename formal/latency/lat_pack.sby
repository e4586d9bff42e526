# =============================================================================
# lat_pack.sby : packing lead of the reader and packer, 32-by-32 codes
# =============================================================================

# The reader at N_MAX = 32 and the packer, with the output transpose's read
# slots and its three-cycle read modelled in the harness and the data tied
# to zero. Two blocks of any shortening arrive, the first in cycle 1 or 2
# and the second 32 or 33 cycles later. Beat j of each frame must leave the
# packer by d + L_TP + 32 + j, d being the cycle of the block's first E8
# beat. The bound of 130 cycles holds both frames end to end (the second
# frame's last beat is due by cycle 128). With a lead of 31 the run fails.

[options]
mode bmc
depth 130
timeout 900

[engines]
abc bmc3

[script]
read_slang --ignore-assertions pz_pkg.sv pz_out_pkg.sv pz_fifo.sv pz_out_reader.sv --top pz_out_reader -G N_MAX=32 -G SOFT=0
read_slang --ignore-assertions pz_pkg.sv pz_out_pack.sv --top pz_out_pack -G SOFT=0
read_slang pz_pkg.sv pz_out_pkg.sv fv_lat_pack.sv --top fv_lat_pack
prep -top fv_lat_pack
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_out_pkg.sv
../../rtl/pz_fifo.sv
../../rtl/pz_out_reader.sv
../../rtl/pz_out_pack.sv
fv_lat_pack.sv
