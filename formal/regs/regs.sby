# =============================================================================
# regs.sby : configuration moves only at a block start, codes held, unbounded
# =============================================================================

[options]
mode prove
timeout 300
depth 8

[engines]
smtbmc yices

[script]
read_slang --ignore-assertions pz_pkg.sv pz_regs_cfg.sv pz_regs.sv --top pz_regs
flatten
cd pz_regs
rename u_cfg.pending_q pending_q
cd ..
expose pz_regs/w:active_q pz_regs/w:pending_q
read_slang -DFORMAL pz_pkg.sv fv_regs.sv --top fv_regs
prep -top fv_regs

[files]
../../rtl/pz_pkg.sv
../../rtl/pz_regs_cfg.sv
../../rtl/pz_regs.sv
fv_regs.sv
