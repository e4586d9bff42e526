# =============================================================================
# comb_store.sby : combining store bank map, queue, slots and read data
# =============================================================================

# The store alone, with its banks cut out so that their read data is free.
# Writes reach the banks in one phase and reads in the other, and neither
# side's timing reads the other's state, so each task drives one side. The
# write tasks track one symbol to its bank, word and half, and the address
# tasks check every read access of every row shape against the bank map and
# its due slot. Both run at N_MAX = 32, at 128 with NB = 8 (link) and at 256
# with NB = 4 (terminal). The data task adds the reorder slots at N_MAX =
# 32, with one bank word free and the rest zero. Its bound of 16 cycles
# holds a read started in cycle 1 up to its beat 7 (rows 0 to 7 of a
# 32-by-32 grid).

[tasks]
write_n32 write n32
write_n128 write n128
write_n256 write n256
addr_n32 addr n32
addr_n128 addr n128
addr_n256 addr n256
data_n32 data n32

[options]
write: mode prove
write: depth 4
addr: mode prove
addr: depth 4
data: mode bmc
data: depth 16
timeout 600

# Yices had not finished the write induction at N_MAX = 256 after seven
# minutes, where Bitwuzla closes it in under three. Bitwuzla also takes
# half the time of Yices or less on the other tasks at N_MAX = 128 and 256
# and on the data task, so every task runs on it.
[engines]
smtbmc bitwuzla

[script]
n32: read_slang --ignore-assertions --no-implicit-memories --blackboxed-module pz_ram_sp pz_pkg.sv pz_ram_sp.sv pz_comb_store.sv --top pz_comb_store -G N_MAX=32 -G NB=2 -G MACRO_BITS=1073741824
n128: read_slang --ignore-assertions --no-implicit-memories --blackboxed-module pz_ram_sp pz_pkg.sv pz_ram_sp.sv pz_comb_store.sv --top pz_comb_store -G N_MAX=128 -G NB=8 -G MACRO_BITS=1073741824
n256: read_slang --ignore-assertions --no-implicit-memories --blackboxed-module pz_ram_sp pz_pkg.sv pz_ram_sp.sv pz_comb_store.sv --top pz_comb_store -G N_MAX=256 -G NB=4 -G MACRO_BITS=1073741824
cutpoint -blackbox
expose pz_comb_store/w:phase pz_comb_store/w:tick pz_comb_store/w:push pz_comb_store/w:pop pz_comb_store/w:count_q pz_comb_store/w:issue pz_comb_store/w:issue_addr pz_comb_store/w:rd_active_q pz_comb_store/w:port_en pz_comb_store/w:port_we pz_comb_store/w:port_addr pz_comb_store/w:port_wdata pz_comb_store/w:bank_rdata pz_comb_store/w:bank_q pz_comb_store/w:take_q pz_comb_store/w:buf_q pz_comb_store/w:odd_q pz_comb_store/w:pair_q pz_comb_store/w:head_q pz_comb_store/w:tail_q pz_comb_store/w:rd_buf_q pz_comb_store/w:rd_br_m1_q pz_comb_store/w:rd_last_row_q pz_comb_store/w:rd_row_q pz_comb_store/w:rd_beat_q pz_comb_store/w:rd_due_q pz_comb_store/w:queue pz_comb_store/w:even_line
write_n32: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=32 -G NB=2 -G READS=0
write_n128: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=128 -G NB=8 -G READS=0
write_n256: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=256 -G NB=4 -G READS=0
addr_n32: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=32 -G NB=2 -G WRITES=0 -G DATA=0
addr_n128: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=128 -G NB=8 -G WRITES=0 -G DATA=0
addr_n256: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=256 -G NB=4 -G WRITES=0 -G DATA=0
data_n32: read_slang pz_pkg.sv fv_comb_store.sv --top fv_comb_store -G N_MAX=32 -G NB=2 -G WRITES=0
prep -top fv_comb_store
flatten
memory_map
opt -fast
opt_clean

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_ram_sp.sv
../../rtl/pz_comb_store.sv
fv_comb_store.sv
