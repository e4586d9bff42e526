rtl/pz_pkg.sv
rtl/pz_eng_pkg.sv
rtl/pz_tpd_invcube_rom.sv
rtl/pz_tpd_root_rom.sv
rtl/pz_tpd_locate_rom.sv
rtl/pz_tpd_locator.sv
dv/tb/tp_dec/tb_tpd_locator.sv
