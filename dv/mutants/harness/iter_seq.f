rtl/pz_pkg.sv
dv/mutants/harness/fakeram7_256x32_box.sv
rtl/pz_ram_sp.sv
rtl/pz_seq_next.sv
rtl/pz_seq_stage.sv
rtl/pz_seq_store.sv
rtl/pz_seq_delay.sv
rtl/pz_iter_seq.sv
