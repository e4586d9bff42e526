rtl/pz_pkg.sv
rtl/pz_lrp_sel.sv
dv/checkers/pz_lrp_sel_chk.sv
formal/lrp_sel/fv_lrp_sel.sv
dv/tb/lrp_sel/lrp_sel_sva_bench.sv
dv/tb/lrp_sel/tb_lrp_sel_sva.sv
