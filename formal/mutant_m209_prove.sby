[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq_m209_fv ib_pkg.sv ib_sgr_pkg.sv ib_sgr_adm.sv ib_mutant_eq_m209_fv.sv
prep -top ib_mutant_eq_m209_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_sgr_pkg.sv
../rtl/ib_sgr_adm.sv
ib_mutant_eq_m209_fv.sv
