rtl/pz_pkg.sv
-f rtl/sim_models.f
rtl/pz_ram_sp.sv
rtl/pz_tmem_wstage.sv
rtl/pz_tmem_rdgen.sv
rtl/pz_tmem_reorder.sv
rtl/pz_tmem.sv
dv/checkers/pz_tmem_chk.sv
dv/tb/tmem/tb_tmem_term.sv
dv/tb/tmem/tb_tmem_term_n64.sv
