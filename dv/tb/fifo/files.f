-f rtl/sim_models.f
rtl/pz_pkg.sv
rtl/pz_ram_sp.sv
rtl/pz_fifo.sv
dv/tb/fifo/fifo_bench.sv
dv/tb/fifo/tb_fifo.sv
