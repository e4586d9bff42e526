rtl/pz_pkg.sv
rtl/pz_seq_delay.sv
rtl/pz_term_seq.sv
dv/tb/term_seq/term_seq_bench.sv
dv/tb/term_seq/tb_term_seq.sv
