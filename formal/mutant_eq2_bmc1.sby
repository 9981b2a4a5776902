[options]
mode bmc
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top ib_mutant_eq2_fv ib_pkg.sv ib_axw_pkg.sv ib_mutant_eq2_fv.sv
prep -top ib_mutant_eq2_fv

[files]
../rtl/ib_pkg.sv
../rtl/ib_axw_pkg.sv
ib_mutant_eq2_fv.sv
