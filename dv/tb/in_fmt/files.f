rtl/pz_pkg.sv
rtl/pz_in_fmt.sv
dv/tb/in_fmt/tb_in_fmt.sv
