-f rtl/sim_models.f
-f rtl/link.f
dv/tb/enc/tb_enc.sv
