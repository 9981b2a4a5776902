[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m088_fv ib_pkg.sv ib_ram_1r1w.sv ib_ctrl_check.sv ib_ctrl_regs.sv ib_ctrl_job.sv ib_ctrl_scan.sv ib_ctrl.sv ib_afb_coef.sv ib_mutant_eq_m088_fv.sv
prep -top ib_mutant_eq_m088_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ram_1r1w.sv
../rtl/ib_ctrl_check.sv
../rtl/ib_ctrl_regs.sv
../rtl/ib_ctrl_job.sv
../rtl/ib_ctrl_scan.sv
../rtl/ib_ctrl.sv
../rtl/ib_afb_coef.sv
ib_mutant_eq_m088_fv.sv
