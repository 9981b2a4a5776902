[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m144_fv ib_pkg.sv ib_ctrl_regs.sv ib_mutant_eq_m144_fv.sv
prep -top ib_mutant_eq_m144_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_regs.sv
ib_mutant_eq_m144_fv.sv
