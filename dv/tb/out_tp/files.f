-f rtl/sim_models.f
rtl/pz_pkg.sv
rtl/pz_out_pkg.sv
rtl/pz_ram_sp.sv
rtl/pz_fifo.sv
rtl/pz_out_tp.sv
rtl/pz_out_reader.sv
dv/tb/out_tp/out_tp_bench.sv
dv/tb/out_tp/tb_out_tp.sv
