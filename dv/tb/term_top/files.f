-f rtl/sim_models.f
-f rtl/term.f
dv/tb/term_top/tb_term_top.sv
