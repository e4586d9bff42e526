rtl/pz_pkg.sv
rtl/macros/fakeram7_256x32.sv
rtl/pz_ram_sp.sv
rtl/pz_seq_next.sv
rtl/pz_seq_stage.sv
rtl/pz_seq_store.sv
rtl/pz_seq_delay.sv
rtl/pz_iter_seq.sv
dv/tb/iter_seq/tb_iter_seq.sv
