[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m133_fv ib_pkg.sv ib_ctrl_check.sv ib_mutant_eq_m133_fv.sv
prep -top ib_mutant_eq_m133_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_ctrl_check.sv
ib_mutant_eq_m133_fv.sv
