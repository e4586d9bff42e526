rtl/pz_pkg.sv
rtl/pz_eng_pkg.sv
rtl/pz_lrp_sel.sv
dv/checkers/pz_lrp_sel_chk.sv
rtl/pz_tpd_hcol_rom.sv
rtl/pz_tpd_locate_rom.sv
rtl/pz_tpd_h3col_rom.sv
rtl/pz_tpd_invcube_rom.sv
rtl/pz_tpd_root_rom.sv
rtl/pz_tpd_locator.sv
rtl/pz_tp_dec.sv
rtl/pz_rel.sv
rtl/pz_eng_align.sv
rtl/pz_eng_delay.sv
rtl/pz_hi_engine.sv
dv/tb/hi_engine/tb_hi_engine.sv
dv/tb/hi_engine/tb_hi_engine_256.sv
