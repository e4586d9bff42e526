rtl/pz_pkg.sv
-f rtl/sim_models.f
rtl/pz_ram_sp.sv
rtl/pz_comb_store.sv
rtl/pz_comb.sv
dv/checkers/pz_comb_chk.sv
dv/checkers/pz_comb_chk_bind.sv
dv/tb/comb/tb_comb.sv
dv/tb/comb/tb_comb_64.sv
