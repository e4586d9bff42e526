rtl/pz_pkg.sv
rtl/pz_lat_ctrl.sv
rtl/pz_regs_cfg.sv
rtl/pz_regs.sv
dv/tb/regs/tb_regs.sv
dv/tb/regs/tb_regs_sizes.sv
