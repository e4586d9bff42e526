rtl/pz_pkg.sv
rtl/pz_fifo.sv
rtl/pz_bch2_pkg.sv
rtl/pz_enc_path.sv
rtl/pz_enc.sv
dv/checkers/pz_enc_syndrome_chk.sv
dv/tb/enc/tb_enc.sv
dv/tb/enc/tb_enc_256.sv
