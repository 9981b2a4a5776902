[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m234_fv ib_pkg.sv ib_sgr_pkg.sv ib_mutant_eq_m234_fv.sv
prep -top ib_mutant_eq_m234_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
ib_mutant_eq_m234_fv.sv
