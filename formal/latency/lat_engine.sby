# =============================================================================
# lat_engine.sby : engine output beats at exactly L_ENG, 32-by-32 codes
# =============================================================================

# The engine is built at N_MAX = 32 and fed lines of 32-by-32 codes of both
# t, one beat each. R, W, D, t, the shortening, the void and bypass bits, the
# pattern count, the rule and the half-iteration parameters are free, so the
# valid and framing path is shown not to depend on them. Every beat must
# leave with its own R, and a bypass beat with its own D and the W and soft
# value of its fixed lanes. Reset is held high after the first cycle.
# L_ENG comes from the package. The expected beats are a delay line of
# L_ENG stages, and induction closes at 30 steps, one past L_ENG = 29, so a
# depth of 31 suffices with a step to spare.
#
# The harness is flattened and cleared of the logic that no property reads,
# most of the data path, before prep, which otherwise spent most of the run
# on that logic. W, D and the soft value that the reliability unit forms for
# a decoded beat are cut to free values first. The properties read them only
# on bypass beats, where the output register must take the short path, so
# the cut keeps the decoding units out of the run and hides no fault of that
# path.

[options]
mode prove
depth 31
timeout 300

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions pz_pkg.sv pz_eng_pkg.sv pz_lrp_sel.sv pz_tpd_hcol_rom.sv pz_tpd_locate_rom.sv pz_tpd_h3col_rom.sv pz_tpd_invcube_rom.sv pz_tpd_root_rom.sv pz_tpd_locator.sv pz_tp_dec.sv pz_rel.sv pz_eng_align.sv pz_eng_delay.sv pz_hi_engine.sv --top pz_hi_engine -G N_MAX=32
read_slang pz_pkg.sv fv_lat_engine.sv --top fv_lat_engine -G N_MAX=32
hierarchy -top fv_lat_engine
proc
flatten
cutpoint w:u_dut.u_rel.lane_w w:u_dut.u_rel.lane_d w:u_dut.u_rel.lane_soft
opt_clean
prep -top fv_lat_engine
opt -fast

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_eng_pkg.sv
../../rtl/pz_lrp_sel.sv
../../rtl/pz_tpd_hcol_rom.sv
../../rtl/pz_tpd_locate_rom.sv
../../rtl/pz_tpd_h3col_rom.sv
../../rtl/pz_tpd_invcube_rom.sv
../../rtl/pz_tpd_root_rom.sv
../../rtl/pz_tpd_locator.sv
../../rtl/pz_tp_dec.sv
../../rtl/pz_rel.sv
../../rtl/pz_eng_align.sv
../../rtl/pz_eng_delay.sv
../../rtl/pz_hi_engine.sv
fv_lat_engine.sv
