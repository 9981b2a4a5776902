[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m295_fv ib_pkg.sv ib_mutant_eq_m295_fv.sv
prep -top ib_mutant_eq_m295_fv

[files]
../rtl/ib_pkg.sv
ib_mutant_eq_m295_fv.sv
