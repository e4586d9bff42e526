-f rtl/sim_models.f
-f rtl/link.f
dv/tb/link_top/tb_link_top.sv
