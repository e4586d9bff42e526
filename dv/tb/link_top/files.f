-f rtl/sim_models.f
-f rtl/link.f
dv/checkers/pz_lrp_sel_chk.sv
dv/checkers/pz_tmem_chk.sv
dv/checkers/pz_enc_syndrome_chk.sv
dv/checkers/pz_lat_top_chk.sv
dv/checkers/pz_lat_seq_chk.sv
dv/checkers/pz_lat_release_chk.sv
dv/checkers/pz_lat_bind.sv
dv/checkers/pz_lat_link_bind.sv
dv/checkers/pz_engine_cover.sv
dv/checkers/pz_lrp_cover.sv
dv/checkers/pz_decode_cover.sv
dv/checkers/pz_input_cover.sv
dv/checkers/pz_config_cover.sv
dv/checkers/pz_output_cover.sv
dv/checkers/pz_fifo_cover.sv
dv/checkers/pz_soft_port_cover.sv
dv/checkers/pz_encoder_cover.sv
dv/checkers/pz_cover_bind.sv
dv/checkers/pz_comb_cover.sv
dv/checkers/pz_comb_cover_bind.sv
dv/checkers/pz_link_cover_bind.sv
dv/checkers/pz_soft_cover.sv
dv/checkers/pz_soft_cover_bind.sv
dv/checkers/pz_comb_chk.sv
dv/checkers/pz_comb_chk_bind.sv
dv/checkers/pz_link_ran_chk.sv
dv/tb/link_top/tb_link_top.sv
