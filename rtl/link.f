rtl/pz_pkg.sv
rtl/pz_lat_ctrl.sv
rtl/pz_regs_cfg.sv
rtl/pz_regs.sv
rtl/pz_in_fmt.sv
rtl/pz_eng_pkg.sv
rtl/pz_tpd_hcol_rom.sv
rtl/pz_tpd_locate_rom.sv
rtl/pz_tpd_h3col_rom.sv
rtl/pz_tpd_invcube_rom.sv
rtl/pz_tpd_root_rom.sv
rtl/pz_tpd_locator.sv
rtl/pz_lrp_sel.sv
rtl/pz_tp_dec.sv
rtl/pz_seq_next.sv
rtl/pz_seq_stage.sv
rtl/pz_seq_store.sv
rtl/pz_seq_delay.sv
rtl/pz_iter_seq.sv
rtl/pz_ram_sp.sv
rtl/pz_tmem_wstage.sv
rtl/pz_tmem_rdgen.sv
rtl/pz_tmem_reorder.sv
rtl/pz_tmem.sv
rtl/pz_eng_delay.sv
rtl/pz_eng_align.sv
rtl/pz_rel.sv
rtl/pz_hi_engine.sv
rtl/pz_out_pkg.sv
rtl/pz_fifo.sv
rtl/pz_out_check.sv
rtl/pz_out_tp.sv
rtl/pz_out_reader.sv
rtl/pz_out_pack.sv
rtl/pz_out_release.sv
rtl/pz_out_fifo.sv
rtl/pz_out_stage.sv
rtl/pz_bch2_pkg.sv
rtl/pz_enc_path.sv
rtl/pz_enc.sv
rtl/pz_comb_store.sv
rtl/pz_comb.sv
rtl/pz_link_top.sv
