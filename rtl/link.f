rtl/pz_pkg.sv
rtl/pz_lat_ctrl.sv
rtl/pz_regs.sv
rtl/pz_in_fmt.sv
