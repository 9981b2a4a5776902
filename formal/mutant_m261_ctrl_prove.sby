[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_m261_ctrl_fv ib_pkg.sv ib_ctrl_check.sv ib_ctrl_regs.sv ib_ctrl_job.sv ib_ctrl_scan.sv ib_ctrl.sv ib_mutant_m261_ctrl_fv.sv
prep -top ib_mutant_m261_ctrl_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_check.sv
../rtl/ib_ctrl_regs.sv
../rtl/ib_ctrl_job.sv
../rtl/ib_ctrl_scan.sv
../rtl/ib_ctrl.sv
ib_mutant_m261_ctrl_fv.sv
