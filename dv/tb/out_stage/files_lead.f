-f rtl/sim_models.f
rtl/pz_pkg.sv
rtl/pz_out_pkg.sv
rtl/pz_ram_sp.sv
rtl/pz_fifo.sv
rtl/pz_out_check.sv
rtl/pz_out_tp.sv
rtl/pz_out_reader.sv
rtl/pz_out_pack.sv
rtl/pz_out_release.sv
rtl/pz_out_fifo.sv
rtl/pz_out_stage.sv
dv/tb/out_stage/tb_out_lead.sv
dv/tb/out_stage/tb_out_lead_32.sv
dv/tb/out_stage/tb_out_lead_64.sv
