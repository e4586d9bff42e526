-f rtl/sim_models.f
-f rtl/term.f
dv/checkers/pz_lat_top_chk.sv
dv/checkers/pz_lat_release_chk.sv
dv/checkers/pz_lat_pass_chk.sv
dv/checkers/pz_lat_bind.sv
dv/checkers/pz_lat_term_bind.sv
dv/checkers/pz_lrp_sel_chk.sv
dv/checkers/pz_tmem_chk.sv
dv/checkers/pz_engine_cover.sv
dv/checkers/pz_lrp_cover.sv
dv/checkers/pz_decode_cover.sv
dv/checkers/pz_input_cover.sv
dv/checkers/pz_config_cover.sv
dv/checkers/pz_output_cover.sv
dv/checkers/pz_fifo_cover.sv
dv/checkers/pz_cover_bind.sv
dv/checkers/pz_comb_cover.sv
dv/checkers/pz_comb_cover_bind.sv
dv/checkers/pz_comb_chk.sv
dv/checkers/pz_comb_chk_bind.sv
dv/checkers/pz_term_ran_chk.sv
dv/checkers/pz_et_cover.sv
dv/checkers/pz_term_cover.sv
dv/tb/term_top/tb_term_top.sv
dv/tb/term_top/tb_term_top_n64.sv
