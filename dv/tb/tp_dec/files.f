rtl/pz_pkg.sv
rtl/pz_eng_pkg.sv
rtl/pz_tpd_hcol_rom.sv
rtl/pz_tpd_locate_rom.sv
rtl/pz_tpd_h3col_rom.sv
rtl/pz_tpd_invcube_rom.sv
rtl/pz_tpd_root_rom.sv
rtl/pz_tpd_locator.sv
rtl/pz_tp_dec.sv
dv/tb/tp_dec/tp_dec_bench.sv
dv/tb/tp_dec/tb_tp_dec.sv
