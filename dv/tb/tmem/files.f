rtl/pz_pkg.sv
rtl/macros/fakeram7_256x32.sv
rtl/pz_ram_sp.sv
rtl/pz_tmem_wstage.sv
rtl/pz_tmem_rdgen.sv
rtl/pz_tmem_reorder.sv
rtl/pz_tmem.sv
dv/tb/tmem/tb_tmem.sv
